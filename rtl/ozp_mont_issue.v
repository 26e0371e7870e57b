// Row issue of a chain slot: row parameters, the first row's B stream and chained first rows.
`include "ozp_defs.vh"

module ozp_mont_issue #(
    parameter NUM_PE = 8,
    parameter PE_W   = 3,
    parameter PRM_W  = 75
) (
    input wire                  clk,
    input wire                  rst_n,
    input wire                  active,
    input wire [`OZP_LEN_W-1:0] len,
    input wire                  chain_ready,

    // PRODUCT PROGRESS
    input wire [           2:0] cnt_loaded,
    input wire [           2:0] cnt_rstart,
    input wire [           2:0] cnt_rdone,
    input wire [           2:0] cnt_written,
    input wire [`OZP_LEN_W-1:0] res_idx,
    input wire                  res_take,
    input wire                  res_first,
    input wire [          63:0] res_t,
    input wire                  res_begin,    // result word 0 leaves an element now

    // PRODUCT TO ISSUE
    input wire [1:0] prod_asrc,
    input wire       prod_akeep,
    input wire       prod_abank,
    input wire [1:0] prod_bsrc,
    input wire       prod_bbank,
    input wire       prod_plain,

    // BUFFER READ DATA
    input wire [63:0] a_rd_data,
    input wire [63:0] b_rd_data,
    input wire [63:0] ra_rd_data,
    input wire [63:0] rb_rd_data,
    input wire [63:0] mod_rd_data,

    // ISSUE STATE
    output wire [2:0] cnt_issued,
    output wire [1:0] issue_idx,
    output wire [1:0] is_asrc,
    output wire       is_akeep,
    output wire       is_abank,
    output wire [1:0] is_bsrc,
    output wire       is_bbank,
    output wire       is_parity,

    // BUFFER READS AND RESULT COPY
    output wire                  row_read,
    output wire [`OZP_LEN_W-1:0] rd_rows,
    output wire                  row_copy,
    output wire [`OZP_LEN_W-1:0] row_copy_idx,
    output wire [          63:0] row_copy_data,
    output wire                  b_rd_en,
    output wire [`OZP_LEN_W-1:0] b_rd_idx,
    output wire [`OZP_LEN_W-1:0] inj_idx,

    // ROW PARAMETERS
    output wire             prm_valid,
    input  wire             prm_ready,
    input  wire             entry_ready,  // element 0's queue has room
    output wire [ PE_W-1:0] prm_pe,
    output wire [PRM_W-1:0] prm_data,

    // FIRST ROW AT ELEMENT 0
    output wire        inj_req,
    input  wire        inj_start,
    input  wire        inj_rd,
    output wire        inj_any_rd,
    output wire [63:0] inj_b,
    output wire [63:0] inj_n,

    // FIRST ROW CHAINED FROM THE PREVIOUS RESULT
    output wire            chain_arm,
    output wire [PE_W-1:0] chain_pe,
    output wire            chain_taken
);

  localparam LW = `OZP_LEN_W;
  localparam CW = 3;
  localparam integer PE_LAST = NUM_PE - 1;
  localparam QUEUE_DEPTH = 4;
  localparam integer PE_COUNT = NUM_PE;

  // Row parameter fields
  localparam P_A = 0;
  localparam P_PLAIN = 64;
  localparam P_RESULT = 65;
  localparam P_PARITY = 66;
  localparam P_ROW = 67;
  localparam P_AB = 74;

  reg  [   CW-1:0] cnt_issued_reg;
  wire [   LW-1:0] len_last;
  // Read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  wire             pf_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  reg              issuing_reg;
  reg  [      1:0] is_asrc_reg;
  reg              is_akeep_reg;
  reg              is_abank_reg;
  reg  [      1:0] is_bsrc_reg;
  reg              is_bbank_reg;
  reg              is_plain_reg;
  reg              is_parity_reg;
  reg              early_reg;  // row 0 takes its A word from the B stream
  wire             issue_go;
  wire             row_zero;
  wire             early_next;
  wire             tap_copy;
  reg  [   LW-1:0] rd_rows_reg;
  reg  [   LW-1:0] pushed_rows_reg;
  reg  [ PE_W-1:0] pe_idx_reg;
  reg              inj_started_reg;
  reg  [   LW-1:0] inj_idx_reg;
  reg              inj_one_reg;
  reg              row_valid1_reg;
  reg  [   LW-1:0] row_idx1_reg;
  reg              row_valid2_reg;
  reg  [   LW-1:0] row_idx2_reg;
  reg  [     63:0] row_a2_reg;
  wire [   LW-1:0] prev_avail;
  wire             inj_ok;
  wire [     63:0] row_a1;
  wire             pf_valid;
  wire [PRM_W-1:0] prm_word;
  wire [PRM_W-1:0] tap_word;
  wire [PRM_W-1:0] pf_data;
  wire [      2:0] pf_count;
  wire             pf_pop;
  wire             pf_push;
  wire             prm_take;
  wire             issue_end;

  // Rows whose A word is the previous result, taken at the tap
  wire             tap_row;
  wire             tap_row_take;

  reg              chain_arm_reg;
  reg              chained_reg;
  reg  [ PE_W-1:0] chain_pe_reg;
  wire             row0_can;
  wire             row0_hold;
  wire             row0_chain;
  wire [ PE_W-1:0] route_pe;

  assign len_last = len - 1'b1;

  // ISSUE
  // Row parameters of a product are pushed while the previous product still
  // runs, as far as its operands are readable. RESULT and PREV words become
  // readable as the previous result streams in. A first row that enters at
  // element 0 does so once the previous result has begun, so the rows of a
  // slot reach every element in product order.
  assign issue_go   = active && !issuing_reg && chain_ready && (cnt_loaded != cnt_issued_reg);
  assign prev_avail = (cnt_rdone == cnt_issued_reg) ? len :
                      (cnt_rstart == cnt_issued_reg) ? res_idx : {LW{1'b0}};
  assign inj_ok = (cnt_rstart == cnt_issued_reg) && ((cnt_issued_reg - cnt_written) <= 3'd1);

  // A squaring of the previous result takes row 0's A word from the B stream,
  // so row 0 is read as soon as the product issues, and word 0 of the result
  // is copied into the A bank at the tap.
  assign row_zero = (rd_rows_reg == {LW{1'b0}});
  assign early_next = (prod_asrc == `OZP_ASRC_RESULT) && (prod_bsrc == `OZP_BSRC_PREV) &&
                      (cnt_rstart != cnt_issued_reg) && !(res_take && res_first);

  // A result word that reaches the tap when its row is next goes straight to
  // the row parameters, which saves the buffer read when a product follows
  // its predecessor's result closely.
  assign tap_row = issuing_reg && (is_asrc_reg == `OZP_ASRC_RESULT) && res_take &&
                   (cnt_rstart + {2'b00, res_first} == cnt_issued_reg) &&
                   (res_idx == rd_rows_reg) && (rd_rows_reg != len) &&
                   !(early_reg && row_zero) && !row_valid1_reg && !row_valid2_reg && !pf_valid;
  assign tap_row_take = tap_row && prm_take;

  assign row_read  = issuing_reg && !tap_row && (rd_rows_reg != len) &&
                     ((is_asrc_reg != `OZP_ASRC_RESULT) || (rd_rows_reg < prev_avail) ||
                      (early_reg && row_zero)) &&
                     ({1'b0, pf_count} + {3'd0, row_valid1_reg} + {3'd0, row_valid2_reg} <
                      QUEUE_DEPTH);
  assign row_a1    = (is_asrc_reg == `OZP_ASRC_RESULT) ? ra_rd_data :
                     (is_asrc_reg == `OZP_ASRC_ONE) ? {63'd0, (row_idx1_reg == {LW{1'b0}})} :
                     a_rd_data;

  // The parameter queue is bypassed while empty
  assign prm_take = prm_valid && prm_ready;
  assign pf_pop = pf_valid && prm_take;
  assign pf_push = row_valid2_reg && (pf_valid || !prm_take);

  // CHAINED FIRST ROW
  // When the previous product's last row runs on an element other than the
  // last one, this product's row 0 takes its B stream straight from the
  // result words of that element, in the element after it. Its parameters
  // must be there before the result begins, so the row is armed only while
  // the result has not begun. Otherwise it enters at element 0.
  assign row0_can   = (pushed_rows_reg == {LW{1'b0}}) && !inj_started_reg && !chained_reg &&
                      (len >= PE_COUNT[LW-1:0]) && (pe_idx_reg != {PE_W{1'b0}}) &&
                      (is_bsrc_reg == `OZP_BSRC_PREV) && (cnt_rstart != cnt_issued_reg) &&
                      !res_begin && !(res_take && res_first);
  assign row0_chain = row0_can;
  assign row0_hold  = (pushed_rows_reg == {LW{1'b0}}) && !row0_can && !inj_ok;
  assign route_pe   = ((pushed_rows_reg == {LW{1'b0}}) && !row0_chain) ? {PE_W{1'b0}} : pe_idx_reg;

  // The chain is taken with the previous result's word 0
  assign chain_taken = chain_arm_reg && res_take && res_first;

  always @(posedge clk) begin
    if (!rst_n || !active) begin
      chain_arm_reg <= 1'b0;
      chain_pe_reg  <= {PE_W{1'b0}};
    end else begin
      if (issuing_reg && prm_take && row0_chain) begin
        chain_arm_reg <= 1'b1;
        chain_pe_reg  <= pe_idx_reg;
      end else if (chain_taken) begin
        chain_arm_reg <= 1'b0;
      end
    end
  end

  assign issue_end = issuing_reg && (pushed_rows_reg == len) &&
                     (chained_reg ? inj_started_reg : (inj_idx_reg == len));

  always @(posedge clk) begin
    if (!rst_n || !active) begin
      issuing_reg     <= 1'b0;
      cnt_issued_reg  <= {CW{1'b0}};
      rd_rows_reg     <= {LW{1'b0}};
      pushed_rows_reg <= {LW{1'b0}};
      pe_idx_reg      <= {PE_W{1'b0}};
      inj_started_reg <= 1'b0;
      chained_reg     <= 1'b0;
      inj_idx_reg     <= {LW{1'b0}};
      row_valid1_reg  <= 1'b0;
      row_valid2_reg  <= 1'b0;
      is_asrc_reg     <= 2'd0;
      is_akeep_reg    <= 1'b0;
      is_abank_reg    <= 1'b0;
      is_bsrc_reg     <= 2'd0;
      is_bbank_reg    <= 1'b0;
      is_plain_reg    <= 1'b0;
      is_parity_reg   <= 1'b0;
      early_reg       <= 1'b0;
    end else begin
      row_valid1_reg <= row_read;
      row_valid2_reg <= row_valid1_reg;
      if (row_read || tap_row_take) begin
        rd_rows_reg <= rd_rows_reg + 1'b1;
      end
      if (prm_take) begin
        pushed_rows_reg <= pushed_rows_reg + 1'b1;
        pe_idx_reg      <= (route_pe == PE_LAST[PE_W-1:0]) ? {PE_W{1'b0}} : route_pe + 1'b1;
      end
      if (issuing_reg && prm_take && row0_chain) begin
        chained_reg <= 1'b1;
      end
      if (inj_start || chain_taken) begin
        inj_started_reg <= 1'b1;
      end
      if (inj_rd) begin
        inj_idx_reg <= inj_idx_reg + 1'b1;
      end
      if (issue_go) begin
        issuing_reg     <= 1'b1;
        is_asrc_reg     <= prod_asrc;
        is_akeep_reg    <= prod_akeep;
        is_abank_reg    <= prod_abank;
        is_bsrc_reg     <= prod_bsrc;
        is_bbank_reg    <= prod_bbank;
        is_plain_reg    <= prod_plain;
        is_parity_reg   <= issue_idx[0];
        early_reg       <= early_next;
        rd_rows_reg     <= {LW{1'b0}};
        pushed_rows_reg <= {LW{1'b0}};
        inj_started_reg <= 1'b0;
        chained_reg     <= 1'b0;
        inj_idx_reg     <= {LW{1'b0}};
      end else if (issue_end) begin
        issuing_reg    <= 1'b0;
        cnt_issued_reg <= cnt_issued_reg + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    row_idx1_reg <= rd_rows_reg;
    row_idx2_reg <= row_idx1_reg;
    row_a2_reg   <= row_a1;
    inj_one_reg  <= (inj_idx_reg == {LW{1'b0}});
  end

  assign prm_word[P_A+:64]   = row_a2_reg;
  assign prm_word[P_PLAIN]   = is_plain_reg;
  assign prm_word[P_RESULT]  = (row_idx2_reg == len_last);
  assign prm_word[P_PARITY]  = is_parity_reg;
  assign prm_word[P_ROW+:LW] = row_idx2_reg;
  assign prm_word[P_AB]      = early_reg && (row_idx2_reg == {LW{1'b0}});

  assign tap_word[P_A+:64]   = res_t;
  assign tap_word[P_PLAIN]   = is_plain_reg;
  assign tap_word[P_RESULT]  = (rd_rows_reg == len_last);
  assign tap_word[P_PARITY]  = is_parity_reg;
  assign tap_word[P_ROW+:LW] = rd_rows_reg;
  assign tap_word[P_AB]      = 1'b0;

  ozp_fifo #(
      .WIDTH(PRM_W),
      .DEPTH(QUEUE_DEPTH),
      .AW   (2)
  ) u_prm_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (!active),
      .in_valid (pf_push),
      .in_ready (pf_in_ready),
      .in_data  (prm_word),
      .out_valid(pf_valid),
      .out_ready(pf_pop),
      .out_data (pf_data),
      .count    (pf_count)
  );

  assign prm_valid = active && (pf_valid || row_valid2_reg || tap_row) && !row0_hold;
  assign prm_pe = route_pe;
  assign prm_data = pf_valid ? pf_data : row_valid2_reg ? prm_word : tap_word;

  // Row 0 reaches element 0 two cycles after the start, so its parameters
  // may still be on their way in the start cycle. With inj_ok the previous
  // result has begun, so row 0 cannot be armed and goes to element 0. Its
  // push is then formed from element 0's ready alone, which keeps the
  // request clear of the arm test and the element select.
  assign inj_req   = active && issuing_reg && !inj_started_reg && !chained_reg && inj_ok &&
                     ((pushed_rows_reg != {LW{1'b0}}) ||
                      ((pf_valid || row_valid2_reg || tap_row) && entry_ready));
  assign inj_b     = (is_bsrc_reg == `OZP_BSRC_PREV) ? rb_rd_data :
                     (is_bsrc_reg == `OZP_BSRC_STAGE) ? b_rd_data : {63'd0, inj_one_reg};
  assign inj_n = mod_rd_data;
  assign b_rd_en = inj_rd;
  assign b_rd_idx = inj_idx_reg;

  assign chain_arm = chain_arm_reg;
  assign chain_pe = chain_pe_reg;

  assign cnt_issued = cnt_issued_reg;
  assign issue_idx = cnt_issued_reg[1:0];
  assign is_asrc = is_asrc_reg;
  assign is_akeep = is_akeep_reg;
  assign is_abank = is_abank_reg;
  assign is_bsrc = is_bsrc_reg;
  assign is_bbank = is_bbank_reg;
  assign is_parity = is_parity_reg;
  assign rd_rows = rd_rows_reg;
  assign tap_copy = early_reg && issuing_reg && res_take && res_first &&
                    (cnt_rstart + 1'b1 == cnt_issued_reg);
  assign row_copy = tap_copy || tap_row_take ||
                    (row_valid1_reg && (is_asrc_reg == `OZP_ASRC_RESULT) &&
                     !(early_reg && (row_idx1_reg == {LW{1'b0}})));
  assign row_copy_idx = (tap_copy || tap_row_take) ? res_idx : row_idx1_reg;
  assign row_copy_data = (tap_copy || tap_row_take) ? res_t : row_a1;
  assign inj_idx = inj_idx_reg;
  assign inj_any_rd = inj_rd;

endmodule
