// AXI4-Lite register file with the global, counter, interrupt and ring registers.
`include "ozp_defs.vh"

module ozp_regs #(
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

    // GLOBAL CONTROL
    output wire        cfg_enable,
    output wire [31:0] cfg_wd_allow,

    // RING CONTROL
    output wire [`OZP_NUM_RING*`OZP_AXI_AW-1:0] ring_sq_base,
    output wire [`OZP_NUM_RING*`OZP_AXI_AW-1:0] ring_cq_base,
    output wire [`OZP_NUM_RING*`OZP_LOG2_W-1:0] ring_sq_log2,
    output wire [`OZP_NUM_RING*`OZP_LOG2_W-1:0] ring_cq_log2,
    output wire [            `OZP_NUM_RING-1:0] ring_enable,
    output wire [            `OZP_NUM_RING-1:0] ring_prio,
    output wire [ `OZP_NUM_RING*`OZP_PTR_W-1:0] ring_sq_tail,
    output wire [ `OZP_NUM_RING*`OZP_PTR_W-1:0] ring_cq_head,
    output wire [            `OZP_NUM_RING-1:0] ring_abort,
    output wire [            `OZP_NUM_RING-1:0] ring_reset,

    // RING STATUS
    input wire [`OZP_NUM_RING*`OZP_PTR_W-1:0] ring_sq_head,
    input wire [`OZP_NUM_RING*`OZP_PTR_W-1:0] ring_cq_tail,
    input wire [           `OZP_NUM_RING-1:0] ring_busy,
    input wire [           `OZP_NUM_RING-1:0] ring_halted,
    input wire [           `OZP_NUM_RING-1:0] ring_reset_done,
    input wire [           `OZP_NUM_RING-1:0] ring_disable,

    // EVENTS
    input wire [`OZP_NUM_RING-1:0] ev_comp,
    input wire [`OZP_NUM_RING-1:0] ev_err,
    input wire                     ev_fault,
    input wire [              2:0] ev_ecc_cor,
    input wire [              2:0] ev_ecc_unc,
    input wire [              2:0] ev_residue,
    input wire [              2:0] ev_range,
    input wire [              2:0] ev_verify,
    input wire [              2:0] ev_wdog,
    input wire [              2:0] ev_retry,
    input wire [             63:0] busy_count,
    input wire                     sts_idle,
    input wire                     sts_init_done,

    // INTERRUPT
    output wire irq
);

  localparam NR = `OZP_NUM_RING;
  localparam PW = `OZP_PTR_W;
  localparam LW = `OZP_LOG2_W;
  localparam AW = `OZP_AXI_AW;
  localparam DW = `OZP_AXIL_DW;
  localparam RING_WORDS = 16;  // word slots per ring page
  localparam RING_USED = 12;
  localparam NUM_INT = 2 * NR + 1;
  localparam [LW-1:0] LOG2_MIN = 4'd1;
  localparam [LW-1:0] LOG2_MAX = 4'd12;
  localparam [1:0] RESP_OKAY = 2'b00;
  localparam [7:0] CFG_RINGS = `OZP_NUM_RING;
  localparam [7:0] CFG_CONTEXTS = `OZP_NUM_CTX;
  localparam [7:0] CFG_PE = NUM_PE[7:0];
  localparam [7:0] RELEASE_MAJOR = 8'd1;
  localparam [7:0] RELEASE_MINOR = 8'd0;
  localparam [3:0] VERSION_RINGS = `OZP_NUM_RING;
  localparam [3:0] VERSION_CONTEXTS = `OZP_NUM_CTX;

  // Global register word index, offset bits 6:2
  localparam [4:0] G_ID = 5'h00;
  localparam [4:0] G_CONFIG = 5'h01;
  localparam [4:0] G_CTRL = 5'h02;
  localparam [4:0] G_STATUS = 5'h03;
  localparam [4:0] G_INT_STATUS = 5'h04;
  localparam [4:0] G_INT_ENABLE = 5'h05;
  localparam [4:0] G_WD_ALLOW = 5'h06;
  localparam [4:0] G_VERSION = 5'h07;
  localparam [4:0] G_CYCLE_LO = 5'h08;
  localparam [4:0] G_CYCLE_HI = 5'h09;
  localparam [4:0] G_BUSY_LO = 5'h0a;
  localparam [4:0] G_BUSY_HI = 5'h0b;
  localparam [4:0] G_CNT_ECC_COR = 5'h0c;
  localparam [4:0] G_CNT_ECC_UNC = 5'h0d;
  localparam [4:0] G_CNT_RESIDUE = 5'h0e;
  localparam [4:0] G_CNT_RANGE = 5'h0f;
  localparam [4:0] G_CNT_VERIFY = 5'h10;
  localparam [4:0] G_CNT_WDOG = 5'h11;
  localparam [4:0] G_CNT_RETRY = 5'h12;

  // Ring register word index, offset bits 5:2
  localparam [3:0] R_SQ_BASE_LO = 4'h0;
  localparam [3:0] R_SQ_BASE_HI = 4'h1;
  localparam [3:0] R_CQ_BASE_LO = 4'h2;
  localparam [3:0] R_CQ_BASE_HI = 4'h3;
  localparam [3:0] R_SIZE = 4'h4;
  localparam [3:0] R_CTRL = 4'h5;
  localparam [3:0] R_CMD = 4'h6;
  localparam [3:0] R_STATUS = 4'h7;
  localparam [3:0] R_SQ_TAIL = 4'h8;
  localparam [3:0] R_SQ_HEAD = 4'h9;
  localparam [3:0] R_CQ_HEAD = 4'ha;
  localparam [3:0] R_CQ_TAIL = 4'hb;

  // Interrupt status fields
  localparam INT_FAULT = 2 * NR;

  // The protection attributes are ignored, as no register is privileged, and
  // the byte lanes of an address are ignored, as registers are whole words.
  wire unused_inputs = &{1'b0, s_axil_awprot, s_axil_arprot, s_axil_awaddr[1:0], s_axil_araddr[1:0]};

  // Ring pointer mask of 2^log2 entries
  function automatic [PW-1:0] ptr_mask;
    input [LW-1:0] log2;
    integer k;
    begin
      for (k = 0; k < PW; k = k + 1) begin
        ptr_mask[k] = (k < log2);
      end
    end
  endfunction

  function automatic [LW-1:0] clamp_log2;
    input [LW-1:0] value;
    begin
      if (value < LOG2_MIN) begin
        clamp_log2 = LOG2_MIN;
      end else if (value > LOG2_MAX) begin
        clamp_log2 = LOG2_MAX;
      end else begin
        clamp_log2 = value;
      end
    end
  endfunction

  function automatic [31:0] sat_add;
    input [31:0] count;
    input [2:0] increment;
    reg [32:0] sum;
    begin
      sum     = {1'b0, count} + {30'd0, increment};
      sat_add = sum[32] ? 32'hffff_ffff : sum[31:0];
    end
  endfunction

  // WRITE CHANNELS
  reg           aw_full_reg;
  reg  [  11:2] aw_addr_reg;
  reg           w_full_reg;
  reg  [DW-1:0] w_data_reg;
  reg  [   3:0] w_strb_reg;
  reg           bvalid_reg;
  wire          aw_take;
  wire          w_take;
  wire          wr_commit;
  wire [DW-1:0] wr_mask;
  wire [DW-1:0] wr_data;

  assign s_axil_awready = rst_n & ~aw_full_reg;
  assign s_axil_wready = rst_n & ~w_full_reg;
  // Response valids and irq are gated so that they are low from the first
  // cycle of reset, before the flops have seen a reset edge.
  assign s_axil_bvalid = rst_n & bvalid_reg;
  assign s_axil_bresp = RESP_OKAY;

  assign aw_take = s_axil_awvalid & s_axil_awready;
  assign w_take = s_axil_wvalid & s_axil_wready;
  assign wr_commit = aw_full_reg & w_full_reg & ~bvalid_reg;
  assign wr_mask = {{8{w_strb_reg[3]}}, {8{w_strb_reg[2]}}, {8{w_strb_reg[1]}}, {8{w_strb_reg[0]}}};
  assign wr_data = w_data_reg & wr_mask;

  always @(posedge clk) begin
    if (!rst_n) begin
      aw_full_reg <= 1'b0;
      w_full_reg  <= 1'b0;
      bvalid_reg  <= 1'b0;
    end else begin
      if (aw_take) begin
        aw_full_reg <= 1'b1;
      end else if (wr_commit) begin
        aw_full_reg <= 1'b0;
      end

      if (w_take) begin
        w_full_reg <= 1'b1;
      end else if (wr_commit) begin
        w_full_reg <= 1'b0;
      end

      if (wr_commit) begin
        bvalid_reg <= 1'b1;
      end else if (s_axil_bready) begin
        bvalid_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (aw_take) begin
      aw_addr_reg <= s_axil_awaddr[11:2];
    end
    if (w_take) begin
      w_data_reg <= s_axil_wdata;
      w_strb_reg <= s_axil_wstrb;
    end
  end

  // WRITE DECODE
  wire       wr_global;
  wire [4:0] wr_global_index;
  wire       wr_ring_page;
  wire [2:0] wr_ring;
  wire [3:0] wr_ring_index;

  assign wr_global = wr_commit & (aw_addr_reg[11:7] == 5'd0);
  assign wr_global_index = aw_addr_reg[6:2];
  assign wr_ring_page    = wr_commit & (aw_addr_reg[11:10] == 2'b00) & (aw_addr_reg[9] ^ aw_addr_reg[8]);
  assign wr_ring = {aw_addr_reg[9], aw_addr_reg[7:6]};
  assign wr_ring_index = aw_addr_reg[5:2];

  // GLOBAL REGISTERS
  reg                ctrl_enable_reg;
  reg  [NUM_INT-1:0] int_status_reg;
  reg                fault_ie_reg;
  reg  [       31:0] wd_allow_reg;
  reg  [       63:0] cycle_reg;
  reg  [       31:0] cycle_hi_reg;  // latched by a CYCLE_LO read
  reg  [       31:0] busy_hi_reg;  // latched by a BUSY_LO read
  reg  [       31:0] cnt_ecc_cor_reg;
  reg  [       31:0] cnt_ecc_unc_reg;
  reg  [       31:0] cnt_residue_reg;
  reg  [       31:0] cnt_range_reg;
  reg  [       31:0] cnt_verify_reg;
  reg  [       31:0] cnt_wdog_reg;
  reg  [       31:0] cnt_retry_reg;
  reg  [NUM_INT-1:0] int_status_next;
  wire [NUM_INT-1:0] int_events;
  wire [NUM_INT-1:0] int_enable;
  wire [     NR-1:0] ring_ie;

  assign int_events   = {ev_fault, ev_err, ev_comp};
  assign int_enable   = {fault_ie_reg, ring_ie, ring_ie};
  assign irq          = rst_n & (|(int_status_reg & int_enable));

  assign cfg_enable   = ctrl_enable_reg;
  assign cfg_wd_allow = wd_allow_reg;

  // A new event wins over a W1C of the same bit in the same cycle.
  always @(*) begin
    int_status_next = int_status_reg;
    if (wr_global && (wr_global_index == G_INT_STATUS)) begin
      int_status_next = int_status_next & ~wr_data[NUM_INT-1:0];
    end
    int_status_next = int_status_next | int_events;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      ctrl_enable_reg <= 1'b0;
      int_status_reg  <= {NUM_INT{1'b0}};
      fault_ie_reg    <= 1'b0;
      wd_allow_reg    <= `OZP_WD_ALLOW_RST;
    end else begin
      int_status_reg <= int_status_next;
      if (wr_global && (wr_global_index == G_CTRL) && w_strb_reg[0]) begin
        ctrl_enable_reg <= w_data_reg[0];
      end
      if (wr_global && (wr_global_index == G_INT_ENABLE) && w_strb_reg[2]) begin
        fault_ie_reg <= w_data_reg[INT_FAULT];
      end
      if (wr_global && (wr_global_index == G_WD_ALLOW)) begin
        wd_allow_reg <= (wd_allow_reg & ~wr_mask) | wr_data;
      end
    end
  end

  // COUNTERS
  always @(posedge clk) begin
    if (!rst_n) begin
      cycle_reg       <= 64'd0;
      cnt_ecc_cor_reg <= 32'd0;
      cnt_ecc_unc_reg <= 32'd0;
      cnt_residue_reg <= 32'd0;
      cnt_range_reg   <= 32'd0;
      cnt_verify_reg  <= 32'd0;
      cnt_wdog_reg    <= 32'd0;
      cnt_retry_reg   <= 32'd0;
    end else begin
      cycle_reg       <= cycle_reg + 64'd1;
      cnt_ecc_cor_reg <= sat_add(cnt_ecc_cor_reg, ev_ecc_cor);
      cnt_ecc_unc_reg <= sat_add(cnt_ecc_unc_reg, ev_ecc_unc);
      cnt_residue_reg <= sat_add(cnt_residue_reg, ev_residue);
      cnt_range_reg   <= sat_add(cnt_range_reg, ev_range);
      cnt_verify_reg  <= sat_add(cnt_verify_reg, ev_verify);
      cnt_wdog_reg    <= sat_add(cnt_wdog_reg, ev_wdog);
      cnt_retry_reg   <= sat_add(cnt_retry_reg, ev_retry);
    end
  end

  // RING REGISTERS
  wire [DW-1:0] ring_word[0:NR*RING_WORDS-1];

  genvar r;
  genvar w;
  generate
    for (r = 0; r < NR; r = r + 1) begin : g_ring
      reg  [AW-1:7] sq_base_reg;
      reg  [AW-1:4] cq_base_reg;
      reg  [LW-1:0] sq_log2_reg;
      reg  [LW-1:0] cq_log2_reg;
      reg           enable_reg;
      reg           high_reg;
      reg           ie_reg;
      reg  [PW-1:0] sq_tail_reg;
      reg  [PW-1:0] cq_head_reg;
      reg           reset_done_reg;
      reg           abort_reg;
      reg           reset_reg;
      wire          selected;
      wire          setup_open;
      wire [DW-1:0] sq_base_lo;
      wire [DW-1:0] sq_base_hi;
      wire [DW-1:0] cq_base_lo;
      wire [DW-1:0] cq_base_hi;
      wire [DW-1:0] size_word;
      wire [  31:7] merge_sq_lo;
      wire [  31:4] merge_cq_lo;
      wire [PW-1:0] merge_sq_tail;
      wire [PW-1:0] merge_cq_head;
      wire [PW-1:0] sq_head;
      wire [PW-1:0] cq_tail;

      assign selected   = wr_ring_page & (wr_ring == r);
      assign setup_open = ~enable_reg & ~ring_busy[r];
      assign sq_head    = ring_sq_head[r*PW+:PW];
      assign cq_tail    = ring_cq_tail[r*PW+:PW];

      // Byte merges
      assign sq_base_lo   = {sq_base_reg[31:7], 7'd0};
      assign sq_base_hi   = sq_base_reg[63:32];
      assign cq_base_lo   = {cq_base_reg[31:4], 4'd0};
      assign cq_base_hi   = cq_base_reg[63:32];
      assign size_word    = {20'd0, cq_log2_reg, 4'd0, sq_log2_reg};
      assign merge_sq_lo   = (sq_base_reg[31:7] & ~wr_mask[31:7]) | wr_data[31:7];
      assign merge_cq_lo   = (cq_base_reg[31:4] & ~wr_mask[31:4]) | wr_data[31:4];
      assign merge_sq_tail = (sq_tail_reg & ~wr_mask[PW-1:0]) | wr_data[PW-1:0];
      assign merge_cq_head = (cq_head_reg & ~wr_mask[PW-1:0]) | wr_data[PW-1:0];

      // Setup registers
      always @(posedge clk) begin
        if (!rst_n) begin
          sq_base_reg <= {(AW - 7) {1'b0}};
          cq_base_reg <= {(AW - 4) {1'b0}};
          sq_log2_reg <= LOG2_MIN;
          cq_log2_reg <= LOG2_MIN;
        end else if (selected && setup_open) begin
          case (wr_ring_index)
            R_SQ_BASE_LO: sq_base_reg[31:7] <= merge_sq_lo;
            R_SQ_BASE_HI: sq_base_reg[63:32] <= (sq_base_hi & ~wr_mask) | wr_data;
            R_CQ_BASE_LO: cq_base_reg[31:4] <= merge_cq_lo;
            R_CQ_BASE_HI: cq_base_reg[63:32] <= (cq_base_hi & ~wr_mask) | wr_data;
            R_SIZE: begin
              if (w_strb_reg[0]) begin
                sq_log2_reg <= clamp_log2(w_data_reg[3:0]);
              end
              if (w_strb_reg[1]) begin
                cq_log2_reg <= clamp_log2(w_data_reg[11:8]);
              end
            end
            default: begin
            end
          endcase
        end
      end

      // Control, pointers and commands
      always @(posedge clk) begin
        if (!rst_n) begin
          enable_reg     <= 1'b0;
          high_reg       <= 1'b0;
          ie_reg         <= 1'b0;
          sq_tail_reg    <= {PW{1'b0}};
          cq_head_reg    <= {PW{1'b0}};
          reset_done_reg <= 1'b0;
          abort_reg      <= 1'b0;
          reset_reg      <= 1'b0;
        end else begin
          abort_reg <= 1'b0;
          reset_reg <= 1'b0;

          if (selected && (wr_ring_index == R_CTRL) && w_strb_reg[0]) begin
            enable_reg <= w_data_reg[0];
            high_reg   <= w_data_reg[1];
            ie_reg     <= w_data_reg[2];
          end
          if (ring_disable[r]) begin
            enable_reg <= 1'b0;
          end

          if (selected && (wr_ring_index == R_CMD)) begin
            reset_done_reg <= 1'b0;
            abort_reg      <= w_strb_reg[0] & w_data_reg[0];
            reset_reg      <= w_strb_reg[0] & w_data_reg[1];
          end
          if (ring_reset_done[r]) begin
            reset_done_reg <= 1'b1;
          end

          // A ring reset that completes in the same cycle as a pointer write wins.
          if (ring_reset_done[r]) begin
            sq_tail_reg <= {PW{1'b0}};
            cq_head_reg <= {PW{1'b0}};
          end else if (selected) begin
            if (wr_ring_index == R_SQ_TAIL) begin
              sq_tail_reg <= merge_sq_tail & ptr_mask(sq_log2_reg);
            end
            if (wr_ring_index == R_CQ_HEAD) begin
              cq_head_reg <= merge_cq_head & ptr_mask(cq_log2_reg);
            end
          end
        end
      end

      // Outputs
      assign ring_sq_base[r*AW+:AW] = {sq_base_reg, 7'd0};
      assign ring_cq_base[r*AW+:AW] = {cq_base_reg, 4'd0};
      assign ring_sq_log2[r*LW+:LW] = sq_log2_reg;
      assign ring_cq_log2[r*LW+:LW] = cq_log2_reg;
      assign ring_enable[r] = enable_reg;
      assign ring_prio[r] = high_reg;
      assign ring_ie[r] = ie_reg;
      assign ring_sq_tail[r*PW+:PW] = sq_tail_reg;
      assign ring_cq_head[r*PW+:PW] = cq_head_reg;
      assign ring_abort[r] = abort_reg;
      assign ring_reset[r] = reset_reg;

      // Read words
      assign ring_word[r*RING_WORDS+R_SQ_BASE_LO] = sq_base_lo;
      assign ring_word[r*RING_WORDS+R_SQ_BASE_HI] = sq_base_hi;
      assign ring_word[r*RING_WORDS+R_CQ_BASE_LO] = cq_base_lo;
      assign ring_word[r*RING_WORDS+R_CQ_BASE_HI] = cq_base_hi;
      assign ring_word[r*RING_WORDS+R_SIZE] = size_word;
      assign ring_word[r*RING_WORDS+R_CTRL] = {29'd0, ie_reg, high_reg, enable_reg};
      assign ring_word[r*RING_WORDS+R_CMD] = {DW{1'b0}};
      assign ring_word[r*RING_WORDS+R_STATUS] = {
        29'd0, reset_done_reg, ring_halted[r], ring_busy[r]
      };
      assign ring_word[r*RING_WORDS+R_SQ_TAIL] = {20'd0, sq_tail_reg};
      assign ring_word[r*RING_WORDS+R_SQ_HEAD] = {20'd0, sq_head};
      assign ring_word[r*RING_WORDS+R_CQ_HEAD] = {20'd0, cq_head_reg};
      assign ring_word[r*RING_WORDS+R_CQ_TAIL] = {20'd0, cq_tail};
      for (w = RING_USED; w < RING_WORDS; w = w + 1) begin : g_spare
        assign ring_word[r*RING_WORDS+w] = {DW{1'b0}};
      end
    end
  endgenerate

  // READ PIPELINE
  // Stage 1 selects the ring and the global word, stage 2 the ring word, so
  // no cycle muxes across the whole map.
  reg              rd_addr_valid_reg;
  reg     [  11:2] rd_addr_reg;
  reg              rd_sel_valid_reg;
  reg              rd_is_global_reg;
  reg              rd_is_ring_reg;
  reg     [   3:0] rd_ring_index_reg;
  reg     [DW-1:0] rd_global_reg;
  reg     [DW-1:0] rd_ring_reg       [0:RING_WORDS-1];
  reg              rvalid_reg;
  reg     [DW-1:0] rdata_reg;
  reg     [DW-1:0] global_word;
  wire             ar_take;
  wire             rd_global;
  wire             rd_ring_page;
  wire    [   2:0] rd_ring;
  wire    [   4:0] rd_global_index;
  integer          k;

  assign s_axil_arready  = rst_n & ~rd_addr_valid_reg & ~rd_sel_valid_reg & ~rvalid_reg;
  assign s_axil_rvalid   = rst_n & rvalid_reg;
  assign s_axil_rdata    = rdata_reg;
  assign s_axil_rresp    = RESP_OKAY;

  assign ar_take         = s_axil_arvalid & s_axil_arready;
  assign rd_global       = (rd_addr_reg[11:7] == 5'd0);
  assign rd_global_index = rd_addr_reg[6:2];
  assign rd_ring_page    = (rd_addr_reg[11:10] == 2'b00) & (rd_addr_reg[9] ^ rd_addr_reg[8]);
  assign rd_ring         = {rd_addr_reg[9], rd_addr_reg[7:6]};

  always @(*) begin
    case (rd_global_index)
      G_ID:          global_word = `OZP_ID_VALUE;
      G_CONFIG:      global_word = {8'd0, CFG_PE, CFG_CONTEXTS, CFG_RINGS};
      G_CTRL:        global_word = {31'd0, ctrl_enable_reg};
      G_STATUS:      global_word = {30'd0, sts_init_done, sts_idle};
      G_INT_STATUS:  global_word = {{(DW - NUM_INT) {1'b0}}, int_status_reg};
      G_INT_ENABLE:  global_word = {{(DW - NUM_INT) {1'b0}}, fault_ie_reg, {(NUM_INT - 1) {1'b0}}};
      G_WD_ALLOW:    global_word = wd_allow_reg;
      G_VERSION:     global_word = {RELEASE_MAJOR, RELEASE_MINOR, VERSION_RINGS, VERSION_CONTEXTS, CFG_PE};
      G_CYCLE_LO:    global_word = cycle_reg[31:0];
      G_CYCLE_HI:    global_word = cycle_hi_reg;
      G_BUSY_LO:     global_word = busy_count[31:0];
      G_BUSY_HI:     global_word = busy_hi_reg;
      G_CNT_ECC_COR: global_word = cnt_ecc_cor_reg;
      G_CNT_ECC_UNC: global_word = cnt_ecc_unc_reg;
      G_CNT_RESIDUE: global_word = cnt_residue_reg;
      G_CNT_RANGE:   global_word = cnt_range_reg;
      G_CNT_VERIFY:  global_word = cnt_verify_reg;
      G_CNT_WDOG:    global_word = cnt_wdog_reg;
      G_CNT_RETRY:   global_word = cnt_retry_reg;
      default:       global_word = {DW{1'b0}};
    endcase
  end

  // Pipeline control
  always @(posedge clk) begin
    if (!rst_n) begin
      rd_addr_valid_reg <= 1'b0;
      rd_sel_valid_reg  <= 1'b0;
      rvalid_reg        <= 1'b0;
      cycle_hi_reg      <= 32'd0;
      busy_hi_reg       <= 32'd0;
    end else begin
      rd_addr_valid_reg <= ar_take;
      rd_sel_valid_reg  <= rd_addr_valid_reg;
      if (rd_sel_valid_reg) begin
        rvalid_reg <= 1'b1;
      end else if (s_axil_rready) begin
        rvalid_reg <= 1'b0;
      end

      if (rd_addr_valid_reg && rd_global && (rd_global_index == G_CYCLE_LO)) begin
        cycle_hi_reg <= cycle_reg[63:32];
      end
      if (rd_addr_valid_reg && rd_global && (rd_global_index == G_BUSY_LO)) begin
        busy_hi_reg <= busy_count[63:32];
      end
    end
  end

  // Read data
  always @(posedge clk) begin
    if (ar_take) begin
      rd_addr_reg <= s_axil_araddr[11:2];
    end

    if (rd_addr_valid_reg) begin
      rd_is_global_reg  <= rd_global;
      rd_is_ring_reg    <= rd_ring_page;
      rd_ring_index_reg <= rd_addr_reg[5:2];
      rd_global_reg     <= global_word;
      for (k = 0; k < RING_WORDS; k = k + 1) begin
        rd_ring_reg[k] <= ring_word[rd_ring*RING_WORDS+k];
      end
    end

    if (rd_sel_valid_reg) begin
      if (rd_is_global_reg) begin
        rdata_reg <= rd_global_reg;
      end else if (rd_is_ring_reg) begin
        rdata_reg <= rd_ring_reg[rd_ring_index_reg];
      end else begin
        rdata_reg <= {DW{1'b0}};
      end
    end
  end

endmodule
