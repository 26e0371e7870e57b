// Ouzel-PKA public-key exponentiation engine, top level.
`include "ozp_defs.vh"

module ozp_pka #(
    parameter NUM_PE = 8
) (
    input wire clk,
    input wire rst_n,

    // REGISTER SLAVE
    input  wire                      s_axil_awvalid,
    output wire                      s_axil_awready,
    input  wire [  `OZP_AXIL_AW-1:0] s_axil_awaddr,
    input  wire [               2:0] s_axil_awprot,
    input  wire                      s_axil_wvalid,
    output wire                      s_axil_wready,
    input  wire [  `OZP_AXIL_DW-1:0] s_axil_wdata,
    input  wire [`OZP_AXIL_DW/8-1:0] s_axil_wstrb,
    output wire                      s_axil_bvalid,
    input  wire                      s_axil_bready,
    output wire [               1:0] s_axil_bresp,
    input  wire                      s_axil_arvalid,
    output wire                      s_axil_arready,
    input  wire [  `OZP_AXIL_AW-1:0] s_axil_araddr,
    input  wire [               2:0] s_axil_arprot,
    output wire                      s_axil_rvalid,
    input  wire                      s_axil_rready,
    output wire [  `OZP_AXIL_DW-1:0] s_axil_rdata,
    output wire [               1:0] s_axil_rresp,

    // MEMORY MASTER
    output wire                    m_axi_awvalid,
    input  wire                    m_axi_awready,
    output wire [`OZP_AXI_IDW-1:0] m_axi_awid,
    output wire [ `OZP_AXI_AW-1:0] m_axi_awaddr,
    output wire [             7:0] m_axi_awlen,
    output wire [             2:0] m_axi_awsize,
    output wire [             1:0] m_axi_awburst,
    output wire                    m_axi_awlock,
    output wire [             3:0] m_axi_awcache,
    output wire [             2:0] m_axi_awprot,
    output wire [             3:0] m_axi_awqos,
    output wire                    m_axi_wvalid,
    input  wire                    m_axi_wready,
    output wire [ `OZP_AXI_DW-1:0] m_axi_wdata,
    output wire [ `OZP_AXI_SW-1:0] m_axi_wstrb,
    output wire                    m_axi_wlast,
    input  wire                    m_axi_bvalid,
    output wire                    m_axi_bready,
    input  wire [`OZP_AXI_IDW-1:0] m_axi_bid,
    input  wire [             1:0] m_axi_bresp,
    output wire                    m_axi_arvalid,
    input  wire                    m_axi_arready,
    output wire [`OZP_AXI_IDW-1:0] m_axi_arid,
    output wire [ `OZP_AXI_AW-1:0] m_axi_araddr,
    output wire [             7:0] m_axi_arlen,
    output wire [             2:0] m_axi_arsize,
    output wire [             1:0] m_axi_arburst,
    output wire                    m_axi_arlock,
    output wire [             3:0] m_axi_arcache,
    output wire [             2:0] m_axi_arprot,
    output wire [             3:0] m_axi_arqos,
    input  wire                    m_axi_rvalid,
    output wire                    m_axi_rready,
    input  wire [`OZP_AXI_IDW-1:0] m_axi_rid,
    input  wire [ `OZP_AXI_DW-1:0] m_axi_rdata,
    input  wire [             1:0] m_axi_rresp,
    input  wire                    m_axi_rlast,

    // INTERRUPT
    output wire irq
);

  localparam NR = `OZP_NUM_RING;
  localparam NC = `OZP_NUM_CTX;
  localparam NS = `OZP_NUM_SLOT;
  localparam NP = `OZP_NUM_SPORT;
  localparam SA = `OZP_SADDR_W;
  localparam WW = `OZP_WORD_W;

  // REGISTERS TO RINGS
  wire                      cfg_enable;
  wire [              31:0] cfg_wd_allow;
  wire [NR*`OZP_AXI_AW-1:0] ring_sq_base;
  wire [NR*`OZP_AXI_AW-1:0] ring_cq_base;
  wire [NR*`OZP_LOG2_W-1:0] ring_sq_log2;
  wire [NR*`OZP_LOG2_W-1:0] ring_cq_log2;
  wire [            NR-1:0] ring_enable;
  wire [            NR-1:0] ring_prio;
  wire [ NR*`OZP_PTR_W-1:0] ring_sq_tail;
  wire [ NR*`OZP_PTR_W-1:0] ring_cq_head;
  wire [            NR-1:0] ring_abort;
  wire [            NR-1:0] ring_reset;
  wire [ NR*`OZP_PTR_W-1:0] ring_sq_head;
  wire [ NR*`OZP_PTR_W-1:0] ring_cq_tail;
  wire [            NR-1:0] ring_busy;
  wire [            NR-1:0] ring_halted;
  wire [            NR-1:0] ring_reset_done;
  wire [            NR-1:0] ring_disable;
  wire [            NR-1:0] ev_comp;
  wire [            NR-1:0] ev_err;
  wire                      rings_idle;

  // EVENTS AND COUNTERS
  wire [               2:0] ev_ecc_cor;
  wire [               2:0] ev_ecc_unc;
  wire [               2:0] ev_residue;
  wire [               2:0] ev_range;
  wire [               2:0] ev_verify;
  wire [               2:0] ev_wdog;
  wire [               2:0] ev_retry;
  wire                      ev_fault;
  wire [              63:0] busy_count;
  wire                      init_done;
  wire                      dma_idle;

  // CONTEXT POOL
  wire [            NC-1:0] ctx_clean;
  wire                      ctx_alloc;
  wire [    `OZP_CTX_W-1:0] ctx_alloc_id;
  wire                      ctx_release;
  wire [    `OZP_CTX_W-1:0] ctx_release_id;
  wire [            NC-1:0] ctx_abort;
  wire [            NC-1:0] scrub_req;
  wire [            NC-1:0] scrub_done;
  wire [            NC-1:0] scrub_busy;

  // DESCRIPTORS AND COMPLETIONS
  wire                      desc_req_valid;
  wire                      desc_req_ready;
  wire [   `OZP_AXI_AW-1:0] desc_req_addr;
  wire                      desc_rsp_valid;
  wire [   `OZP_DESC_W-1:0] desc_rsp_data;
  wire                      desc_rsp_err;
  wire                      desc_issued;
  wire                      cpl_req_valid;
  wire                      cpl_req_ready;
  wire [   `OZP_AXI_AW-1:0] cpl_req_addr;
  wire [   `OZP_AXI_DW-1:0] cpl_req_data;
  wire                      cpl_rsp_valid;
  wire                      cpl_rsp_err;

  // JOBS
  wire                      job_valid;
  wire                      job_ready;
  wire [    `OZP_CTX_W-1:0] job_ctx;
  wire [   `OZP_DESC_W-1:0] job_desc;
  wire                      done_valid;
  wire                      done_ready;
  wire [    `OZP_CTX_W-1:0] done_ctx;
  wire [               7:0] done_status;
  wire                      done_retried;

  // OPERAND LOADS AND RESULT STORES
  wire                      ld_req_valid;
  wire                      ld_req_ready;
  wire [    `OZP_CTX_W-1:0] ld_req_ctx;
  wire [   `OZP_AXI_AW-1:0] ld_req_haddr;
  wire [               9:0] ld_req_bytes;
  wire [            SA-1:0] ld_req_dst;
  wire [    `OZP_LEN_W-1:0] ld_req_words;
  wire                      ld_rsp_valid;
  wire [    `OZP_CTX_W-1:0] ld_rsp_ctx;
  wire                      ld_rsp_err;
  wire                      st_req_valid;
  wire                      st_req_ready;
  wire [    `OZP_CTX_W-1:0] st_req_ctx;
  wire [            SA-1:0] st_req_src;
  wire [    `OZP_LEN_W-1:0] st_req_words;
  wire [   `OZP_AXI_AW-1:0] st_req_haddr;
  wire                      st_req_haddr_par;
  wire [               9:0] st_req_bytes;
  wire [      `OZP_RES_W:0] st_req_res;  // {valid, residue}
  wire                      st_rsp_valid;
  wire [    `OZP_CTX_W-1:0] st_rsp_ctx;
  wire [               1:0] st_rsp_status;
  wire [            NC-1:0] st_released;
  wire [            NC-1:0] st_res_err;
  wire [            NC-1:0] st_stage_ded;
  wire [               1:0] st_stage_sec;
  wire [            NC-1:0] dma_ctx_busy;
  wire [            NC-1:0] dma_burst;
  wire [            NC-1:0] dma_ld_other;
  wire [            NC-1:0] dma_st_other;
  wire                      dma_ld_rsp_drop;
  wire                      dma_st_rsp_drop;
  wire [            NC-1:0] ctx_drop;

  // AUXILIARY ALU
  wire                      alu_req_valid;
  wire                      alu_req_ready;
  wire [ `OZP_ALU_OP_W-1:0] alu_req_op;
  wire [    `OZP_CTX_W-1:0] alu_req_ctx;
  wire [    `OZP_LEN_W-1:0] alu_req_len;
  wire [`OZP_ALU_ARG_W-1:0] alu_req_arg;
  wire [            SA-1:0] alu_req_x;
  wire [            SA-1:0] alu_req_y;
  wire [            SA-1:0] alu_req_m;
  wire [            SA-1:0] alu_req_dst;
  wire                      alu_rsp_valid;
  wire [    `OZP_CTX_W-1:0] alu_rsp_ctx;
  wire [     `OZP_AF_W-1:0] alu_rsp_flags;
  wire                      alu_rsp_det;
  wire                      alu_rsp_det_range;
  wire [    `OZP_RES_W-1:0] alu_rsp_res;

  // MONTGOMERY ARRAY
  wire [            NS-1:0] arr_cmd_valid;
  wire [            NS-1:0] arr_cmd_ready;
  wire [NS*`OZP_ACMD_W-1:0] arr_cmd_data;
  wire [            NS-1:0] arr_chain_done;
  wire [            NS-1:0] arr_slot_free;
  wire [            NS-1:0] arr_flush;
  wire [            NS-1:0] arr_det_valid;
  wire [          NS*2-1:0] arr_det_code;
  wire [ NS*`OZP_CTX_W-1:0] arr_slot_ctx;

  // FAULT MANAGER AND SEQUENCER
  wire                      wd_start;
  wire [    `OZP_CTX_W-1:0] wd_start_ctx;
  wire [              31:0] wd_bound;
  wire [            NC-1:0] wd_count_en;
  wire [            NC-1:0] fm_stop;
  wire [            NC-1:0] seq_drained;
  wire [            NC-1:0] fm_end;
  wire [            NC-1:0] fm_retry;
  wire [          NC*8-1:0] fm_end_status;
  wire [            NC-1:0] rel_req;
  wire [            NC-1:0] rel_grant;
  wire [            NC-1:0] seq_det_verify;
  wire [            NC-1:0] seq_det_desc;
  wire [            NC-1:0] ded_ctx;

  // STORE PORTS
  wire [            NP-1:0] sp_req_valid;
  wire [            NP-1:0] sp_req_ready;
  wire [            NP-1:0] sp_req_write;
  wire [         NP*SA-1:0] sp_req_addr;
  wire [         NP*WW-1:0] sp_req_wdata;
  wire [            NP-1:0] sp_rsp_valid;
  wire [         NP*WW-1:0] sp_rsp_data;
  wire [            NP-1:0] sp_rsp_ded;

  // REGISTERS
  ozp_regs #(
      .NUM_PE(NUM_PE)
  ) u_regs (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_axil_awvalid (s_axil_awvalid),
      .s_axil_awready (s_axil_awready),
      .s_axil_awaddr  (s_axil_awaddr),
      .s_axil_awprot  (s_axil_awprot),
      .s_axil_wvalid  (s_axil_wvalid),
      .s_axil_wready  (s_axil_wready),
      .s_axil_wdata   (s_axil_wdata),
      .s_axil_wstrb   (s_axil_wstrb),
      .s_axil_bvalid  (s_axil_bvalid),
      .s_axil_bready  (s_axil_bready),
      .s_axil_bresp   (s_axil_bresp),
      .s_axil_arvalid (s_axil_arvalid),
      .s_axil_arready (s_axil_arready),
      .s_axil_araddr  (s_axil_araddr),
      .s_axil_arprot  (s_axil_arprot),
      .s_axil_rvalid  (s_axil_rvalid),
      .s_axil_rready  (s_axil_rready),
      .s_axil_rdata   (s_axil_rdata),
      .s_axil_rresp   (s_axil_rresp),
      .cfg_enable     (cfg_enable),
      .cfg_wd_allow   (cfg_wd_allow),
      .ring_sq_base   (ring_sq_base),
      .ring_cq_base   (ring_cq_base),
      .ring_sq_log2   (ring_sq_log2),
      .ring_cq_log2   (ring_cq_log2),
      .ring_enable    (ring_enable),
      .ring_prio      (ring_prio),
      .ring_sq_tail   (ring_sq_tail),
      .ring_cq_head   (ring_cq_head),
      .ring_abort     (ring_abort),
      .ring_reset     (ring_reset),
      .ring_sq_head   (ring_sq_head),
      .ring_cq_tail   (ring_cq_tail),
      .ring_busy      (ring_busy),
      .ring_halted    (ring_halted),
      .ring_reset_done(ring_reset_done),
      .ring_disable   (ring_disable),
      .ev_comp        (ev_comp),
      .ev_err         (ev_err),
      .ev_fault       (ev_fault),
      .ev_ecc_cor     (ev_ecc_cor + {1'b0, st_stage_sec}),
      .ev_ecc_unc     (ev_ecc_unc),
      .ev_residue     (ev_residue),
      .ev_range       (ev_range),
      .ev_verify      (ev_verify),
      .ev_wdog        (ev_wdog),
      .ev_retry       (ev_retry),
      .busy_count     (busy_count),
      .sts_idle       (rings_idle & dma_idle & init_done),
      .sts_init_done  (init_done),
      .irq            (irq)
  );

  // RINGS
  ozp_ring_mgr u_ring_mgr (
      .clk            (clk),
      .rst_n          (rst_n),
      .cfg_enable     (cfg_enable & init_done),
      .ring_sq_base   (ring_sq_base),
      .ring_cq_base   (ring_cq_base),
      .ring_sq_log2   (ring_sq_log2),
      .ring_cq_log2   (ring_cq_log2),
      .ring_enable    (ring_enable),
      .ring_prio      (ring_prio),
      .ring_sq_tail   (ring_sq_tail),
      .ring_cq_head   (ring_cq_head),
      .ring_abort     (ring_abort),
      .ring_reset     (ring_reset),
      .ring_sq_head   (ring_sq_head),
      .ring_cq_tail   (ring_cq_tail),
      .ring_busy      (ring_busy),
      .ring_halted    (ring_halted),
      .ring_reset_done(ring_reset_done),
      .ring_disable   (ring_disable),
      .ev_comp        (ev_comp),
      .ev_err         (ev_err),
      .rings_idle     (rings_idle),
      .ctx_clean      (ctx_clean),
      .ctx_alloc      (ctx_alloc),
      .ctx_alloc_id   (ctx_alloc_id),
      .ctx_release    (ctx_release),
      .ctx_release_id (ctx_release_id),
      .ctx_abort      (ctx_abort),
      .desc_req_valid (desc_req_valid),
      .desc_req_ready (desc_req_ready),
      .desc_req_addr  (desc_req_addr),
      .desc_rsp_valid (desc_rsp_valid),
      .desc_rsp_data  (desc_rsp_data),
      .desc_rsp_err   (desc_rsp_err),
      .desc_issued    (desc_issued),
      .job_valid      (job_valid),
      .job_ready      (job_ready),
      .job_ctx        (job_ctx),
      .job_desc       (job_desc),
      .done_valid     (done_valid),
      .done_ready     (done_ready),
      .done_ctx       (done_ctx),
      .done_status    (done_status),
      .done_retried   (done_retried),
      .cpl_req_valid  (cpl_req_valid),
      .cpl_req_ready  (cpl_req_ready),
      .cpl_req_addr   (cpl_req_addr),
      .cpl_req_data   (cpl_req_data),
      .cpl_rsp_valid  (cpl_rsp_valid),
      .cpl_rsp_err    (cpl_rsp_err)
  );

  // DMA
  ozp_dma u_dma (
      .clk           (clk),
      .rst_n         (rst_n),
      .m_axi_awvalid (m_axi_awvalid),
      .m_axi_awready (m_axi_awready),
      .m_axi_awid    (m_axi_awid),
      .m_axi_awaddr  (m_axi_awaddr),
      .m_axi_awlen   (m_axi_awlen),
      .m_axi_awsize  (m_axi_awsize),
      .m_axi_awburst (m_axi_awburst),
      .m_axi_awlock  (m_axi_awlock),
      .m_axi_awcache (m_axi_awcache),
      .m_axi_awprot  (m_axi_awprot),
      .m_axi_awqos   (m_axi_awqos),
      .m_axi_wvalid  (m_axi_wvalid),
      .m_axi_wready  (m_axi_wready),
      .m_axi_wdata   (m_axi_wdata),
      .m_axi_wstrb   (m_axi_wstrb),
      .m_axi_wlast   (m_axi_wlast),
      .m_axi_bvalid  (m_axi_bvalid),
      .m_axi_bready  (m_axi_bready),
      .m_axi_bid     (m_axi_bid),
      .m_axi_bresp   (m_axi_bresp),
      .m_axi_arvalid (m_axi_arvalid),
      .m_axi_arready (m_axi_arready),
      .m_axi_arid    (m_axi_arid),
      .m_axi_araddr  (m_axi_araddr),
      .m_axi_arlen   (m_axi_arlen),
      .m_axi_arsize  (m_axi_arsize),
      .m_axi_arburst (m_axi_arburst),
      .m_axi_arlock  (m_axi_arlock),
      .m_axi_arcache (m_axi_arcache),
      .m_axi_arprot  (m_axi_arprot),
      .m_axi_arqos   (m_axi_arqos),
      .m_axi_rvalid  (m_axi_rvalid),
      .m_axi_rready  (m_axi_rready),
      .m_axi_rid     (m_axi_rid),
      .m_axi_rdata   (m_axi_rdata),
      .m_axi_rresp   (m_axi_rresp),
      .m_axi_rlast   (m_axi_rlast),
      .desc_req_valid(desc_req_valid),
      .desc_req_ready(desc_req_ready),
      .desc_req_addr (desc_req_addr),
      .desc_rsp_valid(desc_rsp_valid),
      .desc_rsp_data (desc_rsp_data),
      .desc_rsp_err  (desc_rsp_err),
      .desc_issued   (desc_issued),
      .cpl_req_valid (cpl_req_valid),
      .cpl_req_ready (cpl_req_ready),
      .cpl_req_addr  (cpl_req_addr),
      .cpl_req_data  (cpl_req_data),
      .cpl_rsp_valid (cpl_rsp_valid),
      .cpl_rsp_err   (cpl_rsp_err),
      .ld_req_valid  (ld_req_valid),
      .ld_req_ready  (ld_req_ready),
      .ld_req_ctx    (ld_req_ctx),
      .ld_req_haddr  (ld_req_haddr),
      .ld_req_bytes  (ld_req_bytes),
      .ld_req_dst    (ld_req_dst),
      .ld_req_words  (ld_req_words),
      .ld_rsp_valid  (ld_rsp_valid),
      .ld_rsp_ctx    (ld_rsp_ctx),
      .ld_rsp_err    (ld_rsp_err),
      .st_req_valid  (st_req_valid),
      .st_req_ready  (st_req_ready),
      .st_req_ctx    (st_req_ctx),
      .st_req_src    (st_req_src),
      .st_req_words  (st_req_words),
      .st_req_haddr  (st_req_haddr),
      .st_req_haddr_par(st_req_haddr_par),
      .st_req_bytes  (st_req_bytes),
      .st_req_res    (st_req_res),
      .st_rsp_valid  (st_rsp_valid),
      .st_rsp_ctx    (st_rsp_ctx),
      .st_rsp_status (st_rsp_status),
      .st_released   (st_released),
      .st_res_err    (st_res_err),
      .st_stage_ded  (st_stage_ded),
      .st_stage_sec  (st_stage_sec),
      .ctx_busy      (dma_ctx_busy),
      .ctx_burst     (dma_burst),
      .ld_other      (dma_ld_other),
      .st_other      (dma_st_other),
      .ld_rsp_drop   (dma_ld_rsp_drop),
      .st_rsp_drop   (dma_st_rsp_drop),
      .ctx_drop      (ctx_drop),
      .wd_allow      (cfg_wd_allow),
      .dma_idle      (dma_idle),
      .sreq_valid    (sp_req_valid[`OZP_SP_DMA]),
      .sreq_ready    (sp_req_ready[`OZP_SP_DMA]),
      .sreq_write    (sp_req_write[`OZP_SP_DMA]),
      .sreq_addr     (sp_req_addr[`OZP_SP_DMA*SA+:SA]),
      .sreq_wdata    (sp_req_wdata[`OZP_SP_DMA*WW+:WW]),
      .srsp_valid    (sp_rsp_valid[`OZP_SP_DMA]),
      .srsp_data     (sp_rsp_data[`OZP_SP_DMA*WW+:WW]),
      .srsp_ded      (sp_rsp_ded[`OZP_SP_DMA])
  );

  // OPERAND STORE
  ozp_opstore u_opstore (
      .clk       (clk),
      .rst_n     (rst_n),
      .req_valid (sp_req_valid),
      .req_ready (sp_req_ready),
      .req_write (sp_req_write),
      .req_addr  (sp_req_addr),
      .req_wdata (sp_req_wdata),
      .rsp_valid (sp_rsp_valid),
      .rsp_data  (sp_rsp_data),
      .rsp_ded   (sp_rsp_ded),
      .scrub_req (scrub_req),
      .scrub_done(scrub_done),
      .scrub_busy(scrub_busy),
      .ev_sec_cnt(ev_ecc_cor),
      .ded_ctx   (ded_ctx)
  );

  // MONTGOMERY ARRAY
  ozp_mont_array #(
      .NUM_PE(NUM_PE)
  ) u_mont_array (
      .clk       (clk),
      .rst_n     (rst_n),
      .cmd_valid (arr_cmd_valid),
      .cmd_ready (arr_cmd_ready),
      .cmd_data  (arr_cmd_data),
      .chain_done(arr_chain_done),
      .slot_free (arr_slot_free),
      .flush     (arr_flush),
      .det_valid (arr_det_valid),
      .det_code  (arr_det_code),
      .slot_ctx  (arr_slot_ctx),
      .busy_count(busy_count),
      .sreq_valid(sp_req_valid[`OZP_SP_SLOT0+:NS]),
      .sreq_ready(sp_req_ready[`OZP_SP_SLOT0+:NS]),
      .sreq_write(sp_req_write[`OZP_SP_SLOT0+:NS]),
      .sreq_addr (sp_req_addr[`OZP_SP_SLOT0*SA+:NS*SA]),
      .sreq_wdata(sp_req_wdata[`OZP_SP_SLOT0*WW+:NS*WW]),
      .srsp_valid(sp_rsp_valid[`OZP_SP_SLOT0+:NS]),
      .srsp_data (sp_rsp_data[`OZP_SP_SLOT0*WW+:NS*WW]),
      .srsp_ded  (sp_rsp_ded[`OZP_SP_SLOT0+:NS])
  );

  // AUXILIARY ALU
  ozp_aux_alu u_aux_alu (
      .clk          (clk),
      .rst_n        (rst_n),
      .req_valid    (alu_req_valid),
      .req_ready    (alu_req_ready),
      .req_op       (alu_req_op),
      .req_ctx      (alu_req_ctx),
      .req_len      (alu_req_len),
      .req_arg      (alu_req_arg),
      .req_x        (alu_req_x),
      .req_y        (alu_req_y),
      .req_m        (alu_req_m),
      .req_dst      (alu_req_dst),
      .ctx_stop     (fm_stop),
      .rsp_valid    (alu_rsp_valid),
      .rsp_ctx      (alu_rsp_ctx),
      .rsp_flags    (alu_rsp_flags),
      .rsp_det      (alu_rsp_det),
      .rsp_det_range(alu_rsp_det_range),
      .rsp_res      (alu_rsp_res),
      .sreq_valid   (sp_req_valid[`OZP_SP_ALU]),
      .sreq_ready   (sp_req_ready[`OZP_SP_ALU]),
      .sreq_write   (sp_req_write[`OZP_SP_ALU]),
      .sreq_addr    (sp_req_addr[`OZP_SP_ALU*SA+:SA]),
      .sreq_wdata   (sp_req_wdata[`OZP_SP_ALU*WW+:WW]),
      .srsp_valid   (sp_rsp_valid[`OZP_SP_ALU]),
      .srsp_data    (sp_rsp_data[`OZP_SP_ALU*WW+:WW]),
      .srsp_ded     (sp_rsp_ded[`OZP_SP_ALU])
  );

  // EXPONENT SEQUENCER
  ozp_exp_seq u_exp_seq (
      .clk           (clk),
      .rst_n         (rst_n),
      .job_valid     (job_valid),
      .job_ready     (job_ready),
      .job_ctx       (job_ctx),
      .job_desc      (job_desc),
      .done_valid    (done_valid),
      .done_ready    (done_ready),
      .done_ctx      (done_ctx),
      .done_status   (done_status),
      .done_retried  (done_retried),
      .ld_req_valid  (ld_req_valid),
      .ld_req_ready  (ld_req_ready),
      .ld_req_ctx    (ld_req_ctx),
      .ld_req_haddr  (ld_req_haddr),
      .ld_req_bytes  (ld_req_bytes),
      .ld_req_dst    (ld_req_dst),
      .ld_req_words  (ld_req_words),
      .ld_rsp_valid  (ld_rsp_valid),
      .ld_rsp_ctx    (ld_rsp_ctx),
      .ld_rsp_err    (ld_rsp_err),
      .st_req_valid  (st_req_valid),
      .st_req_ready  (st_req_ready),
      .st_req_ctx    (st_req_ctx),
      .st_req_src    (st_req_src),
      .st_req_words  (st_req_words),
      .st_req_haddr  (st_req_haddr),
      .st_req_haddr_par(st_req_haddr_par),
      .st_req_bytes  (st_req_bytes),
      .st_req_res    (st_req_res),
      .st_rsp_valid  (st_rsp_valid),
      .st_rsp_ctx    (st_rsp_ctx),
      .st_rsp_status (st_rsp_status),
      .dma_ctx_busy  (dma_ctx_busy),
      .dma_ld_other  (dma_ld_other),
      .dma_det       (st_res_err),
      .dma_st_other  (dma_st_other),
      .dma_ld_rsp_drop(dma_ld_rsp_drop),
      .dma_st_rsp_drop(dma_st_rsp_drop),
      .alu_req_valid (alu_req_valid),
      .alu_req_ready (alu_req_ready),
      .alu_req_op    (alu_req_op),
      .alu_req_ctx   (alu_req_ctx),
      .alu_req_len   (alu_req_len),
      .alu_req_arg   (alu_req_arg),
      .alu_req_x     (alu_req_x),
      .alu_req_y     (alu_req_y),
      .alu_req_m     (alu_req_m),
      .alu_req_dst   (alu_req_dst),
      .alu_rsp_valid (alu_rsp_valid),
      .alu_rsp_ctx   (alu_rsp_ctx),
      .alu_rsp_flags (alu_rsp_flags),
      .alu_rsp_res   (alu_rsp_res),
      .arr_cmd_valid (arr_cmd_valid),
      .arr_cmd_ready (arr_cmd_ready),
      .arr_cmd_data  (arr_cmd_data),
      .arr_chain_done(arr_chain_done),
      .arr_slot_free (arr_slot_free),
      .arr_flush     (arr_flush),
      .wd_start      (wd_start),
      .wd_start_ctx  (wd_start_ctx),
      .wd_bound      (wd_bound),
      .wd_count_en   (wd_count_en),
      .fm_stop       (fm_stop),
      .seq_drained   (seq_drained),
      .fm_end        (fm_end),
      .fm_retry      (fm_retry),
      .fm_end_status (fm_end_status),
      .rel_req       (rel_req),
      .rel_grant     (rel_grant),
      .det_verify    (seq_det_verify),
      .det_desc      (seq_det_desc),
      .sreq_valid    (sp_req_valid[`OZP_SP_SEQ]),
      .sreq_ready    (sp_req_ready[`OZP_SP_SEQ]),
      .sreq_write    (sp_req_write[`OZP_SP_SEQ]),
      .sreq_addr     (sp_req_addr[`OZP_SP_SEQ*SA+:SA]),
      .sreq_wdata    (sp_req_wdata[`OZP_SP_SEQ*WW+:WW]),
      .srsp_valid    (sp_rsp_valid[`OZP_SP_SEQ]),
      .srsp_data     (sp_rsp_data[`OZP_SP_SEQ*WW+:WW]),
      .srsp_ded      (sp_rsp_ded[`OZP_SP_SEQ])
  );

  // FAULT MANAGER
  ozp_fault_mgr u_fault_mgr (
      .clk           (clk),
      .rst_n         (rst_n),
      .ctx_clean     (ctx_clean),
      .ctx_alloc     (ctx_alloc),
      .ctx_alloc_id  (ctx_alloc_id),
      .ctx_release   (ctx_release),
      .ctx_release_id(ctx_release_id),
      .ctx_abort     (ctx_abort),
      .init_done     (init_done),
      .scrub_req     (scrub_req),
      .scrub_done    (scrub_done),
      .scrub_busy    (scrub_busy),
      .ded_ctx       (ded_ctx),
      .arr_det_valid (arr_det_valid),
      .arr_det_code  (arr_det_code),
      .arr_slot_ctx  (arr_slot_ctx),
      .alu_det_valid (alu_rsp_valid & alu_rsp_det),
      .alu_det_range (alu_rsp_det_range),
      .alu_det_ctx   (alu_rsp_ctx),
      .det_verify    (seq_det_verify),
      .cfg_wd_allow  (cfg_wd_allow),
      .wd_start      (wd_start),
      .wd_start_ctx  (wd_start_ctx),
      .wd_bound      (wd_bound),
      .wd_count_en   (wd_count_en),
      .dma_burst     (dma_burst),
      .dma_ctx_busy  (dma_ctx_busy),
      .st_released   (st_released),
      .st_res_err    (st_res_err | seq_det_desc),
      .st_stage_ded  (st_stage_ded),
      .fm_stop       (fm_stop),
      .ctx_drop      (ctx_drop),
      .seq_drained   (seq_drained),
      .fm_retry      (fm_retry),
      .fm_end        (fm_end),
      .fm_end_status (fm_end_status),
      .rel_req       (rel_req),
      .rel_grant     (rel_grant),
      .ev_ecc_unc    (ev_ecc_unc),
      .ev_residue    (ev_residue),
      .ev_range      (ev_range),
      .ev_verify     (ev_verify),
      .ev_wdog       (ev_wdog),
      .ev_retry      (ev_retry),
      .ev_fault      (ev_fault)
  );

endmodule
