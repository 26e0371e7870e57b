// Single-bit flips into array, accumulator, buffer, wrap FIFO, store and control state, steered by the fault campaign.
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
  import "DPI-C" function void ozp_flip_scope(
    input int point,
    input int scope,
    input int copy,
    input int row
  );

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
      `OZP_FLIP_REG(B + 34, CL_ACC, ozp_pka.u_mont_array.g_pe[pe].u_pe.u_ab.sum_hi_reg, $sformatf("pe%0d.u_ab.sum_hi_reg", pe))
      `OZP_FLIP_REG(B + 35, CL_ACC, ozp_pka.u_mont_array.g_pe[pe].u_pe.u_ab.carry_hi_reg, $sformatf("pe%0d.u_ab.carry_hi_reg", pe))
      `OZP_FLIP_REG(B + 36, CL_ACC, ozp_pka.u_mont_array.g_pe[pe].u_pe.u_qn.sum_hi_reg, $sformatf("pe%0d.u_qn.sum_hi_reg", pe))
      `OZP_FLIP_REG(B + 37, CL_ACC, ozp_pka.u_mont_array.g_pe[pe].u_pe.u_qn.carry_hi_reg, $sformatf("pe%0d.u_qn.carry_hi_reg", pe))
      `OZP_FLIP_REG(B + 38, CL_ACC, ozp_pka.u_mont_array.g_pe[pe].u_pe.u_quot.sum_hi_reg, $sformatf("pe%0d.u_quot.sum_hi_reg", pe))
      `OZP_FLIP_REG(B + 39, CL_ACC, ozp_pka.u_mont_array.g_pe[pe].u_pe.u_quot.carry_hi_reg, $sformatf("pe%0d.u_quot.carry_hi_reg", pe))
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

  // CONTROL REGISTERS
  // The control set flips these registers of the sequencer, the DMA's command
  // and realignment paths, the ring manager and the fault manager. The DMA's
  // read-beat FIFO words and staging words hold operand data and are left
  // out. The watchdog's expired_reg is left out too, because the rerun with
  // the checks held off forces it low and a flip there would release it.
  localparam CL_SEQ = 5;
  localparam CL_DMA = 6;
  localparam CL_RING = 7;
  localparam CL_FAULT = 8;
  localparam SC_UNIT = 0;
  localparam SC_CTX = 1;
  localparam SC_RING = 2;
  localparam NR = `OZP_NUM_RING;

  localparam SEQ_REGS = 36;
  localparam SEQ_CTX_REGS = 177;
  localparam DMA_REGS = 121;
  localparam DMA_CTX_REGS = 2;
  localparam RING_REGS = 23;
  localparam RING_CTX_REGS = 1;
  localparam RING_RING_REGS = 13;
  localparam FAULT_REGS = 3;
  localparam FAULT_CTX_REGS = 15;
  localparam BASE_SEQ = BASE_STORE + 2 * NC;
  localparam BASE_SEQ_CTX = BASE_SEQ + SEQ_REGS;
  localparam BASE_DMA = BASE_SEQ_CTX + NC * SEQ_CTX_REGS;
  localparam BASE_DMA_CTX = BASE_DMA + DMA_REGS;
  localparam BASE_RING = BASE_DMA_CTX + NC * DMA_CTX_REGS;
  localparam BASE_RING_CTX = BASE_RING + RING_REGS;
  localparam BASE_RING_RING = BASE_RING_CTX + NC * RING_CTX_REGS;
  localparam BASE_FAULT = BASE_RING_RING + NR * RING_RING_REGS;
  localparam BASE_FAULT_CTX = BASE_FAULT + FAULT_REGS;

  // One control register, forced and released like a register point. ROW is
  // the point of copy 0, which lets the driver move a flip to another context
  // or ring.
`define OZP_FLIP_CONTROL(ID, CLASS, SCOPE, COPY, ROW, PATH, NAME) \
  initial begin \
    ozp_flip_declare(ID, CLASS, $bits(PATH), 0, NAME); \
    ozp_flip_scope(ID, SCOPE, COPY, ROW); \
  end \
  always @(negedge clk) begin \
    if (due_point == (ID)) begin \
      control_value = 1024'(PATH) ^ (1024'd1 << due_bit); \
      force PATH = control_value[$bits(PATH)-1:0]; \
      release PATH; \
      ozp_flip_applied(int'(PATH == control_value[$bits(PATH)-1:0])); \
    end \
  end

  // One word of a FIFO held in flops, written in place like a macro word.
`define OZP_FLIP_CONTROL_WORDS(ID, CLASS, PATH, NAME) \
  initial begin \
    ozp_flip_declare(ID, CLASS, $bits(PATH[0]), $size(PATH), NAME); \
    ozp_flip_scope(ID, SC_UNIT, 0, ID); \
  end \
  always @(negedge clk) begin \
    if (due_point == (ID)) begin \
      control_value = 1024'(PATH[due_word]) ^ (1024'd1 << due_bit); \
      PATH[due_word] = control_value[$bits(PATH[0])-1:0]; \
      ozp_flip_applied(int'(PATH[due_word] == control_value[$bits(PATH[0])-1:0])); \
    end \
  end

`define OZP_SEQ(K, PATH) \
  `OZP_FLIP_CONTROL(BASE_SEQ + K, CL_SEQ, SC_UNIT, 0, BASE_SEQ + K, ozp_pka.u_exp_seq.PATH, `"seq.PATH`")
