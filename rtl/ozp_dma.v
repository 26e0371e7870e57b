// AXI4 memory master for descriptors, operand loads, result stores and completion records.
`include "ozp_defs.vh"

module ozp_dma (
    input wire clk,
    input wire rst_n,

    // AXI WRITE CHANNELS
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

    // AXI READ CHANNELS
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

    // DESCRIPTORS AND COMPLETIONS
    input  wire                   desc_req_valid,
    output wire                   desc_req_ready,
    input  wire [`OZP_AXI_AW-1:0] desc_req_addr,
    output wire                   desc_rsp_valid,
    output wire [`OZP_DESC_W-1:0] desc_rsp_data,
    output wire                   desc_rsp_err,
    output wire                   desc_issued,
    input  wire                   cpl_req_valid,
    output wire                   cpl_req_ready,
    input  wire [`OZP_AXI_AW-1:0] cpl_req_addr,
    input  wire [`OZP_AXI_DW-1:0] cpl_req_data,
    output wire                   cpl_rsp_valid,
    output wire                   cpl_rsp_err,

    // OPERAND LOADS
    input  wire                    ld_req_valid,
    output wire                    ld_req_ready,
    input  wire [  `OZP_CTX_W-1:0] ld_req_ctx,
    input  wire [ `OZP_AXI_AW-1:0] ld_req_haddr,
    input  wire [             9:0] ld_req_bytes,
    input  wire [`OZP_SADDR_W-1:0] ld_req_dst,
    input  wire [  `OZP_LEN_W-1:0] ld_req_words,
    output wire                    ld_rsp_valid,
    output wire [  `OZP_CTX_W-1:0] ld_rsp_ctx,
    output wire                    ld_rsp_err,

    // RESULT STORES
    input  wire                    st_req_valid,
    output wire                    st_req_ready,
    input  wire [  `OZP_CTX_W-1:0] st_req_ctx,
    input  wire [`OZP_SADDR_W-1:0] st_req_src,
    input  wire [  `OZP_LEN_W-1:0] st_req_words,
    input  wire [ `OZP_AXI_AW-1:0] st_req_haddr,
    input  wire                    st_req_haddr_par,
    input  wire [             9:0] st_req_bytes,
    input  wire [    `OZP_RES_W:0] st_req_res,
    output wire                    st_rsp_valid,
    output wire [  `OZP_CTX_W-1:0] st_rsp_ctx,
    output wire [             1:0] st_rsp_status,
    output wire [`OZP_NUM_CTX-1:0] st_released,
    output wire [`OZP_NUM_CTX-1:0] st_res_err,
    output wire [`OZP_NUM_CTX-1:0] st_stage_ded,
    output wire [             1:0] st_stage_sec,

    // CONTEXT STATUS
    output wire [`OZP_NUM_CTX-1:0] ctx_busy,
    output wire [`OZP_NUM_CTX-1:0] ctx_burst,
    output wire [`OZP_NUM_CTX-1:0] ld_other,     // a load waits behind another transfer
    output wire [`OZP_NUM_CTX-1:0] st_other,     // a store waits behind another transfer
    output wire                    ld_rsp_drop,  // load answer given at the port
    output wire                    st_rsp_drop,  // store answer given at the port
    input  wire [`OZP_NUM_CTX-1:0] ctx_drop,
    input  wire [            31:0] wd_allow,
    output wire                    dma_idle,

    // STORE PORT
    output wire                    sreq_valid,
    input  wire                    sreq_ready,
    output wire                    sreq_write,
    output wire [`OZP_SADDR_W-1:0] sreq_addr,
    output wire [ `OZP_WORD_W-1:0] sreq_wdata,
    input  wire                    srsp_valid,
    input  wire [ `OZP_WORD_W-1:0] srsp_data,
    input  wire                    srsp_ded
);

  localparam NC = `OZP_NUM_CTX;
  localparam CW = `OZP_CTX_W;
  localparam SA = `OZP_SADDR_W;
  localparam WW = `OZP_WORD_W;
  localparam DW = `OZP_AXI_DW;
  localparam LW = `OZP_LEN_W;
  localparam RES_W = `OZP_RES_W;

  // FIXED AXI FIELDS
  assign m_axi_awid    = {`OZP_AXI_IDW{1'b0}};
  assign m_axi_awsize  = 3'd4;
  assign m_axi_awburst = 2'b01;
  assign m_axi_awlock  = 1'b0;
  assign m_axi_awcache = 4'b0010;
  assign m_axi_awprot  = 3'b000;
  assign m_axi_awqos   = 4'd0;
  assign m_axi_arid    = {`OZP_AXI_IDW{1'b0}};
  assign m_axi_arsize  = 3'd4;
  assign m_axi_arburst = 2'b01;
  assign m_axi_arlock  = 1'b0;
  assign m_axi_arcache = 4'b0010;
  assign m_axi_arprot  = 3'b000;
  assign m_axi_arqos   = 4'd0;

  // Every transaction uses ID 0, so the returned IDs carry no information.
  wire          unused_ids = &{1'b0, m_axi_bid, m_axi_rid};

  // DROPPED REQUESTS
  // A load or store of a stopped context still waiting at its port is taken at
  // once and answered without a burst, so the drain never waits behind another
  // context's transfer. The answer goes out in the first cycle in which the
  // unit behind the port gives none. It is a failure with a residue detection,
  // as a failed load check is, which the fault manager ignores while the
  // context is stopped, so a drop that a fault raised for a running context
  // leads to a retry with a new load.
  wire          ld_drop;
  wire          ld_unit_valid;
  wire          ld_unit_ready;
  reg           ld_skip_reg;
  reg  [CW-1:0] ld_skip_ctx_reg;
  reg           ld_skip_par_reg;
  wire          ld_skip_answer;
  wire          st_drop;
  wire          st_unit_valid;
  wire          st_unit_ready;
  reg           st_skip_reg;
  reg  [CW-1:0] st_skip_ctx_reg;
  reg           st_skip_par_reg;
  wire          st_skip_answer;
  wire          skip_bad;
  wire          unpack_rsp_valid;
  wire [CW-1:0] unpack_rsp_ctx;
  wire          unpack_rsp_err;
  wire          store_rsp_valid;
  wire [CW-1:0] store_rsp_ctx;
  wire [   1:0] store_rsp_status;

  assign ld_drop       = ctx_drop[ld_req_ctx];
  assign ld_unit_valid = ld_req_valid && !ld_drop;
  assign ld_req_ready  = rst_n && (ld_drop ? !ld_skip_reg : ld_unit_ready);
  assign st_drop       = ctx_drop[st_req_ctx];
  assign st_unit_valid = st_req_valid && !st_drop;
  assign st_req_ready  = rst_n && (st_drop ? !st_skip_reg : st_unit_ready);

  always @(posedge clk) begin
    if (!rst_n) begin
      ld_skip_reg     <= 1'b0;
      ld_skip_ctx_reg <= {CW{1'b0}};
      ld_skip_par_reg <= 1'b0;
      st_skip_reg     <= 1'b0;
      st_skip_ctx_reg <= {CW{1'b0}};
      st_skip_par_reg <= 1'b0;
    end else begin
      if (ld_req_valid && ld_drop && !ld_skip_reg) begin
        ld_skip_reg     <= 1'b1;
        ld_skip_ctx_reg <= ld_req_ctx;
        ld_skip_par_reg <= ^ld_req_ctx;
      end else if (!unpack_rsp_valid) begin
        ld_skip_reg <= 1'b0;
      end
      if (st_req_valid && st_drop && !st_skip_reg) begin
        st_skip_reg     <= 1'b1;
        st_skip_ctx_reg <= st_req_ctx;
        st_skip_par_reg <= ^st_req_ctx;
      end else if (!store_rsp_valid) begin
        st_skip_reg <= 1'b0;
      end
    end
  end

  assign ld_skip_answer = ld_skip_reg && !unpack_rsp_valid;
  assign st_skip_answer = st_skip_reg && !store_rsp_valid;
  assign ld_rsp_valid = unpack_rsp_valid || ld_skip_reg;
  assign ld_rsp_ctx = unpack_rsp_valid ? unpack_rsp_ctx : ld_skip_ctx_reg;
  assign ld_rsp_err = unpack_rsp_valid ? unpack_rsp_err : ld_skip_reg;
  assign ld_rsp_drop = ld_skip_answer;
  assign st_rsp_valid = store_rsp_valid || st_skip_reg;
  assign st_rsp_ctx = store_rsp_valid ? store_rsp_ctx : st_skip_ctx_reg;
  assign st_rsp_status = store_rsp_valid ? store_rsp_status : `OZP_DST_DROP;
  assign st_rsp_drop = st_skip_answer;

  // The owner of an answer whose context fails its parity is unknown, so every
  // context gets the detection.
  assign skip_bad = (ld_skip_answer && (^ld_skip_ctx_reg != ld_skip_par_reg)) ||
      (st_skip_answer && (^st_skip_ctx_reg != st_skip_par_reg));

  // RESET GATES
  // The read and write sides give their valids and readies before the reset
  // gate, which is applied here, so that no path from rst_n to a port of the
  // unit runs through a hardened side and its reset buffering.
  wire          rd_arvalid;
  wire          rd_rready;
  wire          rd_desc_ready;
  wire          rd_desc_issued;
  wire          wr_awvalid;
  wire          wr_wvalid;
  wire          wr_bready;
  wire          wr_cpl_ready;

  assign m_axi_arvalid  = rst_n && rd_arvalid;
  assign m_axi_rready   = rst_n && rd_rready;
  assign desc_req_ready = rst_n && rd_desc_ready;
  assign desc_issued    = rst_n && rd_desc_issued;
  assign m_axi_awvalid  = rst_n && wr_awvalid;
  assign m_axi_wvalid   = rst_n && wr_wvalid;
  assign m_axi_bready   = rst_n && wr_bready;
  assign cpl_req_ready  = rst_n && wr_cpl_ready;

  // READ SIDE
  wire          desc_busy;
  wire          load_valid;
  wire          load_ready;
  wire [CW-1:0] load_ctx;
  wire [SA-1:0] load_dst;
  wire [LW-1:0] load_words;
  wire [   6:0] load_beats;
  wire [   3:0] load_head;
  wire [   3:0] load_shift;
  wire [   7:0] load_data_words;
  wire [   1:0] load_lead;
  wire [   3:0] load_tail;
  wire          beat_valid;
  wire          beat_ready;
  wire [DW-1:0] beat_data;
  wire          beat_err;
  wire [NC-1:0] ar_burst;
  wire [NC-1:0] ar_cmd_err;

  ozp_dma_rd u_rd (
      .clk            (clk),
      .rst_n          (rst_n),
      .m_axi_arvalid  (rd_arvalid),
      .m_axi_arready  (m_axi_arready),
      .m_axi_araddr   (m_axi_araddr),
      .m_axi_arlen    (m_axi_arlen),
      .m_axi_rvalid   (m_axi_rvalid),
      .m_axi_rready   (rd_rready),
      .m_axi_rdata    (m_axi_rdata),
      .m_axi_rresp    (m_axi_rresp),
      .m_axi_rlast    (m_axi_rlast),
      .desc_req_valid (desc_req_valid),
      .desc_req_ready (rd_desc_ready),
      .desc_req_addr  (desc_req_addr),
      .desc_rsp_valid (desc_rsp_valid),
      .desc_rsp_data  (desc_rsp_data),
      .desc_rsp_err   (desc_rsp_err),
      .desc_busy      (desc_busy),
      .desc_issued    (rd_desc_issued),
      .ld_req_valid   (ld_unit_valid),
      .ld_req_ready   (ld_unit_ready),
      .ld_req_ctx     (ld_req_ctx),
      .ld_req_haddr   (ld_req_haddr),
      .ld_req_bytes   (ld_req_bytes),
      .ld_req_dst     (ld_req_dst),
      .ld_req_words   (ld_req_words),
      .load_valid     (load_valid),
      .load_ready     (load_ready),
      .load_ctx       (load_ctx),
      .load_dst       (load_dst),
      .load_words     (load_words),
      .load_beats     (load_beats),
      .load_head      (load_head),
      .load_shift     (load_shift),
      .load_data_words(load_data_words),
      .load_lead      (load_lead),
      .load_tail      (load_tail),
      .beat_valid     (beat_valid),
      .beat_ready     (beat_ready),
      .beat_data      (beat_data),
      .beat_err       (beat_err),
      .ar_burst       (ar_burst),
      .ar_cmd_err     (ar_cmd_err)
  );

  // LOAD UNPACKER
  wire          unpack_wr_valid;
  wire          unpack_wr_taken;
  wire [SA-1:0] unpack_wr_addr;
  wire [WW-1:0] unpack_wr_data;
  wire          unpack_wr_idle;
  wire          ld_done;
  wire [CW-1:0] ld_done_ctx;
  wire          ld_rsp_det;
  wire [RES_W-1:0] port_residue;
  wire [     20:0] port_addr_sum;

  ozp_dma_unpack u_unpack (
      .clk            (clk),
      .rst_n          (rst_n),
      .load_valid     (load_valid),
      .load_ready     (load_ready),
      .load_ctx       (load_ctx),
      .load_dst       (load_dst),
      .load_words     (load_words),
      .load_beats     (load_beats),
      .load_head      (load_head),
      .load_shift     (load_shift),
      .load_data_words(load_data_words),
      .load_lead      (load_lead),
      .load_tail      (load_tail),
      .beat_valid     (beat_valid),
      .beat_ready     (beat_ready),
      .beat_data      (beat_data),
      .beat_err       (beat_err),
      .ctx_drop       (ctx_drop),
      .wr_valid       (unpack_wr_valid),
      .wr_taken       (unpack_wr_taken),
      .wr_addr        (unpack_wr_addr),
      .wr_data        (unpack_wr_data),
      .wr_idle        (unpack_wr_idle),
      .port_residue   (port_residue),
      .port_addr_sum  (port_addr_sum),
      .ld_done        (ld_done),
      .ld_done_ctx    (ld_done_ctx),
      .ld_rsp_valid   (unpack_rsp_valid),
      .ld_rsp_ctx     (unpack_rsp_ctx),
      .ld_rsp_err     (unpack_rsp_err),
      .ld_rsp_det     (ld_rsp_det)
  );

  // WRITE SIDE
  wire [NC-1:0] store_res_err;
  wire          cpl_busy;
  wire          store_busy;
  wire [CW-1:0] store_ctx;
  wire          stage_rd_valid;
  wire          stage_rd_taken;
  wire [SA-1:0] stage_rd_addr;
  wire [NC-1:0] aw_burst;

  ozp_dma_wr u_wr (
      .clk          (clk),
      .rst_n        (rst_n),
      .m_axi_awvalid(wr_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_awaddr (m_axi_awaddr),
      .m_axi_awlen  (m_axi_awlen),
      .m_axi_wvalid (wr_wvalid),
      .m_axi_wready (m_axi_wready),
      .m_axi_wdata  (m_axi_wdata),
      .m_axi_wstrb  (m_axi_wstrb),
      .m_axi_wlast  (m_axi_wlast),
      .m_axi_bvalid (m_axi_bvalid),
      .m_axi_bready (wr_bready),
      .m_axi_bresp  (m_axi_bresp),
      .cpl_req_valid(cpl_req_valid),
      .cpl_req_ready(wr_cpl_ready),
      .cpl_req_addr (cpl_req_addr),
      .cpl_req_data (cpl_req_data),
      .cpl_rsp_valid(cpl_rsp_valid),
      .cpl_rsp_err  (cpl_rsp_err),
      .cpl_busy     (cpl_busy),
      .st_req_valid (st_unit_valid),
      .st_req_ready (st_unit_ready),
      .st_req_ctx   (st_req_ctx),
      .st_req_src   (st_req_src),
      .st_req_words (st_req_words),
      .st_req_haddr (st_req_haddr),
      .st_req_haddr_par(st_req_haddr_par),
      .st_req_bytes (st_req_bytes),
      .st_req_res   (st_req_res),
      .st_rsp_valid (store_rsp_valid),
      .st_rsp_ctx   (store_rsp_ctx),
      .st_rsp_status(store_rsp_status),
      .st_released  (st_released),
      .store_busy   (store_busy),
      .store_ctx    (store_ctx),
      .ctx_drop     (ctx_drop),
      .rd_valid     (stage_rd_valid),
      .rd_taken     (stage_rd_taken),
      .rd_addr      (stage_rd_addr),
      .srsp_valid   (srsp_valid),
      .srsp_data    (srsp_data),
      .srsp_ded     (srsp_ded),
      .aw_burst     (aw_burst),
      .res_err      (store_res_err),
      .stage_ded    (st_stage_ded),
      .stage_sec    (st_stage_sec)
  );

  // STORE PORT
  // The request register is backed by a skid register, and the unpacker and
  // the staging reads are offered the port only while the skid is empty. The
  // store grants within the cycle, so this keeps sreq_ready away from the
  // unpacker, the beat queue and the store writer.
  reg           sreq_valid_reg;
  reg           sreq_write_reg;
  reg  [SA-1:0] sreq_addr_reg;
  reg  [WW-1:0] sreq_wdata_reg;
  reg           skid_valid_reg;
  reg           skid_write_reg;
  reg  [SA-1:0] skid_addr_reg;
  reg  [WW-1:0] skid_wdata_reg;
  wire          port_free;
  wire          sreq_open;
  wire [   1:0] port_req;
  wire [   1:0] port_grant;
  wire          unused_port_grant_id;
  wire          port_load;
  wire          load_write;
  wire [SA-1:0] load_addr;
  wire [WW-1:0] load_wdata;

  assign port_free       = !skid_valid_reg;
  assign sreq_open       = !sreq_valid_reg || sreq_ready;
  assign port_req        = {stage_rd_valid, unpack_wr_valid};
  assign port_load       = port_free && (port_req != 2'd0);
  assign unpack_wr_taken = port_load && port_grant[0];
  assign stage_rd_taken  = port_load && port_grant[1];
  assign unpack_wr_idle  = !(skid_valid_reg && skid_write_reg) &&
      (!(sreq_valid_reg && sreq_write_reg) || sreq_ready);

  ozp_rr_arb #(
      .N (2),
      .NW(1)
  ) u_port_arb (
      .clk     (clk),
      .rst_n   (rst_n),
      .req     (port_req),
      .advance (port_load),
      .grant   (port_grant),
      .grant_id(unused_port_grant_id)
  );

  assign load_write = port_grant[0];
  assign load_addr  = port_grant[0] ? unpack_wr_addr : stage_rd_addr;
  assign load_wdata = port_grant[0] ? unpack_wr_data : {WW{1'b0}};

  // Request register, from the skid first
  always @(posedge clk) begin
    if (!rst_n) begin
      sreq_valid_reg <= 1'b0;
      sreq_write_reg <= 1'b0;
      sreq_addr_reg  <= {SA{1'b0}};
      sreq_wdata_reg <= {WW{1'b0}};
    end else if (sreq_open) begin
      if (skid_valid_reg) begin
        sreq_valid_reg <= 1'b1;
        sreq_write_reg <= skid_write_reg;
        sreq_addr_reg  <= skid_addr_reg;
        sreq_wdata_reg <= skid_wdata_reg;
      end else if (port_load) begin
        sreq_valid_reg <= 1'b1;
        sreq_write_reg <= load_write;
        sreq_addr_reg  <= load_addr;
        sreq_wdata_reg <= load_wdata;
      end else begin
        sreq_valid_reg <= 1'b0;
        sreq_write_reg <= 1'b0;
        sreq_wdata_reg <= {WW{1'b0}};
      end
    end
  end

  // Skid register, filled while the request register is held
  always @(posedge clk) begin
    if (!rst_n) begin
      skid_valid_reg <= 1'b0;
      skid_write_reg <= 1'b0;
      skid_addr_reg  <= {SA{1'b0}};
      skid_wdata_reg <= {WW{1'b0}};
    end else if (sreq_open) begin
      skid_valid_reg <= 1'b0;
      skid_write_reg <= 1'b0;
      skid_wdata_reg <= {WW{1'b0}};
    end else if (port_load) begin
      skid_valid_reg <= 1'b1;
      skid_write_reg <= load_write;
      skid_addr_reg  <= load_addr;
      skid_wdata_reg <= load_wdata;
    end
  end

  assign sreq_valid = rst_n && sreq_valid_reg;
  assign sreq_write = sreq_write_reg;
  assign sreq_addr  = sreq_addr_reg;
  assign sreq_wdata = sreq_wdata_reg;

  // WRITTEN RESIDUE
  // Only the unpacker writes through the port. The words and addresses that
  // the store takes are summed here, after the skid and request registers,
  // and the unpacker compares them with its own sums before it answers.
  reg           port_taken_reg;
  reg  [  17:0] port_digits_reg;
  reg  [SA-1:0] port_addr_reg;
  reg  [  26:0] port_acc_reg;
  reg  [  20:0] port_addr_sum_reg;
  reg  [RES_W-1:0] port_fold_reg;
  wire [RES_W:0] port_once;
  wire          port_write;

  assign port_write = sreq_valid && sreq_ready && sreq_write_reg;
  assign port_once  = {1'b0, port_acc_reg[RES_W-1:0]} + {6'd0, port_acc_reg[26:RES_W]};

  always @(posedge clk) begin
    if (!rst_n || ld_done) begin
      port_taken_reg    <= 1'b0;
      port_digits_reg   <= 18'd0;
      port_addr_reg     <= {SA{1'b0}};
      port_acc_reg      <= 27'd0;
      port_addr_sum_reg <= 21'd0;
      port_fold_reg     <= {RES_W{1'b0}};
    end else begin
      port_taken_reg <= port_write;
      if (port_write) begin
        port_digits_reg <= {2'b00, sreq_wdata_reg[15:0]} + {2'b00, sreq_wdata_reg[31:16]} +
            {2'b00, sreq_wdata_reg[47:32]} + {2'b00, sreq_wdata_reg[63:48]};
        port_addr_reg <= sreq_addr_reg;
      end
      if (port_taken_reg) begin
        port_acc_reg      <= port_acc_reg + {9'd0, port_digits_reg};
        port_addr_sum_reg <= port_addr_sum_reg + {{(21 - SA) {1'b0}}, port_addr_reg};
      end
      port_fold_reg <= port_once[RES_W-1:0] + {{(RES_W - 1) {1'b0}}, port_once[RES_W]};
    end
  end

  assign port_residue  = port_fold_reg;
  assign port_addr_sum = port_addr_sum_reg;

  // DETECTIONS
  // Load checks, read command checks and dropped requests join the staged
  // residue check as residue detections of the context. A load can end before the context's
  // watchdog has started, when the fault manager still ignores detections,
  // so these are held until the context is stopped.
  reg [NC-1:0] load_det_reg;
  genvar d;
  generate
    for (d = 0; d < NC; d = d + 1) begin : g_det
      localparam [CW-1:0] DET_ID = d;

      always @(posedge clk) begin
        if (!rst_n) begin
          load_det_reg[d] <= 1'b0;
        end else begin
          load_det_reg[d] <= (load_det_reg[d] || ar_cmd_err[d] || (ld_rsp_det && (unpack_rsp_ctx == DET_ID)) ||
              (ld_skip_answer && (ld_skip_ctx_reg == DET_ID)) || (st_skip_answer && (st_skip_ctx_reg == DET_ID)) ||
              skip_bad) && !ctx_drop[d];
        end
      end

      assign st_res_err[d] = store_res_err[d] || load_det_reg[d];
    end
  endgenerate

  // CONTEXT STATUS
  // Loads are counted from acceptance to the cycle before ld_rsp, so the busy
  // bit falls in the cycle the response is given. A dropped request counts
  // until its answer as well.
  reg  [   2:0] load_count_reg[0:NC-1];
  wire          head_valid;
  wire [CW-1:0] head_ctx;
  genvar c;

  // Loads are served in the order they were taken, so the unpacker's load, or
  // else the head of the load queue, is the oldest one. A descriptor read or
  // completion write in the DMA counts as another context's transfer.
  assign head_valid = !load_ready || load_valid;
  assign head_ctx   = load_ready ? load_ctx : ld_done_ctx;

  // QUIET LIMIT
  // A wait behind another transfer pauses a context's watchdog until its side
  // of the bus has held a transfer for the quiet limit with no handshake and no
  // new AR or AW. The count restarts at every new AR or AW, because a legal
  // burst ends within wd_allow cycles of its AR or AW valid, and stays at zero
  // while the side holds no transfer, so an idle spell is never counted. The
  // limit is at least OZP_QUIET_MIN because staging a 64-word result before its
  // first AW can outlast a small wd_allow.
  reg  [31:0] quiet_limit_reg;
  reg  [31:0] rd_quiet_reg;
  reg  [31:0] wr_quiet_reg;
  reg         ar_wait_reg;  // AR held by the memory
  reg         aw_wait_reg;  // AW held by the memory
  wire        rd_pending;   // descriptor read or load in the DMA
  wire        wr_pending;   // completion write or store in the DMA
  wire        rd_step;      // new AR or any read handshake
  wire        wr_step;      // new AW or any write handshake
  wire        rd_live;
  wire        wr_live;

  assign rd_pending = desc_busy || head_valid;
  assign wr_pending = cpl_busy || store_busy;
  assign rd_step = (m_axi_arvalid && (m_axi_arready || !ar_wait_reg)) || (m_axi_rvalid && m_axi_rready);
  assign wr_step = (m_axi_awvalid && (m_axi_awready || !aw_wait_reg)) || (m_axi_wvalid && m_axi_wready) ||
      (m_axi_bvalid && m_axi_bready);

  always @(posedge clk) begin
    if (!rst_n) begin
      quiet_limit_reg <= `OZP_QUIET_MIN;
      ar_wait_reg     <= 1'b0;
      aw_wait_reg     <= 1'b0;
      rd_quiet_reg    <= 32'd0;
      wr_quiet_reg    <= 32'd0;
    end else begin
      quiet_limit_reg <= (wd_allow > `OZP_QUIET_MIN) ? wd_allow : `OZP_QUIET_MIN;
      ar_wait_reg <= m_axi_arvalid && !m_axi_arready;
      aw_wait_reg <= m_axi_awvalid && !m_axi_awready;
      if (!rd_pending || rd_step) begin
        rd_quiet_reg <= 32'd0;
      end else if (rd_live) begin
        rd_quiet_reg <= rd_quiet_reg + 32'd1;
      end
      if (!wr_pending || wr_step) begin
        wr_quiet_reg <= 32'd0;
      end else if (wr_live) begin
        wr_quiet_reg <= wr_quiet_reg + 32'd1;
      end
    end
  end

  assign rd_live = rd_quiet_reg < quiet_limit_reg;
  assign wr_live = wr_quiet_reg < quiet_limit_reg;

  generate
    for (c = 0; c < NC; c = c + 1) begin : g_ctx
      localparam [CW-1:0] CTX_ID = c;
      wire load_inc = ld_unit_valid && ld_unit_ready && (ld_req_ctx == CTX_ID);
      wire load_dec = ld_done && (ld_done_ctx == CTX_ID);

      always @(posedge clk) begin
        if (!rst_n) begin
          load_count_reg[c] <= 3'd0;
        end else begin
          load_count_reg[c] <= load_count_reg[c] + {2'd0, load_inc} - {2'd0, load_dec};
        end
      end

      assign ctx_busy[c] = (load_count_reg[c] != 3'd0) || (store_busy && (store_ctx == CTX_ID)) ||
          (ld_skip_reg && unpack_rsp_valid && (ld_skip_ctx_reg == CTX_ID)) ||
          (st_skip_reg && store_rsp_valid && (st_skip_ctx_reg == CTX_ID));
      assign ld_other[c] = rd_live && (desc_busy || (head_valid && (head_ctx != CTX_ID)));
      assign st_other[c] = wr_live && (cpl_busy || (store_busy && (store_ctx != CTX_ID)));

      // An AR and an AW of one context in the same cycle give two pulses, the
      // second one in a later cycle without a burst. A store has at most five
      // AWs, so three bits cannot overflow.
      reg  [2:0] burst_extra_reg;
      wire       burst_any = ar_burst[c] || aw_burst[c];
      wire       burst_both = ar_burst[c] && aw_burst[c];
      wire       burst_late = !burst_any && (burst_extra_reg != 3'd0);

      always @(posedge clk) begin
        if (!rst_n) begin
          burst_extra_reg <= 3'd0;
        end else begin
          burst_extra_reg <= burst_extra_reg + {2'd0, burst_both} - {2'd0, burst_late};
        end
      end

      assign ctx_burst[c] = burst_any || burst_late;
    end
  endgenerate

  assign dma_idle = (ctx_busy == {NC{1'b0}}) && !store_busy && !desc_busy && !cpl_busy;

endmodule
