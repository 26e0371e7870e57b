`include "ozp_defs.vh"

`define CTX_PORTS \
    .clk          (clk), \
    .rst_n        (rst_n), \
    .ctx          (2'd0), \
    .job_start    (job_start), \
    .job_desc     (job_desc), \
    .idle         (idle), \
    .done_req     (done_req), \
    .done_status  (done_status), \
    .done_retried (done_retried), \
    .done_taken   (done_taken), \
    .wd_req       (wd_req), \
    .wd_bound     (wd_bound), \
    .wd_taken     (wd_taken), \
    .wd_count_en  (wd_count_en), \
    .dma_ld_other (dma_ld_other), \
    .dma_st_other (dma_st_other), \
    .ld_rsp_other (ld_rsp_other), \
    .st_rsp_other (st_rsp_other), \
    .dma_det      (dma_det), \
    .ld_req       (ld_req), \
    .ld_haddr     (ld_haddr), \
    .ld_bytes     (ld_bytes), \
    .ld_dst       (ld_dst), \
    .ld_words     (ld_words), \
    .ld_taken     (ld_taken), \
    .ld_rsp       (ld_rsp), \
    .ld_rsp_err   (ld_rsp_err), \
    .st_req       (st_req), \
    .st_src       (st_src), \
    .st_words     (st_words), \
    .st_haddr     (st_haddr), \
    .st_bytes     (st_bytes), \
    .st_res       (st_res), \
    .st_haddr_par (st_haddr_par), \
    .st_taken     (st_taken), \
    .st_rsp       (st_rsp), \
    .st_rsp_status(st_rsp_status), \
    .dma_busy     (dma_busy), \
    .alu_req      (alu_req), \
    .alu_op       (alu_op), \
    .alu_len      (alu_len), \
    .alu_arg      (alu_arg), \
    .alu_x        (alu_x), \
    .alu_y        (alu_y), \
    .alu_m        (alu_m), \
    .alu_dst      (alu_dst), \
    .alu_taken    (alu_taken), \
    .alu_accept   (alu_accept), \
    .alu_rsp      (alu_rsp), \
    .alu_rsp_flags(alu_rsp_flags), \
    .alu_rsp_res  (alu_rsp_res), \
    .slot_req     (slot_req), \
    .slot_grant   (slot_grant), \
    .slot_grant_id(slot_grant_id), \
    .slot_idle    (slot_idle), \
    .cmd_req      (cmd_req), \
    .cmd_data     (cmd_data), \
    .cmd_taken    (cmd_taken), \
    .chain_done   (chain_done), \
    .flush_req    (flush_req), \
    .flush_taken  (flush_taken), \
    .win_req      (win_req), \
    .win_pos      (win_pos), \
    .win_base     (win_base), \
    .win_taken    (win_taken), \
    .win_rsp      (win_rsp), \
    .win_bits     (win_bits), \
    .win_check    (win_check), \
    .fm_stop      (fm_stop), \
    .fm_end       (fm_end), \
    .fm_retry     (fm_retry), \
    .fm_end_status(fm_end_status), \
    .seq_drained  (seq_drained), \
    .rel_req      (rel_req), \
    .rel_grant    (rel_grant), \
    .det_verify   (det_verify), \
    .det_desc     (det_desc)

// Output bits of one context
`define CTX_OUT_W(pos_w) (27 + 32 + `OZP_AXI_AW * 2 + 10 * 2 + `OZP_SADDR_W * 6 + `OZP_LEN_W * 3 \
    + `OZP_ALU_OP_W + `OZP_ALU_ARG_W + 2 * `OZP_ACMD_W + 2 * (pos_w) + 2 * (`OZP_BANK_AW + 1) + `OZP_RES_W + 3)

// Input bits of one context
`define CTX_IN_W (23 + 2 * 7 + 8 + `OZP_DESC_W + `OZP_AF_W + `OZP_RES_W + `OZP_NUM_SLOT + `OZP_MAX_WIN)

// One job context, unmutated or mutated, with its inputs and its outputs each in one bus
module ctx_copy #(
    parameter MUTANT = 0,
    parameter POS_W  = 12
) (
    input  wire                         clk,
    input  wire                         rst_n,
    input  wire [          `CTX_IN_W-1:0] inputs,
    output wire [`CTX_OUT_W(POS_W)-1:0] outputs
);

  wire                     job_start;
  wire [  `OZP_DESC_W-1:0] job_desc;
  wire                     done_taken;
  wire                     wd_taken;
  wire                     dma_ld_other;
  wire                     dma_st_other;
  wire                     ld_rsp_other;
  wire                     st_rsp_other;
  wire                     dma_det;
  wire                     ld_taken;
  wire                     ld_rsp;
  wire                     ld_rsp_err;
  wire                     st_taken;
  wire                     st_rsp;
  wire [              1:0] st_rsp_status;
  wire                     dma_busy;
  wire                     alu_taken;
  wire                     alu_accept;
  wire                     alu_rsp;
  wire [    `OZP_AF_W-1:0] alu_rsp_flags;
  wire [   `OZP_RES_W-1:0] alu_rsp_res;
  wire [              1:0] slot_grant;
  wire                     slot_grant_id;
  wire [`OZP_NUM_SLOT-1:0] slot_idle;
  wire [              1:0] cmd_taken;
  wire [              1:0] chain_done;
  wire [              1:0] flush_taken;
  wire [              1:0] win_taken;
  wire [              1:0] win_rsp;
  wire [ `OZP_MAX_WIN-1:0] win_bits;
  wire                     win_check;
  wire                     fm_stop;
  wire                     fm_end;
  wire                     fm_retry;
  wire [              7:0] fm_end_status;
  wire                     rel_grant;

  wire                           idle;
  wire                           done_req;
  wire [                    7:0] done_status;
  wire                           done_retried;
  wire                           wd_req;
  wire [                   31:0] wd_bound;
  wire                           wd_count_en;
  wire                           ld_req;
  wire [        `OZP_AXI_AW-1:0] ld_haddr;
  wire [                    9:0] ld_bytes;
  wire [       `OZP_SADDR_W-1:0] ld_dst;
  wire [         `OZP_LEN_W-1:0] ld_words;
  wire                           st_req;
  wire [       `OZP_SADDR_W-1:0] st_src;
  wire [         `OZP_LEN_W-1:0] st_words;
  wire [        `OZP_AXI_AW-1:0] st_haddr;
  wire [                    9:0] st_bytes;
  wire [           `OZP_RES_W:0] st_res;
  wire                           st_haddr_par;
  wire                           alu_req;
  wire [      `OZP_ALU_OP_W-1:0] alu_op;
  wire [         `OZP_LEN_W-1:0] alu_len;
  wire [     `OZP_ALU_ARG_W-1:0] alu_arg;
  wire [       `OZP_SADDR_W-1:0] alu_x;
  wire [       `OZP_SADDR_W-1:0] alu_y;
  wire [       `OZP_SADDR_W-1:0] alu_m;
  wire [       `OZP_SADDR_W-1:0] alu_dst;
  wire [                    1:0] slot_req;
  wire [                    1:0] cmd_req;
  wire [     2*`OZP_ACMD_W-1:0] cmd_data;
  wire [                    1:0] flush_req;
  wire [                    1:0] win_req;
  wire [            2*POS_W-1:0] win_pos;
  wire [2*(`OZP_BANK_AW+1)-1:0] win_base;
  wire                           seq_drained;
  wire                           rel_req;
  wire                           det_verify;
  wire                           det_desc;

  assign {
    job_start, job_desc, done_taken, wd_taken, dma_ld_other, dma_st_other, ld_rsp_other, st_rsp_other, dma_det, ld_taken, ld_rsp, ld_rsp_err,
    st_taken, st_rsp, st_rsp_status, dma_busy, alu_taken, alu_accept, alu_rsp, alu_rsp_flags, alu_rsp_res,
    slot_grant, slot_grant_id, slot_idle, cmd_taken, chain_done, flush_taken,
    win_taken, win_rsp, win_bits, win_check, fm_stop, fm_end, fm_retry, fm_end_status, rel_grant
  } = inputs;

  generate
    if (MUTANT) begin : g_mutant
      ozp_exp_ctx_mutant #(
          .POS_W(POS_W)
      ) u_ctx (
          `CTX_PORTS
      );
    end else begin : g_gold
      ozp_exp_ctx #(
          .POS_W(POS_W)
      ) u_ctx (
          `CTX_PORTS
      );
    end
  endgenerate

  assign outputs = {
    idle, done_req, done_status, done_retried, wd_req, wd_bound, wd_count_en,
    ld_req, ld_haddr, ld_bytes, ld_dst, ld_words,
    st_req, st_src, st_words, st_haddr, st_bytes, st_res, st_haddr_par,
    alu_req, alu_op, alu_len, alu_arg, alu_x, alu_y, alu_m, alu_dst,
    slot_req, cmd_req, cmd_data, flush_req, win_req, win_pos, win_base,
    seq_drained, rel_req, det_verify, det_desc
  };

