`include "ozp_defs.vh"

bind ozp_mont_array ozp_array_chk u_array_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .cmd_valid (cmd_valid),
    .cmd_ready (cmd_ready),
    .cmd_data  (cmd_data),
    .chain_done(chain_done),
    .slot_free (slot_free),
    .flush     (flush),
    .det_valid (det_valid),
    .det_code  (det_code),
    .slot_ctx  (slot_ctx)
);

bind ozp_mont_array ozp_store_port_chk #(
    .NUM_PORT(`OZP_NUM_SLOT)
) u_store_port_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .sreq_valid(sreq_valid),
    .sreq_ready(sreq_ready),
    .sreq_write(sreq_write),
    .sreq_addr (sreq_addr),
    .sreq_wdata(sreq_wdata),
    .srsp_valid(srsp_valid)
);

bind ozp_mont_array ozp_array_ring_chk #(
    .NUM_PE(NUM_PE)
) u_ring_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .link_chain    (link_chain),
    .pe_out_valid  (pe_out_valid),
    .pe_out_result (pe_out_result),
    .wrap_cut_valid(u_wrap.cut_out_valid),
    .wrap_reg_valid(u_wrap.out_valid_reg),
    .wrap_push     (u_wrap.push),
    .wrap_pop      (u_wrap.pop),
    .wrap_empty    (u_wrap.fifo_empty),
    .wrap_desc_push(u_wrap.frag_start),
    .wrap_desc_ready(u_wrap.desc_ready),
    .issue_queue_push({g_slot[1].u_slot.u_issue.pf_push, g_slot[0].u_slot.u_issue.pf_push}),
    .issue_queue_ready({g_slot[1].u_slot.u_issue.pf_in_ready,
                        g_slot[0].u_slot.u_issue.pf_in_ready})
);

bind ozp_mont_check ozp_mont_check_sva u_mont_check_sva (.*);

// TWO-PORT RAMS
bind ozp_ram_2p ozp_ram_2p_chk #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH),
    .AW   (AW)
) u_ram_2p_chk (
    .clk    (clk),
    .wr_en  (wr_en),
    .wr_addr(wr_addr),
    .wr_data(wr_data),
    .rd_en  (rd_en),
    .rd_addr(rd_addr),
    .rd_data(rd_data)
);

// FAULT INJECTION
bind ozp_mont_array ozp_array_prm_drop #(
    .NUM_PE(NUM_PE)
) u_prm_drop (
    .clk         (clk),
    .rst_n       (rst_n),
    .pe_prm_valid(pe_prm_valid),
    .pe_prm_ready(pe_prm_ready)
);

// IDLE CYCLES BY CAUSE
bind ozp_mont_array ozp_array_idle_probe #(
    .NUM_PE(NUM_PE)
) u_idle_probe (
    .clk            (clk),
    .rst_n          (rst_n),
    .pe_in_valid    (pe_in_valid),
    .pe_in_result   (pe_in_result),
    .link_chain     (link_chain),
    .pe_out_valid   (pe_out_valid),
    .pe_out_result  (pe_out_result),
    .wrap_req       (u_wrap.req),
    .wrap_pick      (u_wrap.pick),
    .wrap_push      (u_wrap.push),
    .wrap_run_active(u_wrap.run_active_reg),
    .wrap_occ_free  (u_wrap.u_entry.occ_reg <= 2),
    .wrap_pick_free (u_wrap.pick_ok),
    .slot_active    ({g_slot[1].u_slot.u_issue.active, g_slot[0].u_slot.u_issue.active}),
    .slot_issuing   ({g_slot[1].u_slot.u_issue.issuing_reg, g_slot[0].u_slot.u_issue.issuing_reg}),
    .slot_row0_open ({!g_slot[1].u_slot.u_issue.inj_started_reg &&
                      !g_slot[1].u_slot.u_issue.chained_reg,
                      !g_slot[0].u_slot.u_issue.inj_started_reg &&
                      !g_slot[0].u_slot.u_issue.chained_reg}),
    .slot_prev_begun({g_slot[1].u_slot.u_issue.cnt_rstart == g_slot[1].u_slot.u_issue.cnt_issued_reg,
                      g_slot[0].u_slot.u_issue.cnt_rstart == g_slot[0].u_slot.u_issue.cnt_issued_reg}),
    .slot_written_ok({g_slot[1].u_slot.u_issue.inj_ok, g_slot[0].u_slot.u_issue.inj_ok}),
    .slot_holds     (slot_holds)
);

// LAST PRODUCT WRITTEN
bind ozp_mont_array ozp_array_written_probe u_written_probe (
    .clk    (clk),
    .rst_n  (rst_n),
    .written({g_slot[1].u_slot.wr_skip ||
              (g_slot[1].u_slot.wr_closing_reg && g_slot[1].u_slot.check_wr_done),
              g_slot[0].u_slot.wr_skip ||
              (g_slot[0].u_slot.wr_closing_reg && g_slot[0].u_slot.check_wr_done)}),
    .last   ({g_slot[1].u_slot.tbl_last[g_slot[1].u_slot.wr_prod],
              g_slot[0].u_slot.tbl_last[g_slot[0].u_slot.wr_prod]})
);
