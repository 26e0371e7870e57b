// Montgomery array processing element, one CIOS row at a time, one column per cycle.
`include "ozp_defs.vh"

module ozp_mont_pe #(
    parameter PRM_W = 75
) (
    input wire                        clk,
    input wire                        rst_n,
    input wire [   `OZP_NUM_SLOT-1:0] kill,
    input wire [`OZP_NUM_SLOT*64-1:0] nprime,

    // ROW PARAMETERS
    input  wire [      `OZP_NUM_SLOT-1:0] prm_valid,
    output wire [      `OZP_NUM_SLOT-1:0] prm_ready,
    input  wire [`OZP_NUM_SLOT*PRM_W-1:0] prm_data,

    // COLUMN BEATS IN
    input wire        in_valid,
    input wire        in_slot,
    input wire        in_first,
    input wire        in_last,
    input wire        in_result,
    input wire [63:0] in_b,
    input wire [63:0] in_n,
    input wire [63:0] in_t,       // two cycles after its beat

    // CHAINED FIRST ROW
    input wire        in_chain,  // the beat's B word comes on in_word one cycle later
    input wire [63:0] in_word,

    // COLUMN BEATS OUT
    output wire        out_valid,
    output wire        out_slot,
    output wire        out_first,
    output wire        out_last,
    output wire        out_result,
    output wire [63:0] out_b,
    output wire [63:0] out_n,
    output wire [63:0] out_t,

    // BEAT ONE CYCLE BEFORE WORD TIME, FOR A CHAINED ROW
    output wire        link_valid,
    output wire        link_slot,
    output wire        link_first,
    output wire        link_last,
    output wire        link_result,
    output wire [63:0] link_n,

    // WHOLE BEAT AT WORD TIME
    output wire        word_valid,
    output wire        word_slot,
    output wire        word_result,
    output wire [63:0] word_b,
    output wire [63:0] word_n,

    // ROW EVENTS
    output wire                  ev_valid,
    output wire                  ev_slot,
    output wire                  ev_parity,
    output wire [`OZP_LEN_W-1:0] ev_row,
    output wire [          63:0] ev_q,
    output wire [          63:0] ev_low,

    output wire                     busy,
    output wire [`OZP_NUM_SLOT-1:0] holds
);

  localparam NS = `OZP_NUM_SLOT;
  localparam LW = `OZP_LEN_W;
  localparam LAST_STAGE = 6;

  // Parameter fields
  localparam P_A = 0;
  localparam P_PLAIN = 64;
  localparam P_RESULT = 65;
  localparam P_PARITY = 66;
  localparam P_ROW = 67;
  localparam P_AB = 74;  // A word of row 0 is the B word of column 0

  // Beat flags carried down the pipeline
  localparam M_VALID = 0;
  localparam M_SLOT = 1;
  localparam M_FIRST = 2;
  localparam M_LAST = 3;
  localparam M_RESULT = 4;
  localparam M_PLAIN = 5;
  localparam META_W = 6;

  wire    [ PRM_W-1:0] fifo_data        [      0:NS-1];
  wire    [    NS-1:0] fifo_valid;
  wire    [    NS-1:0] fifo_pop;
  wire    [ PRM_W-1:0] prm;
  wire    [      63:0] a_head           [      0:NS-1];

  wire                 take;
  wire                 start;
  wire                 killed;
  wire    [      63:0] a_cur;
  wire                 plain_cur;
  wire                 result_cur;

  reg     [      63:0] a_row_reg;
  reg                  chain1_reg;
  reg                  chain_a1_reg;  // a_0 of a chained squaring row
  wire    [      63:0] a_stage1;
  wire    [      63:0] b_stage1;
  reg                  plain_row_reg;
  reg                  result_row_reg;

  reg     [META_W-1:0] meta_reg         [1:LAST_STAGE];
  reg     [      63:0] b_reg            [1:LAST_STAGE];
  reg     [      63:0] n_reg            [1:LAST_STAGE];

  reg                  parity1_reg;
  reg                  parity2_reg;
  reg                  parity3_reg;
  reg     [    LW-1:0] row1_reg;
  reg     [    LW-1:0] row2_reg;
  reg     [    LW-1:0] row3_reg;
  reg     [      64:0] ab_low3_reg;
  reg     [      63:0] t3_reg;
  reg     [      63:0] np1_reg;
  reg     [      63:0] np2_reg;

  wire    [     127:0] ab_sum;
  wire    [     127:0] ab_carry;

  wire    [      65:0] low_sum;
  reg     [      64:0] high3_reg;
  reg     [      64:0] high_prev_reg;
  reg                  tail_pending_reg;

  wire                 quot_second;
  wire    [      63:0] quot_a;
  wire    [      63:0] quot_b;
  wire    [     127:0] quot_sum;
  wire    [     127:0] quot_carry;
  wire    [      63:0] qs_sum;
  wire    [      63:0] qs_carry;
  wire    [      63:0] qc_sum;
  wire    [      63:0] qc_carry;
  wire    [      63:0] q_sum_1;
  wire    [      63:0] q_car_1;
  wire    [      63:0] q_sum_2;
  wire    [      63:0] q_car_2;
  wire    [      63:0] q_sum_3;
  wire    [      63:0] q_car_3;
  wire    [      63:0] q_sum_4;
  wire    [      63:0] q_car_4;
  wire    [      63:0] q_next;
  wire    [       2:0] carry_u;
  wire                 low_zero;
  // Only the carry out of the low half is used
  /* verilator lint_off UNUSEDSIGNAL */
  wire    [      64:0] qn0_low;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                 carry_qn0;
  reg     [      63:0] q_reg;
  reg     [       2:0] carry_u_reg;
  wire    [      66:0] x4_sum;
  wire    [      66:0] x4_carry;
  // The sum is below 2^67, so the top majority bit is always zero
  /* verilator lint_off UNUSEDSIGNAL */
  wire    [      66:0] x4_majority;
  /* verilator lint_on UNUSEDSIGNAL */
  reg     [      66:0] x4_reg;
  reg                  tail4_reg;
  reg                  after_first_reg;

  wire    [     127:0] qn_sum;
  wire    [     127:0] qn_carry;
  wire                 second;
  wire    [      63:0] col_high_sum;
  wire    [      64:0] col_high_carry;
  wire    [      67:0] col_row          [      0:5];
  wire                 col_late;
  wire    [      67:0] col_sum_a;
  // The top bit of each majority carries out of the 68-bit column
  /* verilator lint_off UNUSEDSIGNAL */
  wire    [      67:0] col_maj_a;
  /* verilator lint_on UNUSEDSIGNAL */
  wire    [      67:0] col_car_a;
  wire    [      67:0] col_sum_b;
  // The top bit of each majority carries out of the 68-bit column
  /* verilator lint_off UNUSEDSIGNAL */
  wire    [      67:0] col_maj_b;
  /* verilator lint_on UNUSEDSIGNAL */
  wire    [      67:0] col_car_b;
  wire    [      67:0] col_sum_c;
  // The top bit of each majority carries out of the 68-bit column
  /* verilator lint_off UNUSEDSIGNAL */
  wire    [      67:0] col_maj_c;
  /* verilator lint_on UNUSEDSIGNAL */
  wire    [      67:0] col_car_c;
  wire    [      67:0] col_sum_d;
  // The top bit of each majority carries out of the 68-bit column
  /* verilator lint_off UNUSEDSIGNAL */
  wire    [      67:0] col_maj_d;
  /* verilator lint_on UNUSEDSIGNAL */
  wire    [      67:0] col_car_d;
  wire    [      67:0] col_sum;
  reg     [      64:0] qn_high_reg;
  reg     [       3:0] col_carry_reg;
  reg     [      63:0] word_reg;

  reg                  ev_valid_reg;
  reg                  ev_slot_reg;
  reg                  ev_parity_reg;
  reg     [    LW-1:0] ev_row_reg;
  reg     [      63:0] ev_q_reg;
  reg     [      63:0] ev_low_reg;

  reg     [    NS-1:0] holds_next;
  integer              st;

  // PARAMETER QUEUES
  genvar s;
  generate
    for (s = 0; s < NS; s = s + 1) begin : g_prm
      wire [1:0] unused_count;  // occupancy is not needed here
      ozp_fifo #(
          .WIDTH(PRM_W),
          .DEPTH(2),
          .AW   (1)
      ) u_prm_fifo (
          .clk      (clk),
          .rst_n    (rst_n),
          .clear    (kill[s]),
          .in_valid (prm_valid[s]),
          .in_ready (prm_ready[s]),
          .in_data  (prm_data[s*PRM_W+:PRM_W]),
          .out_valid(fifo_valid[s]),
          .out_ready(fifo_pop[s]),
          .out_data (fifo_data[s]),
          .count    (unused_count)
      );
      assign fifo_pop[s] = start && !killed && (in_slot == s);
    end
  endgenerate

  // STAGE 0, ROW START
  // A row of a flushed slot, or one whose parameters are missing, is marked
  // as a result row so that it leaves the ring at the next element. A missing
  // parameter then shows up as a short product in the length check. Every
  // beat input but the T word is registered before it meets a multiplier.
  assign take       = in_valid && !in_result;
  assign start      = take && in_first;
  assign killed     = kill[in_slot] || !fifo_valid[in_slot];
  assign prm        = fifo_data[in_slot];
  assign a_cur      = a_head[in_slot];
  assign plain_cur  = !start ? plain_row_reg : (!killed && prm[P_PLAIN]);
  assign result_cur = !start ? result_row_reg : (killed || prm[P_RESULT]);
  assign busy       = take;

  generate
    for (s = 0; s < NS; s = s + 1) begin : g_head
      assign a_head[s] = (kill[s] || !fifo_valid[s]) ? 64'd0 :
                         fifo_data[s][P_AB] ? in_b : fifo_data[s][P_A+:64];
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      plain_row_reg  <= 1'b0;
      result_row_reg <= 1'b0;
    end else if (start) begin
      plain_row_reg  <= plain_cur;
      result_row_reg <= result_cur;
    end
  end

  always @(posedge clk) begin
    if (chain_a1_reg) begin
      a_row_reg <= in_word;
    end else if (start) begin
      a_row_reg <= a_cur;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      chain1_reg   <= 1'b0;
      chain_a1_reg <= 1'b0;
    end else begin
      chain1_reg   <= in_valid && in_chain;
      chain_a1_reg <= start && in_chain && !killed && prm[P_AB];
    end
  end

  // PIPELINE FLAGS AND OPERANDS
  always @(posedge clk) begin
    if (!rst_n) begin
      for (st = 1; st <= LAST_STAGE; st = st + 1) begin
        meta_reg[st] <= {META_W{1'b0}};
      end
    end else begin
      meta_reg[1] <= {plain_cur, result_cur, in_last, in_first, in_slot, take};
      for (st = 2; st <= LAST_STAGE; st = st + 1) begin
        meta_reg[st] <= meta_reg[st-1];
      end
    end
  end

  always @(posedge clk) begin
    b_reg[1] <= in_b;
    b_reg[2] <= b_stage1;
    n_reg[1] <= in_n;
    for (st = 2; st <= LAST_STAGE; st = st + 1) begin
      n_reg[st] <= n_reg[st-1];
    end
    for (st = 3; st <= LAST_STAGE; st = st + 1) begin
      b_reg[st] <= b_reg[st-1];
    end
    np1_reg     <= nprime[in_slot*64+:64];
    np2_reg     <= np1_reg;
    t3_reg      <= in_t;
    parity1_reg <= prm[P_PARITY];
    parity2_reg <= parity1_reg;
    parity3_reg <= parity2_reg;
    row1_reg    <= prm[P_ROW+:LW];
    row2_reg    <= row1_reg;
    row3_reg    <= row2_reg;
  end

  // STAGE 1, A*B PARTIAL PRODUCTS
  // The A word of the row sits in a_row_reg from the row's first beat on, and
  // is overwritten only at the end of the cycle that starts the next row.
  // A chained row's B word is the result word of the element before, which
  // exists only one cycle after the row's beat. It enters the multiplier
  // straight from that element's word register, as a T word does, so that
  // the chained row starts one cycle after the result beats instead of two.
  // The a_0 word of a chained squaring arrives the same way.
  assign b_stage1 = chain1_reg ? in_word : b_reg[1];
  assign a_stage1 = chain_a1_reg ? in_word : a_row_reg;

  ozp_mul64 u_ab (
      .clk  (clk),
      .a    (a_stage1),
      .b    (b_stage1),
      .sum  (ab_sum),
      .carry(ab_carry)
  );

  // STAGE 2, T WORD ARRIVES, QUOTIENT PARTIAL PRODUCTS
  // q = (t0 + a*b0)*n' mod 2^64 is formed as t0*n' + (a*b0 mod 2^64)*n', with
  // a*b0 still in carry-save form, so the T word goes straight into the
  // quotient multiplier. That multiplier takes t0*n' of a row here and q*n0
  // of the same row two cycles later. Rows of two words are followed by an
  // idle cycle at the ring entry, so the two uses never meet.
  assign quot_second = meta_reg[4][M_VALID] && meta_reg[4][M_FIRST];
  assign quot_a      = quot_second ? q_reg : in_t;
  assign quot_b      = quot_second ? n_reg[4] : np2_reg;

  ozp_mul64 u_quot (
      .clk  (clk),
      .a    (quot_a),
      .b    (quot_b),
      .sum  (quot_sum),
      .carry(quot_carry)
  );

  ozp_mul64_low u_quot_abs (
      .clk  (clk),
      .a    (ab_sum[63:0]),
      .b    (np2_reg),
      .sum  (qs_sum),
      .carry(qs_carry)
  );

  ozp_mul64_low u_quot_abc (
      .clk  (clk),
      .a    (ab_carry[63:0]),
      .b    (np2_reg),
      .sum  (qc_sum),
      .carry(qc_carry)
  );

  always @(posedge clk) begin
    ab_low3_reg <= {1'b0, ab_sum[63:0]} + {1'b0, ab_carry[63:0]};
    high3_reg   <= {1'b0, ab_sum[127:64]} + {1'b0, ab_carry[127:64]};
  end

  // STAGE 3, QUOTIENT, COLUMN PRE-SUM AND Q*N PARTIAL PRODUCTS
  // Column 0 always sums to zero modulo 2^64 in Montgomery mode, so only its
  // carry is needed, and it follows from t0 + a*b0 without waiting for q*n0.
  assign q_sum_1 = quot_sum[63:0] ^ quot_carry[63:0] ^ qs_sum;
  assign q_car_1 = ((quot_sum[63:0] & quot_carry[63:0]) | (quot_sum[63:0] & qs_sum) |
                    (quot_carry[63:0] & qs_sum)) << 1;
  assign q_sum_2 = qs_carry ^ qc_sum ^ qc_carry;
  assign q_car_2 = ((qs_carry & qc_sum) | (qs_carry & qc_carry) | (qc_sum & qc_carry)) << 1;
  assign q_sum_3 = q_sum_1 ^ q_car_1 ^ q_sum_2;
  assign q_car_3 = ((q_sum_1 & q_car_1) | (q_sum_1 & q_sum_2) | (q_car_1 & q_sum_2)) << 1;
  assign q_sum_4 = q_sum_3 ^ q_car_3 ^ q_car_2;
  assign q_car_4 = ((q_sum_3 & q_car_3) | (q_sum_3 & q_car_2) | (q_car_3 & q_car_2)) << 1;
  assign q_next  = meta_reg[3][M_PLAIN] ? 64'd0 : q_sum_4 + q_car_4;

  // A sum x + y is zero modulo 2^64 exactly when x ^ y equals (x | y) << 1,
  // which needs no carry chain ahead of the column 0 carry.
  assign low_sum = {2'b00, t3_reg} + {1'b0, ab_low3_reg};
  assign low_zero = ((t3_reg ^ ab_low3_reg[63:0]) == {t3_reg[62:0] | ab_low3_reg[62:0], 1'b0});
  assign carry_u = {1'b0, low_sum[65:64]} +
                   {2'b00, !meta_reg[3][M_PLAIN] && !low_zero};

  // The three words of the column pre-sum are compressed to two ahead of one
  // adder, so that the add maps to a prefix adder.
  assign x4_sum = {3'b000, t3_reg} ^ {2'b00, ab_low3_reg} ^ {2'b00, high_prev_reg};
  assign x4_majority = ({3'b000, t3_reg} & {2'b00, ab_low3_reg}) |
                       ({3'b000, t3_reg} & {2'b00, high_prev_reg}) |
                       ({2'b00, ab_low3_reg} & {2'b00, high_prev_reg});
  assign x4_carry = {x4_majority[65:0], 1'b0};

  always @(posedge clk) begin
    if (!rst_n) begin
      tail_pending_reg <= 1'b0;
      tail4_reg        <= 1'b0;
      after_first_reg  <= 1'b0;
      ev_valid_reg     <= 1'b0;
    end else begin
      tail_pending_reg <= meta_reg[3][M_VALID] && meta_reg[3][M_LAST];
      tail4_reg        <= tail_pending_reg;
      after_first_reg  <= quot_second;
      ev_valid_reg     <= meta_reg[3][M_VALID] && meta_reg[3][M_FIRST];
    end
  end

  always @(posedge clk) begin
    if (meta_reg[3][M_VALID] && meta_reg[3][M_FIRST]) begin
      q_reg         <= q_next;
      carry_u_reg   <= carry_u;
      ev_slot_reg   <= meta_reg[3][M_SLOT];
      ev_parity_reg <= parity3_reg;
      ev_row_reg    <= row3_reg;
      ev_q_reg      <= q_next;
      ev_low_reg    <= low_sum[63:0];
    end
    if (meta_reg[3][M_VALID]) begin
      high_prev_reg <= high3_reg;
    end
    if (meta_reg[3][M_VALID] && !meta_reg[3][M_FIRST]) begin
      x4_reg <= x4_sum + x4_carry;
    end else begin
      x4_reg <= {2'b00, high_prev_reg};
    end
  end

  ozp_mul64 u_qn (
      .clk  (clk),
      .a    (q_reg),
      .b    (n_reg[3]),
      .sum  (qn_sum),
      .carry(qn_carry)
  );

  // STAGE 4, COLUMN ADD
  // Column 1 takes the high half of q*n0 and the column 0 carry straight from
  // the quotient multiplier. Later columns take them from the previous column.
  // The carry-save halves of q*n0 carry into the high half when their low
  // halves overflow.
  assign qn0_low   = {1'b0, quot_sum[63:0]} + {1'b0, quot_carry[63:0]};
  assign carry_qn0 = qn0_low[64];
  assign second = meta_reg[4][M_VALID] && after_first_reg;
  assign col_high_sum = second ? quot_sum[127:64] : qn_high_reg[63:0];
  assign col_high_carry = second ? {1'b0, quot_carry[127:64]} : {64'd0, qn_high_reg[64]};

  // Column rows
  // The tail word takes the high half of the last q*n product and the
  // carry. The six rows are compressed to two in carry-save form ahead of
  // one adder, so that the add maps to a prefix adder. The column 0 carry of
  // q*n0 is the latest input, so it takes the free low bit of the last carry
  // row.
  assign col_row[0] = {1'b0, x4_reg};
  assign col_row[1] = tail4_reg ? 68'd0 : {4'd0, qn_sum[63:0]};
  assign col_row[2] = tail4_reg ? 68'd0 : {4'd0, qn_carry[63:0]};
  assign col_row[3] = tail4_reg ? {3'd0, qn_high_reg} : {4'd0, col_high_sum};
  assign col_row[4] = tail4_reg ? 68'd0 : {3'd0, col_high_carry};
  assign col_row[5] = {64'd0, (second && !tail4_reg) ? {1'b0, carry_u_reg} : col_carry_reg};
  assign col_late = second && !tail4_reg && carry_qn0;

  // Column compression
  assign col_sum_a = col_row[0] ^ col_row[1] ^ col_row[2];
  assign col_maj_a = (col_row[0] & col_row[1]) | (col_row[0] & col_row[2]) |
                     (col_row[1] & col_row[2]);
  assign col_car_a = {col_maj_a[66:0], 1'b0};
  assign col_sum_b = col_row[3] ^ col_row[4] ^ col_row[5];
  assign col_maj_b = (col_row[3] & col_row[4]) | (col_row[3] & col_row[5]) |
                     (col_row[4] & col_row[5]);
  assign col_car_b = {col_maj_b[66:0], 1'b0};
  assign col_sum_c = col_sum_a ^ col_car_a ^ col_sum_b;
  assign col_maj_c = (col_sum_a & col_car_a) | (col_sum_a & col_sum_b) |
                     (col_car_a & col_sum_b);
  assign col_car_c = {col_maj_c[66:0], 1'b0};
  assign col_sum_d = col_sum_c ^ col_car_c ^ col_car_b;
  assign col_maj_d = (col_sum_c & col_car_c) | (col_sum_c & col_car_b) |
                     (col_car_c & col_car_b);
  assign col_car_d = {col_maj_d[66:0], col_late};
  assign col_sum = col_sum_d + col_car_d;

  // The last word of a row is added in the cycle of the next row's column 0
  always @(posedge clk) begin
    if (meta_reg[4][M_VALID] && !meta_reg[4][M_FIRST]) begin
      qn_high_reg   <= {1'b0, qn_sum[127:64]} + {1'b0, qn_carry[127:64]};
      col_carry_reg <= col_sum[67:64];
    end
    if (tail4_reg || (meta_reg[4][M_VALID] && !meta_reg[4][M_FIRST])) begin
      word_reg <= col_sum[63:0];
    end
  end

  // ROW EVENTS
  assign ev_valid    = ev_valid_reg;
  assign ev_slot     = ev_slot_reg;
  assign ev_parity   = ev_parity_reg;
  assign ev_row      = ev_row_reg;
  assign ev_q        = ev_q_reg;
  assign ev_low      = ev_low_reg;

  // OUTPUTS
  assign out_valid   = meta_reg[4][M_VALID];
  assign out_slot    = meta_reg[4][M_SLOT];
  assign out_first   = meta_reg[4][M_FIRST];
  assign out_last    = meta_reg[4][M_LAST];
  assign out_result  = meta_reg[4][M_RESULT];
  assign out_b       = b_reg[4];
  assign out_n       = n_reg[4];
  assign out_t       = word_reg;

  assign link_valid  = meta_reg[5][M_VALID];
  assign link_slot   = meta_reg[5][M_SLOT];
  assign link_first  = meta_reg[5][M_FIRST];
  assign link_last   = meta_reg[5][M_LAST];
  assign link_result = meta_reg[5][M_RESULT];
  assign link_n      = n_reg[5];

  assign word_valid  = meta_reg[6][M_VALID];
  assign word_slot   = meta_reg[6][M_SLOT];
  assign word_result = meta_reg[6][M_RESULT];
  assign word_b      = b_reg[6];
  assign word_n      = n_reg[6];

  // SLOT OCCUPANCY
  always @(*) begin
    holds_next = {NS{1'b0}};
    for (st = 1; st <= LAST_STAGE; st = st + 1) begin
      if (meta_reg[st][M_VALID]) begin
        holds_next[meta_reg[st][M_SLOT]] = 1'b1;
      end
    end
    if (ev_valid_reg) begin
      holds_next[ev_slot_reg] = 1'b1;
    end
  end

  assign holds = holds_next;

endmodule
