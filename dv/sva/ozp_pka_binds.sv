`include "ozp_defs.vh"

// TOP-LEVEL PORTS
bind ozp_pka ozp_axi_master_chk u_axi_master_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .m_axi_awvalid(m_axi_awvalid),
    .m_axi_awready(m_axi_awready),
    .m_axi_awid   (m_axi_awid),
    .m_axi_awaddr (m_axi_awaddr),
    .m_axi_awlen  (m_axi_awlen),
    .m_axi_awsize (m_axi_awsize),
    .m_axi_awburst(m_axi_awburst),
    .m_axi_awlock (m_axi_awlock),
    .m_axi_awcache(m_axi_awcache),
    .m_axi_awprot (m_axi_awprot),
    .m_axi_awqos  (m_axi_awqos),
    .m_axi_wvalid (m_axi_wvalid),
    .m_axi_wready (m_axi_wready),
    .m_axi_wdata  (m_axi_wdata),
    .m_axi_wstrb  (m_axi_wstrb),
    .m_axi_wlast  (m_axi_wlast),
    .m_axi_arvalid(m_axi_arvalid),
    .m_axi_arready(m_axi_arready),
    .m_axi_arid   (m_axi_arid),
    .m_axi_araddr (m_axi_araddr),
    .m_axi_arlen  (m_axi_arlen),
    .m_axi_arsize (m_axi_arsize),
    .m_axi_arburst(m_axi_arburst),
    .m_axi_arlock (m_axi_arlock),
    .m_axi_arcache(m_axi_arcache),
    .m_axi_arprot (m_axi_arprot),
    .m_axi_arqos  (m_axi_arqos)
);

bind ozp_pka ozp_axil_slave_chk u_axil_slave_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .s_axil_awvalid(s_axil_awvalid),
    .s_axil_awready(s_axil_awready),
    .s_axil_wvalid (s_axil_wvalid),
    .s_axil_wready (s_axil_wready),
    .s_axil_bvalid (s_axil_bvalid),
    .s_axil_bready (s_axil_bready),
    .s_axil_bresp  (s_axil_bresp),
    .s_axil_arvalid(s_axil_arvalid),
    .s_axil_arready(s_axil_arready),
    .s_axil_rvalid (s_axil_rvalid),
    .s_axil_rready (s_axil_rready),
    .s_axil_rdata  (s_axil_rdata),
    .s_axil_rresp  (s_axil_rresp)
);

// OPERAND STORE PORTS
bind ozp_opstore ozp_store_port_chk #(
    .NUM_PORT(`OZP_NUM_SPORT)
) u_store_port_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .sreq_valid(req_valid),
    .sreq_ready(req_ready),
    .sreq_write(req_write),
    .sreq_addr (req_addr),
    .sreq_wdata(req_wdata),
    .srsp_valid(rsp_valid)
);

// ARRAY CHAIN SLOTS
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

bind ozp_mont_check ozp_mont_check_sva u_mont_check_sva (.*);

// DMA WATCHDOG PAUSE
bind ozp_dma ozp_dma_pause_chk u_dma_pause_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .m_axi_arvalid(m_axi_arvalid),
    .m_axi_arready(m_axi_arready),
    .m_axi_rvalid (m_axi_rvalid),
    .m_axi_rready (m_axi_rready),
    .m_axi_awvalid(m_axi_awvalid),
    .m_axi_awready(m_axi_awready),
    .m_axi_wvalid (m_axi_wvalid),
    .m_axi_wready (m_axi_wready),
    .m_axi_bvalid (m_axi_bvalid),
    .m_axi_bready (m_axi_bready),
    .wd_allow     (wd_allow),
    .ld_other     (ld_other),
    .st_other     (st_other),
    .desc_busy    (desc_busy),
    .oldest_valid (head_valid),
    .oldest_ctx   (head_ctx),
    .cpl_busy     (cpl_busy),
    .store_busy   (store_busy),
    .store_ctx    (store_ctx)
);

// FAULT INJECTION
// Its points name elements 0 to 7, so the NUM_PE 2 test build leaves it out.
`ifndef OZP_TB_NO_FAULT_INJECT
bind ozp_pka ozp_fault_inject u_fault_inject (
    .clk          (clk),
    .rst_n        (rst_n),
    .job_valid    (job_valid),
    .job_ready    (job_ready),
    .job_ctx      (job_ctx),
    .job_tag      (job_desc[63:32]),
    .ld_rsp_valid (ld_rsp_valid),
    .ld_rsp_ctx   (ld_rsp_ctx),
    .slot_free    (arr_slot_free),
    .flush        (arr_flush),
    .det_valid    (arr_det_valid),
    .det_code     (arr_det_code),
    .slot_ctx     (arr_slot_ctx),
    .ded_ctx      (ded_ctx),
    .fm_stop      (fm_stop),
    .init_done    (init_done),
    .m_axi_arvalid(m_axi_arvalid)
);
`endif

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

// RING MANAGER
bind ozp_ring_mgr ozp_ring_live_chk u_ring_live_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .desc_req_valid (desc_req_valid),
    .desc_req_ready (desc_req_ready),
    .desc_rsp_valid (desc_rsp_valid),
    .job_valid      (job_valid),
    .job_ready      (job_ready),
    .job_ctx        (job_ctx),
    .done_valid     (done_valid),
    .done_ready     (done_ready),
    .done_ctx       (done_ctx),
    .cpl_req_valid  (cpl_req_valid),
    .cpl_req_ready  (cpl_req_ready),
    .cpl_rsp_valid  (cpl_rsp_valid),
    .ring_reset     (ring_reset),
    .ring_busy      (ring_busy),
    .ring_reset_done(ring_reset_done),
    .ring_halted    (ring_halted),
    .fetch_ring     (fetch_ring_reg),
    .cpl_ring       (cpl_ring_reg)
);
