// Single-bit flips into array, accumulator, buffer, wrap FIFO and store state, steered by the fault campaign.
`include "ozp_defs.vh"

module ozp_flip_inject #(
    parameter NUM_PE = 8
) (
    input wire                  clk,
    input wire                  rst_n,
    input wire                  job_valid,
    input wire                  job_ready,
    input wire [`OZP_CTX_W-1:0] job_ctx
);

  localparam NS = `OZP_NUM_SLOT;
  localparam NC = `OZP_NUM_CTX;

  // Point classes, as the campaign driver counts them
  localparam CL_ARRAY = 0;
  localparam CL_ACC = 1;
  localparam CL_BUFFER = 2;
  localparam CL_WRAP = 3;
  localparam CL_STORE = 4;

  // Point numbering
  localparam PE_REGS = 40;
  localparam SLOT_REGS = 27;
  localparam SLOT_MEMS = 11;
  localparam WRAP_REGS = 12;
  localparam WRAP_MEMS = 6;
  localparam BASE_PE = 0;
  localparam BASE_SLOT = BASE_PE + NUM_PE * PE_REGS;
  localparam BASE_SLOT_MEM = BASE_SLOT + NS * SLOT_REGS;
  localparam BASE_WRAP = BASE_SLOT_MEM + NS * SLOT_MEMS;
  localparam BASE_WRAP_MEM = BASE_WRAP + WRAP_REGS;
  localparam BASE_STORE = BASE_WRAP_MEM + WRAP_MEMS;

  import "DPI-C" function void ozp_flip_declare(
    input int    point,
    input int    point_class,
    input int    width,
    input int    depth,
    input string name
  );
  import "DPI-C" function int ozp_flip_due(
    output int bit_index,
    output int word
  );
  import "DPI-C" function int ozp_flip_checks_off();
  import "DPI-C" function void ozp_flip_job(input int ctx);
  import "DPI-C" function void ozp_flip_applied(input int held);

  // SCHEDULE
  // The driver names the point at a rising edge, and the flip is made in the
  // low half of the next cycle, so the flipped register feeds exactly one
  // evaluation of its fan-out before its own next-state logic takes over.
  int due_point;
  int due_bit;
  int due_word;
  int next_point;
  int next_bit;
  int next_word;
  bit checks_off;
  logic [127:0] flip_value;

  initial begin
    due_point  = -1;
    checks_off = 1'b0;
  end

  always @(posedge clk) begin
    next_point = ozp_flip_due(next_bit, next_word);
    due_point  = next_point;
    due_bit    = next_bit;
    due_word   = next_word;
    checks_off = ozp_flip_checks_off() != 0;
    if (rst_n && job_valid && job_ready) ozp_flip_job(int'(job_ctx));
  end

  // CHECKS HELD OFF
  // For the rerun that decides whether a flip changes a result, every
  // detection that ends or retries a job is held low.
  genvar ctx_index;
  generate
    for (ctx_index = 0; ctx_index < NC; ctx_index = ctx_index + 1) begin : g_wdog_off
      always @(negedge clk) begin
        if (checks_off) force ozp_pka.u_fault_mgr.g_ctx[ctx_index].u_ctx.expired_reg = 1'b0;
      end
    end
  endgenerate

  always @(negedge clk) begin
    if (checks_off) begin
      force ozp_pka.arr_det_valid = '0;
      force ozp_pka.ded_ctx = '0;
      force ozp_pka.alu_rsp_det = 1'b0;
      force ozp_pka.seq_det_verify = '0;
    end
  end

  // One register point: declared once, then a force of the flipped value and
  // an immediate release, so the register keeps the wrong value until its
  // next write.
`define OZP_FLIP_REG(ID, CLASS, PATH, NAME) \
  initial ozp_flip_declare(ID, CLASS, $bits(PATH), 0, NAME); \
  always @(negedge clk) begin \
    if (due_point == (ID)) begin \
      flip_value = 128'(PATH) ^ (128'd1 << due_bit); \
      force PATH = flip_value[$bits(PATH)-1:0]; \
      release PATH; \
      ozp_flip_applied(int'(PATH == flip_value[$bits(PATH)-1:0])); \
    end \
  end

  // One memory point: a deposit of the flipped word, since a macro model has
  // no port to force.
`define OZP_FLIP_MEM(ID, CLASS, PATH, DEPTH, NAME) \
  initial ozp_flip_declare(ID, CLASS, $bits(PATH[0]), DEPTH, NAME); \
  always @(negedge clk) begin \
    if (due_point == (ID)) begin \
      flip_value = 128'(PATH[due_word] ^ (64'd1 << due_bit)); \
      PATH[due_word] = flip_value[63:0]; \
      ozp_flip_applied(int'(PATH[due_word] == flip_value[63:0])); \
    end \
  end

  // PROCESSING ELEMENTS
  genvar pe;
  generate
    for (pe = 0; pe < NUM_PE; pe = pe + 1) begin : g_pe
      localparam B = BASE_PE + pe * PE_REGS;
      // row and pipeline registers
      `OZP_FLIP_REG(B + 0, CL_ARRAY, ozp_pka.u_mont_array.g_pe[pe].u_pe.a_row_reg, $sformatf("pe%0d.a_row_reg", pe))
      `OZP_FLIP_REG(B + 1, CL_ARRAY, ozp_pka.u_mont_array.g_pe[pe].u_pe.plain_row_reg, $sformatf("pe%0d.plain_row_reg", pe))
      `OZP_FLIP_REG(B + 2, CL_ARRAY, ozp_pka.u_mont_array.g_pe[pe].u_pe.result_row_reg, $sformatf("pe%0d.result_row_reg", pe))
      `OZP_FLIP_REG(B + 3, CL_ARRAY, ozp_pka.u_mont_array.g_pe[pe].u_pe.meta_reg[1], $sformatf("pe%0d.meta_reg[1]", pe))
      `OZP_FLIP_REG(B + 4, CL_ARRAY, ozp_pka.u_mont_array.g_pe[pe].u_pe.meta_reg[6], $sformatf("pe%0d.meta_reg[6]", pe))
      `OZP_FLIP_REG(B + 5, CL_ARRAY, ozp_pka.u_mont_array.g_pe[pe].u_pe.b_reg[1], $sformatf("pe%0d.b_reg[1]", pe))
      `OZP_FLIP_REG(B + 6, CL_ARRAY, ozp_pka.u_mont_array.g_pe[pe].u_pe.b_reg[6], $sformatf("pe%0d.b_reg[6]", pe))
      `OZP_FLIP_REG(B + 7, CL_ARRAY, ozp_pka.u_mont_array.g_pe[pe].u_pe.n_reg[1], $sformatf("pe%0d.n_reg[1]", pe))
      `OZP_FLIP_REG(B + 8, CL_ARRAY, ozp_pka.u_mont_array.g_pe[pe].u_pe.n_reg[6], $sformatf("pe%0d.n_reg[6]", pe))
      `OZP_FLIP_REG(B + 9, CL_ARRAY, ozp_pka.u_mont_array.g_pe[pe].u_pe.parity1_reg, $sformatf("pe%0d.parity1_reg", pe))
      `OZP_FLIP_REG(B + 10, CL_ARRAY, ozp_pka.u_mont_array.g_pe[pe].u_pe.row1_reg, $sformatf("pe%0d.row1_reg", pe))
      `OZP_FLIP_REG(B + 11, CL_ARRAY, ozp_pka.u_mont_array.g_pe[pe].u_pe.row2_reg, $sformatf("pe%0d.row2_reg", pe))
      `OZP_FLIP_REG(B + 12, CL_ARRAY, ozp_pka.u_mont_array.g_pe[pe].u_pe.row3_reg, $sformatf("pe%0d.row3_reg", pe))
      `OZP_FLIP_REG(B + 13, CL_ARRAY, ozp_pka.u_mont_array.g_pe[pe].u_pe.q_reg, $sformatf("pe%0d.q_reg", pe))
      `OZP_FLIP_REG(B + 14, CL_ARRAY, ozp_pka.u_mont_array.g_pe[pe].u_pe.tail_pending_reg, $sformatf("pe%0d.tail_pending_reg", pe))
      `OZP_FLIP_REG(B + 15, CL_ARRAY, ozp_pka.u_mont_array.g_pe[pe].u_pe.tail4_reg, $sformatf("pe%0d.tail4_reg", pe))
      `OZP_FLIP_REG(B + 16, CL_ARRAY, ozp_pka.u_mont_array.g_pe[pe].u_pe.after_first_reg, $sformatf("pe%0d.after_first_reg", pe))
      // carry-save and sum registers
      `OZP_FLIP_REG(B + 17, CL_ACC, ozp_pka.u_mont_array.g_pe[pe].u_pe.ab_low3_reg, $sformatf("pe%0d.ab_low3_reg", pe))
      `OZP_FLIP_REG(B + 18, CL_ACC, ozp_pka.u_mont_array.g_pe[pe].u_pe.u_ab.sum_lo_reg, $sformatf("pe%0d.u_ab.sum_lo_reg", pe))
      `OZP_FLIP_REG(B + 19, CL_ACC, ozp_pka.u_mont_array.g_pe[pe].u_pe.u_ab.carry_lo_reg, $sformatf("pe%0d.u_ab.carry_lo_reg", pe))
      `OZP_FLIP_REG(B + 20, CL_ACC, ozp_pka.u_mont_array.g_pe[pe].u_pe.u_qn.sum_lo_reg, $sformatf("pe%0d.u_qn.sum_lo_reg", pe))
      `OZP_FLIP_REG(B + 21, CL_ACC, ozp_pka.u_mont_array.g_pe[pe].u_pe.high3_reg, $sformatf("pe%0d.high3_reg", pe))
      `OZP_FLIP_REG(B + 22, CL_ACC, ozp_pka.u_mont_array.g_pe[pe].u_pe.high_prev_reg, $sformatf("pe%0d.high_prev_reg", pe))
      `OZP_FLIP_REG(B + 23, CL_ACC, ozp_pka.u_mont_array.g_pe[pe].u_pe.carry_u_reg, $sformatf("pe%0d.carry_u_reg", pe))
      `OZP_FLIP_REG(B + 24, CL_ACC, ozp_pka.u_mont_array.g_pe[pe].u_pe.x4_reg, $sformatf("pe%0d.x4_reg", pe))
      `OZP_FLIP_REG(B + 25, CL_ACC, ozp_pka.u_mont_array.g_pe[pe].u_pe.qn_high_reg, $sformatf("pe%0d.qn_high_reg", pe))
      `OZP_FLIP_REG(B + 26, CL_ACC, ozp_pka.u_mont_array.g_pe[pe].u_pe.col_carry_reg, $sformatf("pe%0d.col_carry_reg", pe))
      `OZP_FLIP_REG(B + 27, CL_ACC, ozp_pka.u_mont_array.g_pe[pe].u_pe.word_reg, $sformatf("pe%0d.word_reg", pe))
      `OZP_FLIP_REG(B + 28, CL_ACC, ozp_pka.u_mont_array.g_pe[pe].u_pe.u_qn.carry_lo_reg, $sformatf("pe%0d.u_qn.carry_lo_reg", pe))
      `OZP_FLIP_REG(B + 29, CL_ACC, ozp_pka.u_mont_array.g_pe[pe].u_pe.u_quot.sum_lo_reg, $sformatf("pe%0d.u_quot.sum_lo_reg", pe))
      `OZP_FLIP_REG(B + 30, CL_ACC, ozp_pka.u_mont_array.g_pe[pe].u_pe.u_quot.carry_lo_reg, $sformatf("pe%0d.u_quot.carry_lo_reg", pe))
      `OZP_FLIP_REG(B + 31, CL_ACC, ozp_pka.u_mont_array.g_pe[pe].u_pe.t3_reg, $sformatf("pe%0d.t3_reg", pe))
      `OZP_FLIP_REG(B + 32, CL_ARRAY, ozp_pka.u_mont_array.g_pe[pe].u_pe.np1_reg, $sformatf("pe%0d.np1_reg", pe))
      `OZP_FLIP_REG(B + 33, CL_ARRAY, ozp_pka.u_mont_array.g_pe[pe].u_pe.np2_reg, $sformatf("pe%0d.np2_reg", pe))
      `OZP_FLIP_REG(B + 34, CL_ACC, ozp_pka.u_mont_array.g_pe[pe].u_pe.u_ab.g_full.sum_hi_reg, $sformatf("pe%0d.u_ab.sum_hi_reg", pe))
      `OZP_FLIP_REG(B + 35, CL_ACC, ozp_pka.u_mont_array.g_pe[pe].u_pe.u_ab.g_full.carry_hi_reg, $sformatf("pe%0d.u_ab.carry_hi_reg", pe))
      `OZP_FLIP_REG(B + 36, CL_ACC, ozp_pka.u_mont_array.g_pe[pe].u_pe.u_qn.g_full.sum_hi_reg, $sformatf("pe%0d.u_qn.sum_hi_reg", pe))
      `OZP_FLIP_REG(B + 37, CL_ACC, ozp_pka.u_mont_array.g_pe[pe].u_pe.u_qn.g_full.carry_hi_reg, $sformatf("pe%0d.u_qn.carry_hi_reg", pe))
      `OZP_FLIP_REG(B + 38, CL_ACC, ozp_pka.u_mont_array.g_pe[pe].u_pe.u_quot.g_full.sum_hi_reg, $sformatf("pe%0d.u_quot.sum_hi_reg", pe))
      `OZP_FLIP_REG(B + 39, CL_ACC, ozp_pka.u_mont_array.g_pe[pe].u_pe.u_quot.g_full.carry_hi_reg, $sformatf("pe%0d.u_quot.carry_hi_reg", pe))
    end
  endgenerate

  // SLOTS
  genvar slot;
  generate
    for (slot = 0; slot < NS; slot = slot + 1) begin : g_slot
      localparam B = BASE_SLOT + slot * SLOT_REGS;
      localparam M = BASE_SLOT_MEM + slot * SLOT_MEMS;
      // issue registers
      `OZP_FLIP_REG(B + 0, CL_ARRAY, ozp_pka.u_mont_array.g_slot[slot].u_slot.u_issue.cnt_issued_reg, $sformatf("slot%0d.issue.cnt_issued_reg", slot))
      `OZP_FLIP_REG(B + 1, CL_ARRAY, ozp_pka.u_mont_array.g_slot[slot].u_slot.u_issue.issuing_reg, $sformatf("slot%0d.issue.issuing_reg", slot))
      `OZP_FLIP_REG(B + 2, CL_ARRAY, ozp_pka.u_mont_array.g_slot[slot].u_slot.u_issue.is_asrc_reg, $sformatf("slot%0d.issue.is_asrc_reg", slot))
      `OZP_FLIP_REG(B + 3, CL_ARRAY, ozp_pka.u_mont_array.g_slot[slot].u_slot.u_issue.is_akeep_reg, $sformatf("slot%0d.issue.is_akeep_reg", slot))
      `OZP_FLIP_REG(B + 4, CL_ARRAY, ozp_pka.u_mont_array.g_slot[slot].u_slot.u_issue.is_abank_reg, $sformatf("slot%0d.issue.is_abank_reg", slot))
      `OZP_FLIP_REG(B + 5, CL_ARRAY, ozp_pka.u_mont_array.g_slot[slot].u_slot.u_issue.is_bsrc_reg, $sformatf("slot%0d.issue.is_bsrc_reg", slot))
      `OZP_FLIP_REG(B + 6, CL_ARRAY, ozp_pka.u_mont_array.g_slot[slot].u_slot.u_issue.is_bbank_reg, $sformatf("slot%0d.issue.is_bbank_reg", slot))
      `OZP_FLIP_REG(B + 7, CL_ARRAY, ozp_pka.u_mont_array.g_slot[slot].u_slot.u_issue.is_plain_reg, $sformatf("slot%0d.issue.is_plain_reg", slot))
      `OZP_FLIP_REG(B + 8, CL_ARRAY, ozp_pka.u_mont_array.g_slot[slot].u_slot.u_issue.is_parity_reg, $sformatf("slot%0d.issue.is_parity_reg", slot))
      `OZP_FLIP_REG(B + 9, CL_ARRAY, ozp_pka.u_mont_array.g_slot[slot].u_slot.u_issue.early_reg, $sformatf("slot%0d.issue.early_reg", slot))
      `OZP_FLIP_REG(B + 10, CL_ARRAY, ozp_pka.u_mont_array.g_slot[slot].u_slot.u_issue.rd_rows_reg, $sformatf("slot%0d.issue.rd_rows_reg", slot))
      `OZP_FLIP_REG(B + 11, CL_ARRAY, ozp_pka.u_mont_array.g_slot[slot].u_slot.u_issue.pushed_rows_reg, $sformatf("slot%0d.issue.pushed_rows_reg", slot))
      `OZP_FLIP_REG(B + 12, CL_ARRAY, ozp_pka.u_mont_array.g_slot[slot].u_slot.u_issue.pe_idx_reg, $sformatf("slot%0d.issue.pe_idx_reg", slot))
      `OZP_FLIP_REG(B + 13, CL_ARRAY, ozp_pka.u_mont_array.g_slot[slot].u_slot.u_issue.inj_idx_reg, $sformatf("slot%0d.issue.inj_idx_reg", slot))
      `OZP_FLIP_REG(B + 14, CL_ARRAY, ozp_pka.u_mont_array.g_slot[slot].u_slot.u_issue.row_valid1_reg, $sformatf("slot%0d.issue.row_valid1_reg", slot))
      `OZP_FLIP_REG(B + 15, CL_ARRAY, ozp_pka.u_mont_array.g_slot[slot].u_slot.u_issue.row_idx1_reg, $sformatf("slot%0d.issue.row_idx1_reg", slot))
      `OZP_FLIP_REG(B + 16, CL_ARRAY, ozp_pka.u_mont_array.g_slot[slot].u_slot.u_issue.row_valid2_reg, $sformatf("slot%0d.issue.row_valid2_reg", slot))
      `OZP_FLIP_REG(B + 17, CL_ARRAY, ozp_pka.u_mont_array.g_slot[slot].u_slot.u_issue.row_idx2_reg, $sformatf("slot%0d.issue.row_idx2_reg", slot))
      `OZP_FLIP_REG(B + 18, CL_ARRAY, ozp_pka.u_mont_array.g_slot[slot].u_slot.u_issue.row_a2_reg, $sformatf("slot%0d.issue.row_a2_reg", slot))
      `OZP_FLIP_REG(B + 19, CL_ARRAY, ozp_pka.u_mont_array.g_slot[slot].u_slot.u_issue.chain_pe_reg, $sformatf("slot%0d.issue.chain_pe_reg", slot))
      // row counts and slot parameters
      `OZP_FLIP_REG(B + 20, CL_ARRAY, ozp_pka.u_mont_array.g_slot[slot].u_slot.len_reg, $sformatf("slot%0d.len_reg", slot))
      `OZP_FLIP_REG(B + 21, CL_ARRAY, ozp_pka.u_mont_array.g_slot[slot].u_slot.nprime_reg, $sformatf("slot%0d.nprime_reg", slot))
      `OZP_FLIP_REG(B + 22, CL_ARRAY, ozp_pka.u_mont_array.g_slot[slot].u_slot.cnt_rstart_reg, $sformatf("slot%0d.cnt_rstart_reg", slot))
      `OZP_FLIP_REG(B + 23, CL_ARRAY, ozp_pka.u_mont_array.g_slot[slot].u_slot.cnt_rdone_reg, $sformatf("slot%0d.cnt_rdone_reg", slot))
      `OZP_FLIP_REG(B + 24, CL_ARRAY, ozp_pka.u_mont_array.g_slot[slot].u_slot.res_idx_reg, $sformatf("slot%0d.res_idx_reg", slot))
      `OZP_FLIP_REG(B + 25, CL_ARRAY, ozp_pka.u_mont_array.g_slot[slot].u_slot.wr_idx_reg, $sformatf("slot%0d.wr_idx_reg", slot))
      `OZP_FLIP_REG(B + 26, CL_ARRAY, ozp_pka.u_mont_array.g_slot[slot].u_slot.wr_total_reg, $sformatf("slot%0d.wr_total_reg", slot))
      // buffer words, one macro per point (row 1 holds addresses 128 to 255)
      `OZP_FLIP_MEM(M + 0, CL_BUFFER, ozp_pka.u_mont_array.g_slot[slot].u_slot.u_mod_ram.gen_macro.gen_row[0].gen_col[0].u_macro.mem, 128, $sformatf("slot%0d.modulus", slot))
      `OZP_FLIP_MEM(M + 1, CL_BUFFER, ozp_pka.u_mont_array.g_slot[slot].u_slot.g_a_stage[0].u_a_stage.gen_macro.gen_row[0].gen_col[0].u_macro.mem, 128, $sformatf("slot%0d.a_stage0", slot))
      `OZP_FLIP_MEM(M + 2, CL_BUFFER, ozp_pka.u_mont_array.g_slot[slot].u_slot.g_a_stage[1].u_a_stage.gen_macro.gen_row[0].gen_col[0].u_macro.mem, 128, $sformatf("slot%0d.a_stage1", slot))
      `OZP_FLIP_MEM(M + 3, CL_BUFFER, ozp_pka.u_mont_array.g_slot[slot].u_slot.u_b_stage.gen_macro.gen_row[0].gen_col[0].u_macro.mem, 128, $sformatf("slot%0d.b_stage.row0", slot))
      `OZP_FLIP_MEM(M + 4, CL_BUFFER, ozp_pka.u_mont_array.g_slot[slot].u_slot.u_b_stage.gen_macro.gen_row[1].gen_col[0].u_macro.mem, 128, $sformatf("slot%0d.b_stage.row1", slot))
      `OZP_FLIP_MEM(M + 5, CL_BUFFER, ozp_pka.u_mont_array.g_slot[slot].u_slot.u_result_a.gen_macro.gen_row[0].gen_col[0].u_macro.mem, 128, $sformatf("slot%0d.result_a", slot))
      `OZP_FLIP_MEM(M + 6, CL_BUFFER, ozp_pka.u_mont_array.g_slot[slot].u_slot.u_result_b.gen_macro.gen_row[0].gen_col[0].u_macro.mem, 128, $sformatf("slot%0d.result_b", slot))
      `OZP_FLIP_MEM(M + 7, CL_BUFFER, ozp_pka.u_mont_array.g_slot[slot].u_slot.u_result_high.gen_macro.gen_row[0].gen_col[0].u_macro.mem, 128, $sformatf("slot%0d.result_high.row0", slot))
      `OZP_FLIP_MEM(M + 8, CL_BUFFER, ozp_pka.u_mont_array.g_slot[slot].u_slot.u_result_low.gen_macro.gen_row[0].gen_col[0].u_macro.mem, 128, $sformatf("slot%0d.result_low.row0", slot))
      `OZP_FLIP_MEM(M + 9, CL_BUFFER, ozp_pka.u_mont_array.g_slot[slot].u_slot.u_result_high.gen_macro.gen_row[1].gen_col[0].u_macro.mem, 128, $sformatf("slot%0d.result_high.row1", slot))
      `OZP_FLIP_MEM(M + 10, CL_BUFFER, ozp_pka.u_mont_array.g_slot[slot].u_slot.u_result_low.gen_macro.gen_row[1].gen_col[0].u_macro.mem, 128, $sformatf("slot%0d.result_low.row1", slot))
    end
  endgenerate

  // WRAP FIFO
  `OZP_FLIP_REG(BASE_WRAP + 0, CL_WRAP, ozp_pka.u_mont_array.u_wrap.line_b_reg[0], "wrap.line_b_reg[0]")
  `OZP_FLIP_REG(BASE_WRAP + 1, CL_WRAP, ozp_pka.u_mont_array.u_wrap.line_b_reg[1], "wrap.line_b_reg[1]")
  `OZP_FLIP_REG(BASE_WRAP + 2, CL_WRAP, ozp_pka.u_mont_array.u_wrap.line_n_reg[0], "wrap.line_n_reg[0]")
  `OZP_FLIP_REG(BASE_WRAP + 3, CL_WRAP, ozp_pka.u_mont_array.u_wrap.line_n_reg[1], "wrap.line_n_reg[1]")
  `OZP_FLIP_REG(BASE_WRAP + 4, CL_WRAP, ozp_pka.u_mont_array.u_wrap.line_t_reg[0], "wrap.line_t_reg[0]")
  `OZP_FLIP_REG(BASE_WRAP + 5, CL_WRAP, ozp_pka.u_mont_array.u_wrap.line_t_reg[1], "wrap.line_t_reg[1]")
  `OZP_FLIP_REG(BASE_WRAP + 6, CL_WRAP, ozp_pka.u_mont_array.u_wrap.out_b_reg, "wrap.out_b_reg")
  `OZP_FLIP_REG(BASE_WRAP + 7, CL_WRAP, ozp_pka.u_mont_array.u_wrap.out_n_reg, "wrap.out_n_reg")
  `OZP_FLIP_REG(BASE_WRAP + 8, CL_WRAP, ozp_pka.u_mont_array.u_wrap.t_out_reg, "wrap.t_out_reg")
  `OZP_FLIP_REG(BASE_WRAP + 9, CL_WRAP, ozp_pka.u_mont_array.u_wrap.out_valid_reg, "wrap.out_valid_reg")
  `OZP_FLIP_REG(BASE_WRAP + 10, CL_WRAP, ozp_pka.u_mont_array.u_wrap.run_left_reg, "wrap.run_left_reg")
  `OZP_FLIP_REG(BASE_WRAP + 11, CL_WRAP, ozp_pka.u_mont_array.u_wrap.rd_ptr_reg, "wrap.rd_ptr_reg")
  `OZP_FLIP_MEM(BASE_WRAP_MEM + 0, CL_WRAP, ozp_pka.u_mont_array.u_wrap.u_bn_ram.gen_macro.gen_row[0].gen_col[0].u_macro.mem, 128, "wrap.bn_ram.row0.col0")
  `OZP_FLIP_MEM(BASE_WRAP_MEM + 1, CL_WRAP, ozp_pka.u_mont_array.u_wrap.u_bn_ram.gen_macro.gen_row[0].gen_col[1].u_macro.mem, 128, "wrap.bn_ram.row0.col1")
  `OZP_FLIP_MEM(BASE_WRAP_MEM + 2, CL_WRAP, ozp_pka.u_mont_array.u_wrap.u_bn_ram.gen_macro.gen_row[1].gen_col[0].u_macro.mem, 128, "wrap.bn_ram.row1.col0")
  `OZP_FLIP_MEM(BASE_WRAP_MEM + 3, CL_WRAP, ozp_pka.u_mont_array.u_wrap.u_bn_ram.gen_macro.gen_row[1].gen_col[1].u_macro.mem, 128, "wrap.bn_ram.row1.col1")
  `OZP_FLIP_MEM(BASE_WRAP_MEM + 4, CL_WRAP, ozp_pka.u_mont_array.u_wrap.u_t_ram.gen_macro.gen_row[0].gen_col[0].u_macro.mem, 128, "wrap.t_ram.row0")
  `OZP_FLIP_MEM(BASE_WRAP_MEM + 5, CL_WRAP, ozp_pka.u_mont_array.u_wrap.u_t_ram.gen_macro.gen_row[1].gen_col[0].u_macro.mem, 128, "wrap.t_ram.row1")

  // OPERAND STORE
  // A store word is 72 bits across the low 39-bit macro and the high one, so
  // code bits are flipped as well as data bits.
  genvar bank;
  generate
    for (bank = 0; bank < 2 * NC; bank = bank + 1) begin : g_bank
      localparam ID = BASE_STORE + bank;
      initial ozp_flip_declare(ID, CL_STORE, 72, `OZP_BANK_WORDS, $sformatf("store.bank%0d", bank));
      always @(negedge clk) begin
        if (due_point == ID) ozp_flip_applied(1);
        if (due_point == ID && due_bit < 39)
          ozp_pka.u_opstore.gen_bank[bank].u_bank.u_ram.gen_macro.u_macro_lo.mem[due_word] =
              ozp_pka.u_opstore.gen_bank[bank].u_bank.u_ram.gen_macro.u_macro_lo.mem[due_word] ^ (39'd1 << due_bit);
        if (due_point == ID && due_bit >= 39)
          ozp_pka.u_opstore.gen_bank[bank].u_bank.u_ram.gen_macro.u_macro_hi.mem[due_word] =
              ozp_pka.u_opstore.gen_bank[bank].u_bank.u_ram.gen_macro.u_macro_hi.mem[due_word] ^ (39'd1 << (due_bit - 39));
      end
    end
  endgenerate

`undef OZP_FLIP_REG
`undef OZP_FLIP_MEM

endmodule
