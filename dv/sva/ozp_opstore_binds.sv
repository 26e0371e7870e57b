`include "ozp_defs.vh"

// OPERAND STORE
bind ozp_opstore ozp_opstore_chk u_opstore_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .req_valid (req_valid),
    .req_ready (req_ready),
    .req_write (req_write),
    .req_addr  (req_addr),
    .rsp_valid (rsp_valid),
    .rsp_ded   (rsp_ded),
    .scrub_req (scrub_req),
    .scrub_done(scrub_done),
    .ev_sec_cnt(ev_sec_cnt),
    .ded_ctx   (ded_ctx),
    .scrub_hit_by_ctx(scrub_hit_by_ctx)
);

bind ozp_opstore_bank ozp_opstore_bank_chk #(
    .NUM_REQ(NUM_PORT + 1)
) u_bank_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .arb_req         (arb_req),
    .arb_grant       (arb_grant),
    .ram_en          (ram_en),
    .scrub_active_reg(scrub_active_reg)
);