`define OZP_SEQ_CTX(K, PATH) \
  `OZP_FLIP_CONTROL(BASE_SEQ_CTX + ctx * SEQ_CTX_REGS + K, CL_SEQ, SC_CTX, ctx, BASE_SEQ_CTX + K, \
                    ozp_pka.u_exp_seq.g_ctx[ctx].u_ctx.PATH, $sformatf(`"seq.ctx%0d.PATH`", ctx))
`define OZP_DMA(K, PATH) \
  `OZP_FLIP_CONTROL(BASE_DMA + K, CL_DMA, SC_UNIT, 0, BASE_DMA + K, ozp_pka.u_dma.PATH, `"dma.PATH`")
`define OZP_DMA_WORDS(K, PATH) \
  `OZP_FLIP_CONTROL_WORDS(BASE_DMA + K, CL_DMA, ozp_pka.u_dma.PATH, `"dma.PATH`")
`define OZP_DMA_CTX(K, PATH) \
  `OZP_FLIP_CONTROL(BASE_DMA_CTX + ctx * DMA_CTX_REGS + K, CL_DMA, SC_CTX, ctx, BASE_DMA_CTX + K, \
                    ozp_pka.u_dma.PATH, $sformatf(`"dma.ctx%0d.PATH`", ctx))
`define OZP_RING(K, PATH) \
  `OZP_FLIP_CONTROL(BASE_RING + K, CL_RING, SC_UNIT, 0, BASE_RING + K, ozp_pka.u_ring_mgr.PATH, `"ring.PATH`")
`define OZP_RING_CTX(K, PATH) \
  `OZP_FLIP_CONTROL(BASE_RING_CTX + ctx * RING_CTX_REGS + K, CL_RING, SC_CTX, ctx, BASE_RING_CTX + K, \
                    ozp_pka.u_ring_mgr.PATH, $sformatf(`"ring.ctx%0d.PATH`", ctx))
`define OZP_RING_RING(K, PATH) \
  `OZP_FLIP_CONTROL(BASE_RING_RING + ring * RING_RING_REGS + K, CL_RING, SC_RING, ring, BASE_RING_RING + K, \
                    ozp_pka.u_ring_mgr.g_ring[ring].PATH, $sformatf(`"ring.ring%0d.PATH`", ring))
`define OZP_FAULT(K, PATH) \
  `OZP_FLIP_CONTROL(BASE_FAULT + K, CL_FAULT, SC_UNIT, 0, BASE_FAULT + K, ozp_pka.u_fault_mgr.PATH, `"fault.PATH`")
`define OZP_FAULT_CTX(K, PATH) \
  `OZP_FLIP_CONTROL(BASE_FAULT_CTX + ctx * FAULT_CTX_REGS + K, CL_FAULT, SC_CTX, ctx, BASE_FAULT_CTX + K, \
                    ozp_pka.u_fault_mgr.g_ctx[ctx].u_ctx.PATH, $sformatf(`"fault.ctx%0d.PATH`", ctx))

  logic [1023:0] control_value;

  // SEQUENCER
  `OZP_SEQ(0, u_done_chan.out_valid_reg)
  `OZP_SEQ(1, u_done_chan.out_id_reg)
  `OZP_SEQ(2, u_done_chan.out_data_reg)
  `OZP_SEQ(3, u_done_chan.u_arb.above_reg)
  `OZP_SEQ(4, u_wd_chan.out_valid_reg)
  `OZP_SEQ(5, u_wd_chan.out_id_reg)
  `OZP_SEQ(6, u_wd_chan.out_data_reg)
  `OZP_SEQ(7, u_wd_chan.u_arb.above_reg)
  `OZP_SEQ(8, u_ld_chan.out_valid_reg)
  `OZP_SEQ(9, u_ld_chan.out_id_reg)
  `OZP_SEQ(10, u_ld_chan.out_data_reg)
  `OZP_SEQ(11, u_ld_chan.u_arb.above_reg)
  `OZP_SEQ(12, u_st_chan.out_valid_reg)
  `OZP_SEQ(13, u_st_chan.out_id_reg)
  `OZP_SEQ(14, u_st_chan.out_data_reg)
  `OZP_SEQ(15, u_st_chan.u_arb.above_reg)
  `OZP_SEQ(16, u_alu_chan.out_valid_reg)
  `OZP_SEQ(17, u_alu_chan.out_id_reg)
  `OZP_SEQ(18, u_alu_chan.out_data_reg)
  `OZP_SEQ(19, u_alu_chan.u_arb.above_reg)
  `OZP_SEQ(20, u_slots.owned_reg)
  `OZP_SEQ(21, u_slots.owner_reg)
  `OZP_SEQ(22, u_slots.hold_reg)
  `OZP_SEQ(23, u_slots.cmd_valid_reg)
  `OZP_SEQ(24, u_slots.cmd_data_reg)
  `OZP_SEQ(25, u_slots.u_slot_arb.above_reg)
  `OZP_SEQ(26, u_window.state_reg)
  `OZP_SEQ(27, u_window.engine_reg)
  `OZP_SEQ(28, u_window.base_reg)
  `OZP_SEQ(29, u_window.pos_reg)
  `OZP_SEQ(30, u_window.got_low_reg)
  `OZP_SEQ(31, u_window.low_reg)
  `OZP_SEQ(32, u_window.high_reg)
  `OZP_SEQ(33, u_window.rsp_reg)
  `OZP_SEQ(34, u_window.bits_reg)
  `OZP_SEQ(35, u_window.u_win_arb.above_reg)

  genvar ctx;
  generate
    for (ctx = 0; ctx < NC; ctx = ctx + 1) begin : g_seq_ctx
      `OZP_SEQ_CTX(0, state_reg)
      `OZP_SEQ_CTX(1, status_reg)
      `OZP_SEQ_CTX(2, ld_count_reg)
      `OZP_SEQ_CTX(3, loaded_reg)
      `OZP_SEQ_CTX(4, st_res_reg)
      `OZP_SEQ_CTX(5, retried_reg)
      `OZP_SEQ_CTX(6, ld_err_reg)
      `OZP_SEQ_CTX(7, ld_index_reg)
      `OZP_SEQ_CTX(8, st_out_reg)
      `OZP_SEQ_CTX(9, alu_sent_reg)
      `OZP_SEQ_CTX(10, alu_wait_reg)
      `OZP_SEQ_CTX(11, alu_index_reg)
      `OZP_SEQ_CTX(12, n_size_bad_reg)
      `OZP_SEQ_CTX(13, n_even_reg)
      `OZP_SEQ_CTX(14, x_zero_reg)
      `OZP_SEQ_CTX(15, base_bad_reg)
      `OZP_SEQ_CTX(16, fold_bad_reg)
      `OZP_SEQ_CTX(17, verify_fail_reg)
      `OZP_SEQ_CTX(18, wd_early_reg)
      `OZP_SEQ_CTX(19, bound_ready_reg)
      `OZP_SEQ_CTX(20, wd_count_en_reg)
      `OZP_SEQ_CTX(21, u_job.opcode_reg)
      `OZP_SEQ_CTX(22, u_job.flags_reg)
      `OZP_SEQ_CTX(23, u_job.window_field_reg)
      `OZP_SEQ_CTX(24, u_job.n_words_reg)
      `OZP_SEQ_CTX(25, u_job.p_words_reg)
      `OZP_SEQ_CTX(26, u_job.q_words_reg)
      `OZP_SEQ_CTX(27, u_job.x_bits_reg)
      `OZP_SEQ_CTX(28, u_job.y_bits_reg)
      `OZP_SEQ_CTX(29, u_job.e_bits_reg)
      `OZP_SEQ_CTX(30, u_job.reserved_reg)
      `OZP_SEQ_CTX(31, u_job.ptr_result_reg)
      `OZP_SEQ_CTX(32, u_job.ptr_n_reg)
      `OZP_SEQ_CTX(33, u_job.ptr_a_reg)
      `OZP_SEQ_CTX(34, u_job.ptr_b_reg)
      `OZP_SEQ_CTX(35, u_job.ptr_x_reg)
      `OZP_SEQ_CTX(36, u_job.ptr_y_reg)
      `OZP_SEQ_CTX(37, u_job.ptr_p_reg)
      `OZP_SEQ_CTX(38, u_job.ptr_q_reg)
      `OZP_SEQ_CTX(39, u_job.ptr_qinv_reg)
      `OZP_SEQ_CTX(40, u_job.ptr_e_reg)
      `OZP_SEQ_CTX(41, u_job.ptr_r2n_reg)
      `OZP_SEQ_CTX(42, u_job.ptr_r2p_reg)
      `OZP_SEQ_CTX(43, u_job.ptr_r2q_reg)
      `OZP_SEQ_CTX(44, u_job.run_reg)
      `OZP_SEQ_CTX(45, u_job.modexp_reg)
      `OZP_SEQ_CTX(46, u_job.multi_reg)
      `OZP_SEQ_CTX(47, u_job.fold_reg)
      `OZP_SEQ_CTX(48, u_job.crt_reg)
      `OZP_SEQ_CTX(49, u_job.r2n_reg)
      `OZP_SEQ_CTX(50, u_job.r2p_reg)
      `OZP_SEQ_CTX(51, u_job.r2q_reg)
      `OZP_SEQ_CTX(52, u_job.window_reg)
      `OZP_SEQ_CTX(53, u_job.words_reg)
      `OZP_SEQ_CTX(54, u_job.len_reg)
      `OZP_SEQ_CTX(55, u_job.p_len_reg)
      `OZP_SEQ_CTX(56, u_job.q_len_reg)
      `OZP_SEQ_CTX(57, u_job.x_len_reg)
      `OZP_SEQ_CTX(58, u_job.x_words_reg)
      `OZP_SEQ_CTX(59, u_job.x_bytes_reg)
      `OZP_SEQ_CTX(60, u_job.x_exp_bits_reg)
      `OZP_SEQ_CTX(61, u_job.y_len_reg)
      `OZP_SEQ_CTX(62, u_job.y_words_reg)
      `OZP_SEQ_CTX(63, u_job.y_bytes_reg)
      `OZP_SEQ_CTX(64, u_job.e_len_reg)
      `OZP_SEQ_CTX(65, u_job.e_words_reg)
      `OZP_SEQ_CTX(66, u_job.e_bytes_reg)
      `OZP_SEQ_CTX(67, u_job.squares_reg)
      `OZP_SEQ_CTX(68, u_job.odd_part_reg)
      `OZP_SEQ_CTX(69, u_job.p_squares_reg)
      `OZP_SEQ_CTX(70, u_job.p_odd_reg)
      `OZP_SEQ_CTX(71, u_job.q_squares_reg)
      `OZP_SEQ_CTX(72, u_job.q_odd_reg)
      `OZP_SEQ_CTX(73, u_chains.u_bound.step_reg)
      `OZP_SEQ_CTX(74, u_chains.u_bound.load_reg)
      `OZP_SEQ_CTX(75, u_chains.u_bound.sum_reg)
      `OZP_SEQ_CTX(76, u_chains.u_bound.mcand_reg)
      `OZP_SEQ_CTX(77, u_chains.u_bound.mplier_reg)
      `OZP_SEQ_CTX(78, u_chains.u_bound.prod_reg)
      `OZP_SEQ_CTX(79, u_chains.u_bound.count_reg)
      `OZP_SEQ_CTX(80, u_chains.u_bound.rem_reg)
      `OZP_SEQ_CTX(81, u_chains.u_bound.quot_reg)
      `OZP_SEQ_CTX(82, u_chains.u_bound.chunks_p_reg)
      `OZP_SEQ_CTX(83, u_chains.u_bound.chunks_q_reg)
      `OZP_SEQ_CTX(84, u_chains.u_bound.chunks_g_reg)
      `OZP_SEQ_CTX(85, u_chains.u_bound.ti_a_reg)
      `OZP_SEQ_CTX(86, u_chains.u_bound.ti_b_reg)
      `OZP_SEQ_CTX(87, u_chains.u_bound.tw_a_reg)
      `OZP_SEQ_CTX(88, u_chains.u_bound.tw_b_reg)
      `OZP_SEQ_CTX(89, u_chains.u_bound.ll_n_reg)
      `OZP_SEQ_CTX(90, u_chains.u_bound.ll_p_reg)
      `OZP_SEQ_CTX(91, u_chains.u_bound.ll_q_reg)
      `OZP_SEQ_CTX(92, u_chains.u_bound.ll_b_reg)
      `OZP_SEQ_CTX(93, u_chains.u_bound.total_reg)
      `OZP_SEQ_CTX(94, u_chains.u_bound.done_reg)
      `OZP_SEQ_CTX(95, u_chains.u_bound.products_n_reg)
      `OZP_SEQ_CTX(96, u_chains.u_bound.products_p_reg)
      `OZP_SEQ_CTX(97, u_chains.u_bound.products_q_reg)
      `OZP_SEQ_CTX(98, u_chains.u_bound.alu_units_reg)
      `OZP_SEQ_CTX(99, u_chains.u_bound.chains_reg)
      `OZP_SEQ_CTX(100, u_chains.u_bound.io_words_reg)
      `OZP_SEQ_CTX(101, u_chains.u_bound.closing_reg)
      `OZP_SEQ_CTX(102, u_chains.u_crt.step_reg)
      `OZP_SEQ_CTX(103, u_chains.u_crt.phase_reg)
      `OZP_SEQ_CTX(104, u_chains.u_crt.half_reg)
      `OZP_SEQ_CTX(105, u_chains.u_crt.garner_reg)
      `OZP_SEQ_CTX(106, u_chains.u_crt.offset_reg)
      `OZP_SEQ_CTX(107, u_chains.u_crt.left_reg)
      `OZP_SEQ_CTX(108, u_chains.u_crt.offset_q_reg)
      `OZP_SEQ_CTX(109, u_chains.u_crt.left_q_reg)
      `OZP_SEQ_CTX(110, u_chains.u_crt.run_p_reg)
      `OZP_SEQ_CTX(111, u_chains.u_crt.run_q_reg)
      `OZP_SEQ_CTX(112, u_chains.u_crt.add_q_reg)
      `OZP_SEQ_CTX(113, u_chains.u_crt.equal_reg)
      `OZP_SEQ_CTX(114, u_chains.u_crt.done_reg)
      `OZP_SEQ_CTX(115, u_chains.u_crt.fin_c_wait_reg)
      `OZP_SEQ_CTX(116, u_chains.u_crt.np_n_wait_reg)
      `OZP_SEQ_CTX(117, u_chains.u_crt.fin_p_wait_reg)
      `OZP_SEQ_CTX(118, u_chains.u_crt.side_busy_reg)
      `OZP_SEQ_CTX(119, u_chains.u_crt.side_step_reg)
      `OZP_SEQ_CTX(120, u_chains.u_crt.shape_reg)
      `OZP_SEQ_CTX(121, u_chains.u_crt.q_shape_reg)
      `OZP_SEQ_CTX(122, u_chains.u_crt.go_reg)
      `OZP_SEQ_CTX(123, u_chains.u_fold.step_reg)
      `OZP_SEQ_CTX(124, u_chains.u_fold.phase_reg)
      `OZP_SEQ_CTX(125, u_chains.u_fold.entry_reg)
      `OZP_SEQ_CTX(126, u_chains.u_fold.entry_addr_reg)
      `OZP_SEQ_CTX(127, u_chains.u_fold.prev_addr_reg)
      `OZP_SEQ_CTX(128, u_chains.u_fold.left_reg)
      `OZP_SEQ_CTX(129, u_chains.u_fold.pos_reg)
      `OZP_SEQ_CTX(130, u_chains.u_fold.square_left_reg)
      `OZP_SEQ_CTX(131, u_chains.u_fold.first_reg)
      `OZP_SEQ_CTX(132, u_chains.u_fold.done_reg)
      `OZP_SEQ_CTX(133, u_chains.u_engine0.state_reg)
      `OZP_SEQ_CTX(134, u_chains.u_engine0.slot_own_reg)
      `OZP_SEQ_CTX(135, u_chains.u_engine0.slot_id_reg)
      `OZP_SEQ_CTX(136, u_chains.u_engine0.flushed_reg)
      `OZP_SEQ_CTX(137, u_chains.u_engine0.slot_clear_reg)
      `OZP_SEQ_CTX(138, u_chains.u_engine0.u_prog.phase_reg)
      `OZP_SEQ_CTX(139, u_chains.u_engine0.u_prog.rsq_left_reg)
      `OZP_SEQ_CTX(140, u_chains.u_engine0.u_prog.entry_reg)
      `OZP_SEQ_CTX(141, u_chains.u_engine0.u_prog.entry_word_reg)
      `OZP_SEQ_CTX(142, u_chains.u_engine0.u_prog.square_left_reg)
      `OZP_SEQ_CTX(143, u_chains.u_engine0.u_prog.row_word_reg)
      `OZP_SEQ_CTX(144, u_chains.u_engine0.u_prog.row_reg)
      `OZP_SEQ_CTX(145, u_chains.u_engine0.u_prog.column_reg)
      `OZP_SEQ_CTX(146, u_chains.u_engine0.u_prog.mult_left_reg)
      `OZP_SEQ_CTX(147, u_chains.u_engine0.u_prog.fetch_state_reg)
      `OZP_SEQ_CTX(148, u_chains.u_engine0.u_prog.fetch_left_reg)
      `OZP_SEQ_CTX(149, u_chains.u_engine0.u_prog.fetch_pos_reg)
      `OZP_SEQ_CTX(150, u_chains.u_engine0.u_prog.fetch_y_reg)
      `OZP_SEQ_CTX(151, u_chains.u_engine0.u_prog.x_part_reg)
      `OZP_SEQ_CTX(152, u_chains.u_engine0.u_prog.queue_count_reg)
      `OZP_SEQ_CTX(153, u_chains.u_engine0.u_prog.queue0_reg)
      `OZP_SEQ_CTX(154, u_chains.u_engine0.u_prog.queue1_reg)
      `OZP_SEQ_CTX(155, u_chains.u_engine1.state_reg)
      `OZP_SEQ_CTX(156, u_chains.u_engine1.slot_own_reg)
      `OZP_SEQ_CTX(157, u_chains.u_engine1.slot_id_reg)
      `OZP_SEQ_CTX(158, u_chains.u_engine1.flushed_reg)
      `OZP_SEQ_CTX(159, u_chains.u_engine1.slot_clear_reg)
      `OZP_SEQ_CTX(160, u_chains.u_engine1.u_prog.phase_reg)
      `OZP_SEQ_CTX(161, u_chains.u_engine1.u_prog.rsq_left_reg)
      `OZP_SEQ_CTX(162, u_chains.u_engine1.u_prog.entry_reg)
      `OZP_SEQ_CTX(163, u_chains.u_engine1.u_prog.entry_word_reg)
      `OZP_SEQ_CTX(164, u_chains.u_engine1.u_prog.square_left_reg)
      `OZP_SEQ_CTX(165, u_chains.u_engine1.u_prog.row_word_reg)
      `OZP_SEQ_CTX(166, u_chains.u_engine1.u_prog.row_reg)
      `OZP_SEQ_CTX(167, u_chains.u_engine1.u_prog.column_reg)
      `OZP_SEQ_CTX(168, u_chains.u_engine1.u_prog.mult_left_reg)
      `OZP_SEQ_CTX(169, u_chains.u_engine1.u_prog.fetch_state_reg)
      `OZP_SEQ_CTX(170, u_chains.u_engine1.u_prog.fetch_left_reg)
      `OZP_SEQ_CTX(171, u_chains.u_engine1.u_prog.fetch_pos_reg)
      `OZP_SEQ_CTX(172, u_chains.u_engine1.u_prog.fetch_y_reg)
      `OZP_SEQ_CTX(173, u_chains.u_engine1.u_prog.x_part_reg)
      `OZP_SEQ_CTX(174, u_chains.u_engine1.u_prog.queue_count_reg)
      `OZP_SEQ_CTX(175, u_chains.u_engine1.u_prog.queue0_reg)
      `OZP_SEQ_CTX(176, u_chains.u_engine1.u_prog.queue1_reg)
    end
  endgenerate

  // DMA
  `OZP_DMA(0, sreq_valid_reg)
  `OZP_DMA(1, sreq_write_reg)
  `OZP_DMA(2, sreq_addr_reg)
  `OZP_DMA(3, sreq_wdata_reg)
  `OZP_DMA(4, skid_valid_reg)
  `OZP_DMA(5, skid_write_reg)
  `OZP_DMA(6, skid_addr_reg)
  `OZP_DMA(7, skid_wdata_reg)
  `OZP_DMA(8, u_port_arb.above_reg)
  `OZP_DMA(9, u_rd.split_active_reg)
  `OZP_DMA(10, u_rd.split_addr_reg)
  `OZP_DMA(11, u_rd.split_left_reg)
  `OZP_DMA(12, u_rd.split_ctx_reg)
  `OZP_DMA(13, u_rd.desc_busy_reg)
  `OZP_DMA(14, u_rd.desc_wait_reg)
  `OZP_DMA(15, u_rd.desc_addr_reg)
  `OZP_DMA(16, u_rd.ar_valid_reg)
  `OZP_DMA(17, u_rd.ar_addr_reg)
  `OZP_DMA(18, u_rd.ar_len_reg)
  `OZP_DMA(19, u_rd.ar_desc_reg)
  `OZP_DMA(20, u_rd.ar_ctx_reg)
  `OZP_DMA(21, u_rd.desc_rsp_valid_reg)
  `OZP_DMA(22, u_rd.desc_err_reg)
  `OZP_DMA(23, u_rd.desc_data_reg)
  `OZP_DMA(24, u_rd.u_ar_arb.above_reg)
  `OZP_DMA(25, u_rd.u_load_fifo.wr_ptr_reg)
  `OZP_DMA(26, u_rd.u_load_fifo.rd_ptr_reg)
  `OZP_DMA(27, u_rd.u_load_fifo.count_reg)
  `OZP_DMA(28, u_rd.u_tag_fifo.wr_ptr_reg)
  `OZP_DMA(29, u_rd.u_tag_fifo.rd_ptr_reg)
  `OZP_DMA(30, u_rd.u_tag_fifo.count_reg)
  `OZP_DMA(31, u_rd.u_beat_fifo.wr_ptr_reg)
  `OZP_DMA(32, u_rd.u_beat_fifo.rd_ptr_reg)
  `OZP_DMA(33, u_rd.u_beat_fifo.count_reg)
  `OZP_DMA(34, u_rd.u_beat_err_fifo.wr_ptr_reg)
  `OZP_DMA(35, u_rd.u_beat_err_fifo.rd_ptr_reg)
  `OZP_DMA(36, u_rd.u_beat_err_fifo.count_reg)
  `OZP_DMA(37, u_unpack.state_reg)
  `OZP_DMA(38, u_unpack.ctx_reg)
  `OZP_DMA(39, u_unpack.beats_left_reg)
  `OZP_DMA(40, u_unpack.data_left_reg)
  `OZP_DMA(41, u_unpack.zero_left_reg)
  `OZP_DMA(42, u_unpack.data_addr_reg)
  `OZP_DMA(43, u_unpack.zero_addr_reg)
  `OZP_DMA(44, u_unpack.lead_left_reg)
  `OZP_DMA(45, u_unpack.head_reg)
  `OZP_DMA(46, u_unpack.shift_reg)
  `OZP_DMA(47, u_unpack.first_reg)
  `OZP_DMA(48, u_unpack.err_reg)
  `OZP_DMA(49, u_unpack.beat_valid_reg)
  `OZP_DMA(50, u_unpack.beat_reg)
  `OZP_DMA(51, u_unpack.half_reg)
  `OZP_DMA(52, u_unpack.prev_reg)
  `OZP_DMA(53, u_unpack.rsp_valid_reg)
  `OZP_DMA(54, u_unpack.rsp_ctx_reg)
  `OZP_DMA(55, u_unpack.rsp_err_reg)
  `OZP_DMA(56, u_wr.state_reg)
  `OZP_DMA(57, u_wr.ctx_reg)
  `OZP_DMA(58, u_wr.head_reg)
  `OZP_DMA(59, u_wr.tail_reg)
  `OZP_DMA(60, u_wr.offset_reg)
  `OZP_DMA(61, u_wr.prime_reg)
  `OZP_DMA(62, u_wr.check_step_reg)
  `OZP_DMA(63, u_wr.beats_reg)
  `OZP_DMA(64, u_wr.rd_left_reg)
  `OZP_DMA(65, u_wr.rd_addr_reg)
  `OZP_DMA(66, u_wr.rsp_left_reg)
  `OZP_DMA(67, u_wr.skip_left_reg)
  `OZP_DMA(68, u_wr.fill_index_reg)
  `OZP_DMA(69, u_wr.ded_reg)
  `OZP_DMA(70, u_wr.aw_addr_reg)
  `OZP_DMA(71, u_wr.aw_left_reg)
  `OZP_DMA(72, u_wr.w_left_reg)
  `OZP_DMA(73, u_wr.w_first_reg)
  `OZP_DMA(74, u_wr.b_err_reg)
  `OZP_DMA(75, u_wr.carry_reg)
  `OZP_DMA(76, u_wr.rsp_valid_reg)
  `OZP_DMA(77, u_wr.rsp_ctx_reg)
  `OZP_DMA(78, u_wr.rsp_status_reg)
  `OZP_DMA(79, u_wr.cpl_busy_reg)
  `OZP_DMA(80, u_wr.cpl_wait_reg)
  `OZP_DMA(81, u_wr.cpl_addr_reg)
  `OZP_DMA(82, u_wr.cpl_data_reg)
  `OZP_DMA(83, u_wr.cpl_rsp_valid_reg)
  `OZP_DMA(84, u_wr.cpl_rsp_err_reg)
  `OZP_DMA(85, u_wr.out_count_reg)
  `OZP_DMA(86, u_wr.aw_valid_reg)
  `OZP_DMA(87, u_wr.aw_addr_out_reg)
  `OZP_DMA(88, u_wr.aw_len_reg)
  `OZP_DMA(89, u_wr.aw_cpl_reg)
  `OZP_DMA(90, u_wr.aw_last_reg)
  `OZP_DMA(91, u_wr.group_reg)
  `OZP_DMA(92, u_wr.group_bad_reg)
  `OZP_DMA(93, u_wr.poison_reg)
  `OZP_DMA(94, u_wr.w_valid_reg)
  `OZP_DMA(95, u_wr.w_data_reg)
  `OZP_DMA(96, u_wr.w_strb_reg)
  `OZP_DMA(97, u_wr.w_last_reg)
  `OZP_DMA(98, u_wr.w_count_reg)
  `OZP_DMA(99, u_wr.digits_reg)
  `OZP_DMA(100, u_wr.digits_valid_reg)
  `OZP_DMA(101, u_wr.res_acc_reg)
  `OZP_DMA(102, u_wr.res_fold_reg)
  `OZP_DMA(103, u_wr.res_expected_reg)
  `OZP_DMA(104, u_wr.res_below_reg)
  `OZP_DMA(105, u_wr.res_zero_reg)
  `OZP_DMA(106, u_wr.res_valid_reg)
  `OZP_DMA(107, u_wr.res_err_reg)
  `OZP_DMA(108, u_wr.stage_ded_reg)
  `OZP_DMA(109, u_wr.store_first_reg)
  `OZP_DMA(110, u_wr.u_w_order.wr_ptr_reg)
  `OZP_DMA(111, u_wr.u_w_order.rd_ptr_reg)
  `OZP_DMA(112, u_wr.u_w_order.count_reg)
  `OZP_DMA(113, u_wr.u_b_order.wr_ptr_reg)
  `OZP_DMA(114, u_wr.u_b_order.rd_ptr_reg)
  `OZP_DMA(115, u_wr.u_b_order.count_reg)
  `OZP_DMA_WORDS(116, u_rd.u_load_fifo.mem_reg)
  `OZP_DMA_WORDS(117, u_rd.u_tag_fifo.mem_reg)
  `OZP_DMA_WORDS(118, u_rd.u_beat_err_fifo.mem_reg)
  `OZP_DMA_WORDS(119, u_wr.u_w_order.mem_reg)
  `OZP_DMA_WORDS(120, u_wr.u_b_order.mem_reg)

  generate
    for (ctx = 0; ctx < NC; ctx = ctx + 1) begin : g_dma_ctx
      `OZP_DMA_CTX(0, load_count_reg[ctx])
      `OZP_DMA_CTX(1, g_ctx[ctx].burst_extra_reg)
    end
  endgenerate

  // RING MANAGER
  `OZP_RING(0, fetch_state_reg)
  `OZP_RING(1, fetch_ring_reg)
  `OZP_RING(2, fetch_ctx_reg)
  `OZP_RING(3, fetch_base_reg)
  `OZP_RING(4, fetch_head_reg)
  `OZP_RING(5, desc_addr_reg)
  `OZP_RING(6, job_desc_reg)
  `OZP_RING(7, done_valid_reg)
  `OZP_RING(8, done_ctx_reg)
  `OZP_RING(9, done_status_reg)
  `OZP_RING(10, done_retried_reg)
  `OZP_RING(11, cpl_state_reg)
  `OZP_RING(12, cpl_ring_reg)
  `OZP_RING(13, cpl_write_reg)
  `OZP_RING(14, cpl_err_reg)
  `OZP_RING(15, cpl_ctx_reg)
  `OZP_RING(16, cpl_base_reg)
  `OZP_RING(17, cpl_tail_reg)
  `OZP_RING(18, cpl_addr_reg)
  `OZP_RING(19, cpl_data_reg)
  `OZP_RING(20, u_arb_high.above_reg)
  `OZP_RING(21, u_arb_low.above_reg)
  `OZP_RING(22, u_arb_cpl.above_reg)

  generate
    for (ctx = 0; ctx < NC; ctx = ctx + 1) begin : g_ring_ctx
      `OZP_RING_CTX(0, owner_reg[ctx])
    end
  endgenerate

  genvar ring;
  generate
    for (ring = 0; ring < NR; ring = ring + 1) begin : g_ring
      `OZP_RING_RING(0, state_reg)
      `OZP_RING_RING(1, sq_head_reg)
      `OZP_RING_RING(2, cq_tail_reg)
      `OZP_RING_RING(3, halted_reg)
      `OZP_RING_RING(4, stop_reg)
      `OZP_RING_RING(5, drop_reg)
      `OZP_RING_RING(6, abort_sent_reg)
      `OZP_RING_RING(7, ctx_reg)
      `OZP_RING_RING(8, tag_reg)
      `OZP_RING_RING(9, index_reg)
      `OZP_RING_RING(10, status_reg)
      `OZP_RING_RING(11, retried_reg)
      `OZP_RING_RING(12, cycles_reg)
    end
  endgenerate

  // FAULT MANAGER
  `OZP_FAULT(0, scrubbed_reg)
  `OZP_FAULT(1, init_done_reg)
  `OZP_FAULT(2, ev_ecc_unc_reg)

  generate
    for (ctx = 0; ctx < NC; ctx = ctx + 1) begin : g_fault_ctx
      `OZP_FAULT_CTX(0, pool_reg)
      `OZP_FAULT_CTX(1, scrub_req_reg)
      `OZP_FAULT_CTX(2, job_reg)
      `OZP_FAULT_CTX(3, status_reg)
      `OZP_FAULT_CTX(4, stop_seen_reg)
      `OZP_FAULT_CTX(5, abort_pending_reg)
      `OZP_FAULT_CTX(6, granted_reg)
      `OZP_FAULT_CTX(7, grant_reg)
      `OZP_FAULT_CTX(8, end_reg)
      `OZP_FAULT_CTX(9, retry_reg)
      `OZP_FAULT_CTX(10, second_reg)
      `OZP_FAULT_CTX(11, late_reg)
      `OZP_FAULT_CTX(12, count_reg)
      `OZP_FAULT_CTX(13, bound_reg)
      `OZP_FAULT_CTX(14, ev_reg)
    end
  endgenerate

`undef OZP_SEQ
`undef OZP_SEQ_CTX
`undef OZP_DMA
`undef OZP_DMA_WORDS
`undef OZP_DMA_CTX
`undef OZP_RING
`undef OZP_RING_CTX
`undef OZP_RING_RING
`undef OZP_FAULT
`undef OZP_FAULT_CTX
`undef OZP_FLIP_CONTROL
`undef OZP_FLIP_CONTROL_WORDS
`undef OZP_FLIP_REG
`undef OZP_FLIP_MEM

endmodule
