// Residue, range and length checks of one chain slot.
`include "ozp_defs.vh"

module ozp_mont_check (
    input wire                  clk,
    input wire                  rst_n,
    input wire                  clear,
    input wire [`OZP_LEN_W-1:0] len,

    // STORE READS OF N, A AND B
    input wire        load_valid,
    input wire [ 1:0] load_target,
    input wire        load_bank,
    input wire        load_first,
    input wire [63:0] load_data,

    // OPERAND SOURCES AT ISSUE
    input wire       issue_valid,
    input wire       issue_parity,
    input wire [1:0] issue_asrc,
    input wire       issue_akeep,
    input wire       issue_abank,
    input wire [1:0] issue_bsrc,
    input wire       issue_bbank,

    // ROW EVENTS
    input wire        ev_valid,
    input wire        ev_parity,
    input wire [63:0] ev_q,
    input wire [63:0] ev_low,

    // RESULT WORDS
    input wire        res_valid,
    input wire        res_first,
    input wire        res_last,
    input wire        res_plain,
    input wire        res_parity,
    input wire [63:0] res_t,
    input wire [63:0] res_n,

    // RESULT WORDS WRITTEN TO THE STORE
    input  wire        wr_start,
    input  wire        wr_parity,
    input  wire        wr_valid,
    input  wire [63:0] wr_data,
    input  wire        wr_end,
    output wire        wr_done,

    output wire       det_valid,
    output wire [1:0] det_code,
    output wire       done
);

  localparam LW = `OZP_LEN_W;
  localparam RW = 16;  // residues modulo 2^16 - 1
  localparam WW = RW + 2;  // sum of the four chunks of a word
  localparam AW = RW + 3;  // accumulator with a deferred end-around carry
  localparam TW = RW + 4;  // result accumulator plus the plain low half
  localparam PW = RW + 8;  // residue times one byte of another
  localparam DW = RW + 3;  // sum of the nine terms of A·B + Q·N − T
  localparam TARGET_MOD = 2'd0;
  localparam TARGET_A = 2'd2;
  localparam TARGET_B = 2'd3;

  // Chunk sum of a word
  function [WW-1:0] res_word;
    input [63:0] w;
    begin
      res_word = {2'b00, w[15:0]} + {2'b00, w[31:16]} + {2'b00, w[47:32]} + {2'b00, w[63:48]};
    end
  endfunction

  // Adds a word sum and folds the accumulator's carries back in. The result
  // stays below 2^19, so no second carry pass is needed in the loop.
  function [AW-1:0] res_acc;
    input [AW-1:0] acc;
    input [WW-1:0] w;
    begin
      res_acc = {3'b000, acc[RW-1:0]} + {{(AW - 3) {1'b0}}, acc[AW-1:RW]} + {1'b0, w};
    end
  endfunction

  // Full fold to 16 bits, where 2^16 - 1 still stands for 0
  function [RW-1:0] res_fold;
    input [TW-1:0] v;
    reg [RW:0] s;
    begin
      s        = {1'b0, v[RW-1:0]} + {{(2 * RW - TW + 1) {1'b0}}, v[TW-1:RW]};
      res_fold = s[RW-1:0] + {{(RW - 1) {1'b0}}, s[RW]};
    end
  endfunction

  integer            k;

  // INPUT STAGE
  reg                load_valid_reg;
  reg     [     1:0] load_target_reg;
  reg                load_bank_reg;
  reg                load_first_reg;
  reg     [  WW-1:0] load_word_reg;
  reg                issue_valid_reg;
  reg                issue_parity_reg;
  reg                issue_aone_reg;
  reg                issue_abank_reg;
  reg                issue_bone_reg;
  reg                issue_bbank_reg;
  reg                ev_valid_reg;
  reg                ev_parity_reg;
  reg     [  WW-1:0] ev_q_word_reg;
  reg     [  WW-1:0] ev_low_word_reg;
  reg                res_valid_reg;
  reg                res_first_reg;
  reg                res_last_reg;
  reg                res_plain_reg;
  reg                res_parity_reg;
  reg                res_below_reg;
  reg     [  WW-1:0] res_word_reg;
  reg                wr_start_reg;
  reg                wr_parity_reg;
  reg                wr_valid_reg;
  reg                wr_end_reg;
  reg     [  WW-1:0] wr_word_reg;

  // RANGE COMPARE
  reg                below_reg;
  reg                n_top_reg;
  wire    [    63:0] two_n;
  wire               below_so_far;
  wire               below_next;

  // ACCUMULATORS
  reg     [  AW-1:0] n_res_reg;
  reg     [  AW-1:0] a_bank_res_reg    [0:1];
  reg     [  AW-1:0] b_bank_res_reg    [0:1];
  reg     [  AW-1:0] a_res_reg         [0:1];
  reg                a_prev_reg        [0:1];
  reg                a_keep_reg        [0:1];
  reg     [  AW-1:0] b_res_reg         [0:1];
  reg                b_prev_reg        [0:1];
  reg     [  AW-1:0] q_res_reg         [0:1];
  reg     [  AW-1:0] low_res_reg       [0:1];
  reg     [  LW-1:0] rows_reg          [0:1];
  reg     [  AW-1:0] t_res_reg;
  reg     [  AW-1:0] prev_res_reg;
  reg     [  AW-1:0] last_a_res_reg;
  wire    [  AW-1:0] t_base;
  wire    [  AW-1:0] t_res_next;
  wire    [  AW-1:0] low_sel;
  wire    [  TW-1:0] t_full;
  wire    [  AW-1:0] a_res_now;
  wire               product_end;

  // CHECK PIPELINE
  reg                c1_valid_reg;
  reg                c1_plain_reg;
  reg                c1_below_reg;
  reg                c1_rows_ok_reg;
  reg     [  AW-1:0] c1_a_reg;
  reg     [  AW-1:0] c1_b_reg;
  reg     [  AW-1:0] c1_q_reg;
  reg     [  AW-1:0] c1_n_reg;
  reg     [  TW-1:0] c1_t_reg;

  reg                c2_valid_reg;
  reg                c2_plain_reg;
  reg                c2_below_reg;
  reg                c2_rows_ok_reg;
  reg     [  RW-1:0] c2_a_reg;
  reg     [  RW-1:0] c2_b_reg;
  reg     [  RW-1:0] c2_q_reg;
  reg     [  RW-1:0] c2_n_reg;
  reg     [  RW-1:0] c2_t_reg;

  reg                c3_valid_reg;
  reg                c3_below_reg;
  reg                c3_rows_ok_reg;
  reg                c3_plain_reg;
  reg     [  PW-1:0] c3_ab_lo_reg;
  reg     [  PW-1:0] c3_ab_hi_reg;
  reg     [  PW-1:0] c3_qn_lo_reg;
  reg     [  PW-1:0] c3_qn_hi_reg;
  reg     [  RW-1:0] c3_t_neg_reg;

  reg                c4_valid_reg;
  reg                c4_range_bad_reg;
  reg                c4_length_bad_reg;
  reg     [  DW-1:0] c4_diff_reg;
  reg                c1_parity_reg;
  reg                c2_parity_reg;

  wire    [2*RW-1:0] ab_lo_value;
  wire    [2*RW-1:0] ab_hi_value;
  wire    [2*RW-1:0] qn_lo_value;
  wire    [2*RW-1:0] qn_hi_value;
  wire    [  DW-1:0] diff_next;
  wire    [    RW:0] diff_fold;
  wire               residue_bad;

  reg                det_valid_reg;
  reg     [     1:0] det_code_reg;
  reg                done_reg;
  reg                wr_done_reg;
  wire               product_bad;

  // READ-BACK OF WRITTEN RESULTS
  reg     [  RW-1:0] kept_t_reg        [0:1];
  reg                wr_side_reg;
  reg     [  AW-1:0] wr_res_reg;
  reg                wr_cmp_valid_reg;
  reg     [  RW-1:0] wr_sum_reg;
  reg     [  RW-1:0] wr_kept_reg;
  wire               wr_bad;

  // INPUT STAGE
  // Every input is registered once, words as chunk sums. All later logic sees
  // the inputs one cycle late, so loads, issues, row events and results keep
  // their order.
  always @(posedge clk) begin
    if (!rst_n || clear) begin
      load_valid_reg  <= 1'b0;
      issue_valid_reg <= 1'b0;
      ev_valid_reg    <= 1'b0;
      res_valid_reg   <= 1'b0;
      wr_start_reg    <= 1'b0;
      wr_valid_reg    <= 1'b0;
      wr_end_reg      <= 1'b0;
    end else begin
      load_valid_reg  <= load_valid;
      issue_valid_reg <= issue_valid;
      ev_valid_reg    <= ev_valid;
      res_valid_reg   <= res_valid;
      wr_start_reg    <= wr_start;
      wr_valid_reg    <= wr_valid;
      wr_end_reg      <= wr_end;
    end
  end

  always @(posedge clk) begin
    load_target_reg  <= load_target;
    load_bank_reg    <= load_bank;
    load_first_reg   <= load_first;
    load_word_reg    <= res_word(load_data);
    issue_parity_reg <= issue_parity;
    issue_aone_reg   <= (issue_asrc == `OZP_ASRC_ONE);
    issue_abank_reg  <= issue_abank;
    issue_bone_reg   <= (issue_bsrc == `OZP_BSRC_ONE);
    issue_bbank_reg  <= issue_bbank;
    ev_parity_reg    <= ev_parity;
    ev_q_word_reg    <= res_word(ev_q);
    ev_low_word_reg  <= res_word(ev_low);
    res_first_reg    <= res_first;
    res_last_reg     <= res_last;
    res_plain_reg    <= res_plain;
    res_parity_reg   <= res_parity;
    res_below_reg    <= below_next;
    res_word_reg     <= res_word(res_t);
    wr_parity_reg    <= wr_parity;
    wr_word_reg      <= res_word(wr_data);
  end

  // RANGE COMPARE
  // The result is compared with 2N from the low word up. The last word that
  // differs decides.
  assign two_n        = {res_n[62:0], res_first ? 1'b0 : n_top_reg};
  assign below_so_far = !res_first && below_reg;
  assign below_next   = (res_t < two_n) || ((res_t == two_n) && below_so_far);

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      below_reg <= 1'b0;
      n_top_reg <= 1'b0;
    end else if (res_valid) begin
      below_reg <= below_next;
      n_top_reg <= res_n[63];
    end
  end

  // OPERAND RESIDUES AS LOADED
  always @(posedge clk) begin
    if (!rst_n || clear) begin
      n_res_reg <= {AW{1'b0}};
      for (k = 0; k < 2; k = k + 1) begin
        a_bank_res_reg[k] <= {AW{1'b0}};
        b_bank_res_reg[k] <= {AW{1'b0}};
      end
    end else if (load_valid_reg) begin
      case (load_target_reg)
        TARGET_MOD: begin
          n_res_reg <= res_acc(load_first_reg ? {AW{1'b0}} : n_res_reg, load_word_reg);
        end
        TARGET_A: begin
          a_bank_res_reg[load_bank_reg] <=
              res_acc(load_first_reg ? {AW{1'b0}} : a_bank_res_reg[load_bank_reg], load_word_reg);
        end
        TARGET_B: begin
          b_bank_res_reg[load_bank_reg] <=
              res_acc(load_first_reg ? {AW{1'b0}} : b_bank_res_reg[load_bank_reg], load_word_reg);
        end
        default: ;
      endcase
    end
  end

  // SOURCES PER PRODUCT
  // Products alternate between two sets, because the rows of the next product
  // start before the result of this one has streamed out. The source kinds
  // are taken at issue and the residues one cycle later with the loads, so a
  // stage word loaded just before the issue is counted.
  always @(posedge clk) begin
    if (!rst_n || clear) begin
      for (k = 0; k < 2; k = k + 1) begin
        a_prev_reg[k] <= 1'b0;
        a_keep_reg[k] <= 1'b0;
        b_prev_reg[k] <= 1'b0;
      end
    end else if (issue_valid) begin
      a_prev_reg[issue_parity] <= (issue_asrc == `OZP_ASRC_RESULT);
      a_keep_reg[issue_parity] <= issue_akeep;
      b_prev_reg[issue_parity] <= (issue_bsrc == `OZP_BSRC_PREV);
    end
  end

  // ROW SUMS AND THE SECOND ROW COUNT
  always @(posedge clk) begin
    if (!rst_n || clear) begin
      for (k = 0; k < 2; k = k + 1) begin
        a_res_reg[k]   <= {AW{1'b0}};
        b_res_reg[k]   <= {AW{1'b0}};
        q_res_reg[k]   <= {AW{1'b0}};
        low_res_reg[k] <= {AW{1'b0}};
        rows_reg[k]    <= {LW{1'b0}};
      end
    end else begin
      if (issue_valid_reg) begin
        a_res_reg[issue_parity_reg]   <= issue_aone_reg ? {{(AW - 1) {1'b0}}, 1'b1} :
                                         a_bank_res_reg[issue_abank_reg];
        b_res_reg[issue_parity_reg]   <= issue_bone_reg ? {{(AW - 1) {1'b0}}, 1'b1} :
                                         b_bank_res_reg[issue_bbank_reg];
        q_res_reg[issue_parity_reg] <= {AW{1'b0}};
        low_res_reg[issue_parity_reg] <= {AW{1'b0}};
        rows_reg[issue_parity_reg] <= {LW{1'b0}};
      end
      if (ev_valid_reg) begin
        q_res_reg[ev_parity_reg]   <= res_acc(q_res_reg[ev_parity_reg], ev_q_word_reg);
        low_res_reg[ev_parity_reg] <= res_acc(low_res_reg[ev_parity_reg], ev_low_word_reg);
        rows_reg[ev_parity_reg]    <= rows_reg[ev_parity_reg] + 1'b1;
      end
    end
  end

  // RESULT RESIDUE
  // A plain product adds the low half shifted out by its rows
  assign t_base = res_first_reg ? {AW{1'b0}} : t_res_reg;
  assign t_res_next = res_acc(t_base, res_word_reg);
  assign low_sel = res_plain_reg ? low_res_reg[res_parity_reg] : {AW{1'b0}};
  assign t_full      = {4'h0, t_base[RW-1:0]} + {{(TW - 3) {1'b0}}, t_base[AW-1:RW]} +
                       {2'b00, res_word_reg} + {1'b0, low_sel};
  assign product_end = res_valid_reg && res_last_reg;

  // A KEEP operand has the A residue of the product before it
  assign a_res_now   = a_keep_reg[res_parity_reg] ? last_a_res_reg :
                       a_prev_reg[res_parity_reg] ? prev_res_reg : a_res_reg[res_parity_reg];

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      t_res_reg      <= {AW{1'b0}};
      prev_res_reg   <= {AW{1'b0}};
      last_a_res_reg <= {{(AW - 1) {1'b0}}, 1'b1};
    end else if (res_valid_reg) begin
      t_res_reg <= t_res_next;
      if (res_last_reg) begin
        prev_res_reg   <= t_res_next;
        last_a_res_reg <= a_res_now;
      end
    end
  end

  // CHECK PIPELINE
  always @(posedge clk) begin
    if (!rst_n || clear) begin
      c1_valid_reg  <= 1'b0;
      c2_valid_reg  <= 1'b0;
      c3_valid_reg  <= 1'b0;
      c4_valid_reg  <= 1'b0;
      det_valid_reg <= 1'b0;
      det_code_reg  <= `OZP_DET_NONE;
      done_reg      <= 1'b0;
      wr_done_reg   <= 1'b0;
    end else begin
      c1_valid_reg  <= product_end;
      c2_valid_reg  <= c1_valid_reg;
      c3_valid_reg  <= c2_valid_reg;
      c4_valid_reg  <= c3_valid_reg;
      det_valid_reg <= product_bad || wr_bad;
      det_code_reg  <= (product_bad && residue_bad) ? `OZP_DET_RESIDUE :
                       (product_bad && c4_range_bad_reg) ? `OZP_DET_RANGE :
                       product_bad ? `OZP_DET_LENGTH :
                       wr_bad ? `OZP_DET_RESIDUE : `OZP_DET_NONE;
      done_reg      <= c4_valid_reg;
      wr_done_reg   <= wr_cmp_valid_reg;
    end
  end

  // Raw sums
  always @(posedge clk) begin
    c1_plain_reg   <= res_plain_reg;
    c1_parity_reg  <= res_parity_reg;
    c1_below_reg   <= res_below_reg;
    c1_rows_ok_reg <= (rows_reg[res_parity_reg] == len);
    c1_a_reg       <= a_res_now;
    c1_b_reg       <= b_prev_reg[res_parity_reg] ? prev_res_reg : b_res_reg[res_parity_reg];
    c1_q_reg       <= q_res_reg[res_parity_reg];
    c1_n_reg       <= n_res_reg;
    c1_t_reg       <= t_full;
  end

  // Fold
  always @(posedge clk) begin
    c2_plain_reg   <= c1_plain_reg;
    c2_parity_reg  <= c1_parity_reg;
    c2_below_reg   <= c1_below_reg;
    c2_rows_ok_reg <= c1_rows_ok_reg;
    c2_a_reg       <= res_fold({1'b0, c1_a_reg});
    c2_b_reg       <= res_fold({1'b0, c1_b_reg});
    c2_q_reg       <= res_fold({1'b0, c1_q_reg});
    c2_n_reg       <= res_fold({1'b0, c1_n_reg});
    c2_t_reg       <= res_fold(c1_t_reg);
  end

  // Partial products
  // A plain product has no Q·N term, so a quotient that is not zero there
  // shows as a residue mismatch.
  always @(posedge clk) begin
    c3_plain_reg   <= c2_plain_reg;
    c3_below_reg   <= c2_below_reg;
    c3_rows_ok_reg <= c2_rows_ok_reg;
    c3_ab_lo_reg   <= c2_a_reg * c2_b_reg[7:0];
    c3_ab_hi_reg   <= c2_a_reg * c2_b_reg[15:8];
    c3_qn_lo_reg   <= c2_plain_reg ? {PW{1'b0}} : c2_q_reg * c2_n_reg[7:0];
    c3_qn_hi_reg   <= c2_plain_reg ? {PW{1'b0}} : c2_q_reg * c2_n_reg[15:8];
    c3_t_neg_reg   <= ~c2_t_reg;
  end

  // Term sum
  // The one's complement of T is -T modulo 2^16 - 1
  assign ab_lo_value = {8'h00, c3_ab_lo_reg};
  assign ab_hi_value = {c3_ab_hi_reg, 8'h00};
  assign qn_lo_value = {8'h00, c3_qn_lo_reg};
  assign qn_hi_value = {c3_qn_hi_reg, 8'h00};
  assign diff_next   = {3'b000, ab_lo_value[RW-1:0]} + {3'b000, ab_lo_value[2*RW-1:RW]} +
                       {3'b000, ab_hi_value[RW-1:0]} + {3'b000, ab_hi_value[2*RW-1:RW]} +
                       {3'b000, qn_lo_value[RW-1:0]} + {3'b000, qn_lo_value[2*RW-1:RW]} +
                       {3'b000, qn_hi_value[RW-1:0]} + {3'b000, qn_hi_value[2*RW-1:RW]} +
                       {3'b000, c3_t_neg_reg};

  always @(posedge clk) begin
    c4_range_bad_reg  <= !c3_plain_reg && !c3_below_reg;
    c4_length_bad_reg <= !c3_rows_ok_reg;
    c4_diff_reg       <= diff_next;
  end

  // Decision
  // The folded difference is below 2^16 + 7, so it is a multiple of
  // 2^16 - 1 only as 0 or 2^16 - 1.
  assign diff_fold = {1'b0, c4_diff_reg[RW-1:0]} +
                     {{(2 * RW - DW + 1) {1'b0}}, c4_diff_reg[DW-1:RW]};
  assign residue_bad = (diff_fold != {(RW + 1) {1'b0}}) && (diff_fold != {1'b0, {RW{1'b1}}});
  assign product_bad = c4_valid_reg && (residue_bad || c4_range_bad_reg || c4_length_bad_reg);

  // READ-BACK OF WRITTEN RESULTS
  // The folded T residue of each product is kept per parity until its words
  // have been written. Every word accepted by the store port is summed again
  // and compared with it, so a flip in the result buffers, the write queue or
  // the port register after the residue check is still caught.
  always @(posedge clk) begin
    if (!rst_n || clear) begin
      kept_t_reg[0] <= {RW{1'b0}};
      kept_t_reg[1] <= {RW{1'b0}};
    end else if (c2_valid_reg) begin
      kept_t_reg[c2_parity_reg] <= c2_t_reg;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      wr_side_reg      <= 1'b0;
      wr_res_reg       <= {AW{1'b0}};
      wr_cmp_valid_reg <= 1'b0;
    end else begin
      if (wr_start_reg) begin
        wr_side_reg <= wr_parity_reg;
        wr_res_reg  <= {AW{1'b0}};
      end else if (wr_valid_reg) begin
        wr_res_reg <= res_acc(wr_res_reg, wr_word_reg);
      end
      wr_cmp_valid_reg <= wr_end_reg;
    end
  end

  always @(posedge clk) begin
    wr_sum_reg  <= res_fold({1'b0, wr_res_reg});
    wr_kept_reg <= kept_t_reg[wr_side_reg];
  end

  // 2^16 - 1 and 0 are the same residue
  assign wr_bad = wr_cmp_valid_reg &&
                  ((wr_sum_reg == {RW{1'b1}}) ? {RW{1'b0}} : wr_sum_reg) !=
                  ((wr_kept_reg == {RW{1'b1}}) ? {RW{1'b0}} : wr_kept_reg);

  assign det_valid = det_valid_reg;
  assign det_code = det_code_reg;
  assign done = done_reg;
  assign wr_done = wr_done_reg;

endmodule