endmodule

// Job context against its mutant, with the stubs and the register list that
// ctx_gen.py writes from the RTL. MUTANT names the row (33 base_bad_reg or
// 34 loaded_reg), whose register may differ until the job overwrites it.
module ctx_miter #(
    parameter MUTANT = 34
) (
    input wire                 clk,
    input wire                 rst_n,
    input wire [`CTX_IN_W-1:0] inputs
);

  // Context states in which no attempt has yet cleared its check results
  localparam [31:0] BEFORE_CHECKS = (32'd1 << 0) | (32'd1 << 1) | (32'd1 << 2) | (32'd1 << 3) |
      (32'd1 << 4) | (32'd1 << 17) | (32'd1 << 18) | (32'd1 << 19);
  localparam [4:0] S_IDLE = 5'd0;

  reg first_reg = 1'b1;

  wire [`CTX_OUT_W(12)-1:0] gold_outputs;
  wire [`CTX_OUT_W(12)-1:0] gate_outputs;

  always @(posedge clk) begin
    first_reg <= 1'b0;
  end

  always @(*) begin
    if (first_reg) begin
      assume (!rst_n);
    end
  end

  ctx_copy #(
      .MUTANT(0)
  ) u_gold (
      .clk    (clk),
      .rst_n  (rst_n),
      .inputs (inputs),
      .outputs(gold_outputs)
  );

  ctx_copy #(
      .MUTANT(1)
  ) u_gate (
      .clk    (clk),
      .rst_n  (rst_n),
      .inputs (inputs),
      .outputs(gate_outputs)
  );

`define GOLD u_gold.g_gold.u_ctx
`define GATE u_gate.g_mutant.u_ctx
`define SAME(name) assert (`GOLD.name == `GATE.name);

  // SUBMODULE OUTPUTS
  // The stateful submodules are port-only stubs. Their outputs are equal in
  // both copies as long as their inputs are, which is asserted below.
  always @(*) begin
    assume (`GOLD.u_job.outs == `GATE.u_job.outs);
    assume (`GOLD.u_chains.outs == `GATE.u_chains.outs);
  end

  // OUTPUTS AND SUBMODULE INPUTS AFTER THE FIRST RESET
  always @(*) begin
    if (!first_reg) begin
      assert (gold_outputs == gate_outputs);
      assert (`GOLD.u_job.ins == `GATE.u_job.ins);
      assert (`GOLD.u_chains.ins == `GATE.u_chains.ins);
    end
  end

  // INDUCTION INVARIANT
  // Every register but the mutated one is equal. The mutated one may differ
  // only before its first write after reset, in the states listed.
  always @(*) begin
    if (!first_reg) begin
`include "ctx_regs.svh"
      if (MUTANT == 33) begin
        `SAME(loaded_reg)
        assert ((`GOLD.base_bad_reg == `GATE.base_bad_reg) || BEFORE_CHECKS[`GOLD.state_reg]);
      end else begin
        `SAME(base_bad_reg)
        assert ((`GOLD.loaded_reg == `GATE.loaded_reg) || (`GOLD.state_reg == S_IDLE));
      end
    end
  end

endmodule
