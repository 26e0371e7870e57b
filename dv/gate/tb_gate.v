`timescale 1ns / 1ps

module tb_gate;

`include "gate_jobs.vh"

  localparam HALF_PERIOD = 5;
  localparam RESET_CYCLES = 16;
  localparam CYCLE_LIMIT = 2000000;
  localparam POLL_GAP = 200;
  localparam PROGRESS_GAP = 1000;
  localparam QUEUE_DEPTH = 64;

  // REGISTER OFFSETS
  localparam [11:0] R_ID = 12'h000;
  localparam [11:0] R_CTRL = 12'h008;
  localparam [11:0] RR_SQ_BASE_LO = 12'h100;
  localparam [11:0] RR_SQ_BASE_HI = 12'h104;
  localparam [11:0] RR_CQ_BASE_LO = 12'h108;
  localparam [11:0] RR_CQ_BASE_HI = 12'h10c;
  localparam [11:0] RR_SIZE = 12'h110;
  localparam [11:0] RR_CTRL = 12'h114;
  localparam [11:0] RR_SQ_TAIL = 12'h120;
  localparam [11:0] RR_CQ_TAIL = 12'h12c;

  reg          clk;
  reg          rst_n;
  reg   [63:0] cycle;
  reg          in_reset;
  integer      errors;

  // REGISTER PORT
  reg          s_axil_awvalid;
  reg   [11:0] s_axil_awaddr;
  reg          s_axil_wvalid;
  reg   [31:0] s_axil_wdata;
  reg          s_axil_bready;
  reg          s_axil_arvalid;
  reg   [11:0] s_axil_araddr;
  reg          s_axil_rready;
  wire         s_axil_awready;
  wire         s_axil_wready;
  wire         s_axil_bvalid;
  wire  [ 1:0] s_axil_bresp;
  wire         s_axil_arready;
  wire         s_axil_rvalid;
  wire  [31:0] s_axil_rdata;
  wire  [ 1:0] s_axil_rresp;

  // MEMORY PORT
  wire         m_axi_awvalid;
  reg          m_axi_awready;
  wire  [ 3:0] m_axi_awid;
  wire  [63:0] m_axi_awaddr;
  wire  [ 7:0] m_axi_awlen;
  wire  [ 2:0] m_axi_awsize;
  wire  [ 1:0] m_axi_awburst;
  wire         m_axi_awlock;
  wire  [ 3:0] m_axi_awcache;
  wire  [ 2:0] m_axi_awprot;
  wire  [ 3:0] m_axi_awqos;
  wire         m_axi_wvalid;
  reg          m_axi_wready;
  wire [127:0] m_axi_wdata;
  wire  [15:0] m_axi_wstrb;
  wire         m_axi_wlast;
  reg          m_axi_bvalid;
  wire         m_axi_bready;
  reg   [ 3:0] m_axi_bid;
  wire         m_axi_arvalid;
  reg          m_axi_arready;
  wire  [ 3:0] m_axi_arid;
  wire  [63:0] m_axi_araddr;
  wire  [ 7:0] m_axi_arlen;
  wire  [ 2:0] m_axi_arsize;
  wire  [ 1:0] m_axi_arburst;
  wire         m_axi_arlock;
  wire  [ 3:0] m_axi_arcache;
  wire  [ 2:0] m_axi_arprot;
  wire  [ 3:0] m_axi_arqos;
  reg          m_axi_rvalid;
  wire         m_axi_rready;
  reg   [ 3:0] m_axi_rid;
  reg  [127:0] m_axi_rdata;
  reg          m_axi_rlast;
  wire         irq;

  ozp_pka dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_awprot (3'd0),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (4'hf),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_arprot (3'd0),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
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
      .m_axi_bresp   (2'd0),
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
      .m_axi_rresp   (2'd0),
      .m_axi_rlast   (m_axi_rlast),
      .irq           (irq)
  );

  // SAMPLED OUTPUTS
  // The cell models update flops in the same time step as the clock edge, so
  // the testbench reads every output at the falling edge before it acts.
  reg          awready_s;
  reg          wready_s;
  reg          bvalid_s;
  reg   [ 1:0] bresp_s;
  reg          arready_s;
  reg          rvalid_s;
  reg   [31:0] rdata_s;
  reg   [ 1:0] rresp_s;
  reg          m_awvalid_s;
  reg   [ 3:0] m_awid_s;
  reg   [63:0] m_awaddr_s;
  reg   [ 7:0] m_awlen_s;
  reg   [ 2:0] m_awsize_s;
  reg   [ 1:0] m_awburst_s;
  reg          m_wvalid_s;
  reg  [127:0] m_wdata_s;
  reg   [15:0] m_wstrb_s;
  reg          m_wlast_s;
  reg          m_bready_s;
  reg          m_arvalid_s;
  reg   [ 3:0] m_arid_s;
  reg   [63:0] m_araddr_s;
  reg   [ 7:0] m_arlen_s;
  reg   [ 2:0] m_arsize_s;
  reg   [ 1:0] m_arburst_s;
  reg          m_rready_s;
  reg          irq_s;

  wire  [10:0] control = {
    s_axil_awready,
    s_axil_wready,
    s_axil_bvalid,
    s_axil_arready,
    s_axil_rvalid,
    m_axi_awvalid,
    m_axi_wvalid,
    m_axi_bready,
    m_axi_arvalid,
    m_axi_rready,
    irq
  };
  reg          control_unknown;

  always @(negedge clk) begin
    awready_s   <= s_axil_awready;
    wready_s    <= s_axil_wready;
    bvalid_s    <= s_axil_bvalid;
    bresp_s     <= s_axil_bresp;
    arready_s   <= s_axil_arready;
    rvalid_s    <= s_axil_rvalid;
    rdata_s     <= s_axil_rdata;
    rresp_s     <= s_axil_rresp;
    m_awvalid_s <= m_axi_awvalid;
    m_awid_s    <= m_axi_awid;
    m_awaddr_s  <= m_axi_awaddr;
    m_awlen_s   <= m_axi_awlen;
    m_awsize_s  <= m_axi_awsize;
    m_awburst_s <= m_axi_awburst;
    m_wvalid_s  <= m_axi_wvalid;
    m_wdata_s   <= m_axi_wdata;
    m_wstrb_s   <= m_axi_wstrb;
    m_wlast_s   <= m_axi_wlast;
    m_bready_s  <= m_axi_bready;
    m_arvalid_s <= m_axi_arvalid;
    m_arid_s    <= m_axi_arid;
    m_araddr_s  <= m_axi_araddr;
    m_arlen_s   <= m_axi_arlen;
    m_arsize_s  <= m_axi_arsize;
    m_arburst_s <= m_axi_arburst;
    m_rready_s  <= m_axi_rready;
    irq_s       <= irq;
  end

  // RESET FROM X
  // Every control output must be known from the first falling edge after
  // rst_n rises, to the end of the run.
  always @(negedge clk) begin
    if (!in_reset && ^control === 1'bx && !control_unknown) begin
      control_unknown <= 1'b1;
      errors = errors + 1;
      $display("ERROR: cycle %0d: control output unknown after reset (awready wready bvalid arready rvalid %b, awvalid wvalid bready arvalid rready %b, irq %b)",
               cycle, control[10:6], control[5:1], control[0]);
    end
  end

  // CLOCK AND WATCHDOG
  initial clk = 1'b0;
  always #HALF_PERIOD clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle % PROGRESS_GAP == 0 && cycle != 0) begin
      $display("cycle %0d", cycle);
      $fflush;
    end
    if (cycle == CYCLE_LIMIT) begin
      $display("ERROR: cycle watchdog, %0d cycles", CYCLE_LIMIT);
      $display("gate: FAILED");
      $finish;
    end
  end

  // MEMORY
  reg [127:0] memory[0:MEM_WORDS-1];
  reg [127:0] expect_words[0:MEM_WORDS-1];
  reg [127:0] compare_words[0:MEM_WORDS-1];

  function in_window;
    input [63:0] addr;
    input [7:0] len;
    begin
      in_window = addr[63:4] + len < MEM_WORDS && addr[3:0] == 4'd0;
    end
  endfunction

  // Address queues, one entry per burst
  reg [63:0] aw_addr_q[0:QUEUE_DEPTH-1];
  reg [ 7:0] aw_len_q [0:QUEUE_DEPTH-1];
  reg [ 3:0] aw_id_q  [0:QUEUE_DEPTH-1];
  reg [63:0] ar_addr_q[0:QUEUE_DEPTH-1];
  reg [ 7:0] ar_len_q [0:QUEUE_DEPTH-1];
  reg [ 3:0] ar_id_q  [0:QUEUE_DEPTH-1];
  reg [ 3:0] b_id_q   [0:QUEUE_DEPTH-1];
  integer aw_head, aw_tail, ar_head, ar_tail, b_head, b_tail;
  integer w_beat, r_beat, lane;
  reg [63:0] word_index;
  reg [63:0] completions;

  always @(posedge clk) begin
    if (!rst_n) begin
      aw_head = 0;
      aw_tail = 0;
      ar_head = 0;
      ar_tail = 0;
      b_head = 0;
      b_tail = 0;
      w_beat = 0;
      r_beat = 0;
      completions <= 0;
      m_axi_awready <= 1'b0;
      m_axi_wready <= 1'b0;
      m_axi_bvalid <= 1'b0;
      m_axi_arready <= 1'b0;
      m_axi_rvalid <= 1'b0;
      m_axi_bid <= 4'd0;
      m_axi_rid <= 4'd0;
      m_axi_rdata <= 128'd0;
      m_axi_rlast <= 1'b0;
    end else begin
      // WRITE ADDRESS
      if (m_axi_awready && m_awvalid_s) begin
        if (m_awburst_s != 2'd1 || m_awsize_s != 3'd4 || !in_window(m_awaddr_s, m_awlen_s)) begin
          errors = errors + 1;
          $display("ERROR: cycle %0d: write burst at %h, length %0d, size %0d, burst %0d outside the memory model",
                   cycle, m_awaddr_s, m_awlen_s, m_awsize_s, m_awburst_s);
        end
        aw_addr_q[aw_tail%QUEUE_DEPTH] = m_awaddr_s;
        aw_len_q[aw_tail%QUEUE_DEPTH] = m_awlen_s;
        aw_id_q[aw_tail%QUEUE_DEPTH] = m_awid_s;
        aw_tail = aw_tail + 1;
      end

      // WRITE DATA
      if (m_axi_wready && m_wvalid_s) begin
        word_index = aw_addr_q[aw_head%QUEUE_DEPTH][63:4] + w_beat;
        if (word_index < MEM_WORDS) begin
          for (lane = 0; lane < 16; lane = lane + 1) begin
            if (m_wstrb_s[lane]) memory[word_index][8*lane+:8] = m_wdata_s[8*lane+:8];
          end
        end
        if (m_wlast_s != (w_beat == aw_len_q[aw_head%QUEUE_DEPTH])) begin
          errors = errors + 1;
          $display("ERROR: cycle %0d: WLAST %b on beat %0d of a %0d-beat burst", cycle, m_wlast_s, w_beat,
                   aw_len_q[aw_head%QUEUE_DEPTH] + 1);
        end
        if (m_wlast_s) begin
          if (aw_addr_q[aw_head%QUEUE_DEPTH] >= CQ_BASE && aw_addr_q[aw_head%QUEUE_DEPTH] < CQ_BASE + 16 * 16) begin
            completions <= completions + 1;
          end
          b_id_q[b_tail%QUEUE_DEPTH] = aw_id_q[aw_head%QUEUE_DEPTH];
          b_tail = b_tail + 1;
          aw_head = aw_head + 1;
          w_beat = 0;
        end else begin
          w_beat = w_beat + 1;
        end
      end

      // WRITE RESPONSE
      if (m_axi_bvalid && m_bready_s) b_head = b_head + 1;
      m_axi_bvalid <= b_head != b_tail;
      m_axi_bid <= b_id_q[b_head%QUEUE_DEPTH];

      // READ ADDRESS
      if (m_axi_arready && m_arvalid_s) begin
        if (m_arburst_s != 2'd1 || m_arsize_s != 3'd4 || !in_window(m_araddr_s, m_arlen_s)) begin
          errors = errors + 1;
          $display("ERROR: cycle %0d: read burst at %h, length %0d, size %0d, burst %0d outside the memory model",
                   cycle, m_araddr_s, m_arlen_s, m_arsize_s, m_arburst_s);
        end
        ar_addr_q[ar_tail%QUEUE_DEPTH] = m_araddr_s;
        ar_len_q[ar_tail%QUEUE_DEPTH] = m_arlen_s;
        ar_id_q[ar_tail%QUEUE_DEPTH] = m_arid_s;
        ar_tail = ar_tail + 1;
      end

      // READ DATA
      if (m_axi_rvalid && m_rready_s) begin
        if (r_beat == ar_len_q[ar_head%QUEUE_DEPTH]) begin
          ar_head = ar_head + 1;
          r_beat = 0;
        end else begin
          r_beat = r_beat + 1;
        end
      end
      m_axi_rvalid <= ar_head != ar_tail;
      m_axi_rid <= ar_id_q[ar_head%QUEUE_DEPTH];
      m_axi_rlast <= r_beat == ar_len_q[ar_head%QUEUE_DEPTH];
      word_index = ar_addr_q[ar_head%QUEUE_DEPTH][63:4] + r_beat;
      m_axi_rdata <= word_index < MEM_WORDS ? memory[word_index] : {128{1'bx}};

      // Write data waits for its address, and the queues never fill.
      m_axi_awready <= aw_tail - aw_head < QUEUE_DEPTH - 2;
      m_axi_arready <= ar_tail - ar_head < QUEUE_DEPTH - 2;
      m_axi_wready <= aw_head != aw_tail || (m_axi_awready && m_awvalid_s);
    end
  end

  // REGISTER ACCESS
  task reg_write;
    input [11:0] addr;
    input [31:0] data;
    reg address_done, data_done;
    begin
      @(posedge clk);
      s_axil_awvalid <= 1'b1;
      s_axil_awaddr  <= addr;
      s_axil_wvalid  <= 1'b1;
      s_axil_wdata   <= data;
      s_axil_bready  <= 1'b1;
      address_done = 1'b0;
      data_done = 1'b0;
      while (!(address_done && data_done)) begin
        @(posedge clk);
        if (s_axil_awvalid && awready_s) begin
          address_done = 1'b1;
          s_axil_awvalid <= 1'b0;
        end
        if (s_axil_wvalid && wready_s) begin
          data_done = 1'b1;
          s_axil_wvalid <= 1'b0;
        end
      end
      while (!bvalid_s) @(posedge clk);
      s_axil_bready <= 1'b0;
      if (bresp_s != 2'd0) begin
        errors = errors + 1;
        $display("ERROR: register write %h answered BRESP %0d", addr, bresp_s);
      end
    end
  endtask

  task reg_read;
    input [11:0] addr;
    output [31:0] data;
    begin
      @(posedge clk);
      s_axil_arvalid <= 1'b1;
      s_axil_araddr  <= addr;
      s_axil_rready  <= 1'b1;
      @(posedge clk);
      while (!arready_s) @(posedge clk);
      s_axil_arvalid <= 1'b0;
      while (!rvalid_s) @(posedge clk);
      s_axil_rready <= 1'b0;
      data = rdata_s;
      if (rresp_s != 2'd0) begin
        errors = errors + 1;
        $display("ERROR: register read %h answered RRESP %0d", addr, rresp_s);
      end
    end
  endtask

  // TEST
  reg [31:0] value;
  integer word, byte_lane, mismatches;

  initial begin
    errors = 0;
    control_unknown = 1'b0;
    cycle = 0;
    in_reset = 1'b1;
    rst_n = 1'b0;
    s_axil_awvalid = 1'b0;
    s_axil_awaddr = 12'd0;
    s_axil_wvalid = 1'b0;
    s_axil_wdata = 32'd0;
    s_axil_bready = 1'b0;
    s_axil_arvalid = 1'b0;
    s_axil_araddr = 12'd0;
    s_axil_rready = 1'b0;
    m_axi_awready = 1'b0;
    m_axi_wready = 1'b0;
    m_axi_bvalid = 1'b0;
    m_axi_bid = 4'd0;
    m_axi_arready = 1'b0;
    m_axi_rvalid = 1'b0;
    m_axi_rid = 4'd0;
    m_axi_rdata = 128'd0;
    m_axi_rlast = 1'b0;
    $readmemh("memory.hex", memory);
    $readmemh("expect.hex", expect_words);
    $readmemh("compare.hex", compare_words);

    repeat (RESET_CYCLES) @(posedge clk);
    rst_n <= 1'b1;
    @(negedge clk);
    in_reset = 1'b0;

    reg_read(R_ID, value);
    if (value !== 32'h4f5a5031) begin
      errors = errors + 1;
      $display("ERROR: ID reads %h", value);
    end

    // RING 0
    reg_write(RR_SQ_BASE_LO, SQ_BASE[31:0]);
    reg_write(RR_SQ_BASE_HI, SQ_BASE[63:32]);
    reg_write(RR_CQ_BASE_LO, CQ_BASE[31:0]);
    reg_write(RR_CQ_BASE_HI, CQ_BASE[63:32]);
    reg_write(RR_SIZE, RING_SIZE);
    reg_write(RR_CTRL, 32'h5);
    reg_write(R_CTRL, 32'h1);
    reg_write(RR_SQ_TAIL, JOB_COUNT);
    $display("cycle %0d: %0d jobs submitted", cycle, JOB_COUNT);
    $fflush;

    // COMPLETIONS
    value = 0;
    while (value != JOB_COUNT) begin
      repeat (POLL_GAP) @(posedge clk);
      reg_read(RR_CQ_TAIL, value);
    end
    $display("cycle %0d: CQ_TAIL %0d", cycle, value);
    repeat (8) @(posedge clk);
    if (completions != JOB_COUNT) begin
      errors = errors + 1;
      $display("ERROR: %0d completion writes for %0d jobs", completions, JOB_COUNT);
    end
    if (irq_s !== 1'b1) begin
      errors = errors + 1;
      $display("ERROR: irq low after the completions on a ring with interrupts enabled");
    end

    // RESULTS
    mismatches = 0;
    for (word = 0; word < MEM_WORDS; word = word + 1) begin
      for (byte_lane = 0; byte_lane < 16; byte_lane = byte_lane + 1) begin
        if (compare_words[word][8*byte_lane+:8] != 8'd0 &&
            memory[word][8*byte_lane+:8] !== expect_words[word][8*byte_lane+:8]) begin
          mismatches = mismatches + 1;
          if (mismatches <= 8) begin
            $display("ERROR: byte %h is %h, expected %h", 16 * word + byte_lane, memory[word][8*byte_lane+:8],
                     expect_words[word][8*byte_lane+:8]);
          end
        end
      end
    end
    errors = errors + mismatches;

    if (!control_unknown) begin
      $display("reset from X: AXI valids and readies and irq known from the first cycle after reset");
    end
    if (errors == 0 && mismatches == 0) begin
      $display("MODEXP and CRT results and completions match the model and OpenSSL");
      $display("gate: passed");
    end else begin
      $display("gate: FAILED, %0d errors", errors);
    end
    $finish;
  end

endmodule
