// AXI4 master rules at the memory port of the block.
`include "ozp_defs.vh"

module ozp_axi_master_chk (
    input wire                    clk,
    input wire                    rst_n,
    input wire                    m_axi_awvalid,
    input wire                    m_axi_awready,
    input wire [`OZP_AXI_IDW-1:0] m_axi_awid,
    input wire [ `OZP_AXI_AW-1:0] m_axi_awaddr,
    input wire [             7:0] m_axi_awlen,
    input wire [             2:0] m_axi_awsize,
    input wire [             1:0] m_axi_awburst,
    input wire                    m_axi_awlock,
    input wire [             3:0] m_axi_awcache,
    input wire [             2:0] m_axi_awprot,
    input wire [             3:0] m_axi_awqos,
    input wire                    m_axi_wvalid,
    input wire                    m_axi_wready,
    input wire [ `OZP_AXI_DW-1:0] m_axi_wdata,
    input wire [ `OZP_AXI_SW-1:0] m_axi_wstrb,
    input wire                    m_axi_wlast,
    input wire                    m_axi_arvalid,
    input wire                    m_axi_arready,
    input wire [`OZP_AXI_IDW-1:0] m_axi_arid,
    input wire [ `OZP_AXI_AW-1:0] m_axi_araddr,
    input wire [             7:0] m_axi_arlen,
    input wire [             2:0] m_axi_arsize,
    input wire [             1:0] m_axi_arburst,
    input wire                    m_axi_arlock,
    input wire [             3:0] m_axi_arcache,
    input wire [             2:0] m_axi_arprot,
    input wire [             3:0] m_axi_arqos
);

  localparam BURST_INCR = 2'b01;
  localparam SIZE_16 = 3'd4;
  localparam CACHE_MODIFIABLE = 4'b0010;
  localparam MAX_LEN = `OZP_AXI_MAX_BEATS - 1;
  localparam BEATS_PER_PAGE = 256;  // 4 KB of 16-byte beats
  localparam QUEUE_AW = 8;  // write bursts the checker can track
  localparam COUNT_W = 16;

  localparam AW_PAYLOAD_W = `OZP_AXI_IDW + `OZP_AXI_AW + 8 + 3 + 2 + 1 + 4 + 3 + 4;
  localparam W_PAYLOAD_W = `OZP_AXI_DW + `OZP_AXI_SW + 1;

  // CHANNEL PAYLOADS
  wire [AW_PAYLOAD_W-1:0] aw_payload = {
    m_axi_awid,
    m_axi_awaddr,
    m_axi_awlen,
    m_axi_awsize,
    m_axi_awburst,
    m_axi_awlock,
    m_axi_awcache,
    m_axi_awprot,
    m_axi_awqos
  };
  wire [AW_PAYLOAD_W-1:0] ar_payload = {
    m_axi_arid,
    m_axi_araddr,
    m_axi_arlen,
    m_axi_arsize,
    m_axi_arburst,
    m_axi_arlock,
    m_axi_arcache,
    m_axi_arprot,
    m_axi_arqos
  };
  wire [W_PAYLOAD_W-1:0] w_payload = {m_axi_wdata, m_axi_wstrb, m_axi_wlast};

  // beat index of the last beat inside its 4 KB page
  wire [8:0] aw_last_beat = {1'b0, m_axi_awaddr[11:4]} + {1'b0, m_axi_awlen};
  wire [8:0] ar_last_beat = {1'b0, m_axi_araddr[11:4]} + {1'b0, m_axi_arlen};

  wire aw_accept = m_axi_awvalid & m_axi_awready;
  wire w_accept = m_axi_wvalid & m_axi_wready;

  // WRITE BURST TRACKING
  reg [7:0] aw_len_reg[0:(1<<QUEUE_AW)-1];
  reg [COUNT_W-1:0] aw_count_reg;  // AW handshakes
  reg [COUNT_W-1:0] w_burst_count_reg;  // W bursts ended by WLAST
  reg [7:0] w_beat_reg;  // beats of the current W burst
  wire [COUNT_W-1:0] aw_count_now = aw_count_reg + {{(COUNT_W - 1) {1'b0}}, aw_accept};
  wire [COUNT_W-1:0] aw_pending = aw_count_reg - w_burst_count_reg;

  // Take the length from the AW port itself when the burst's AW is accepted in this cycle.
  wire [       7:0] w_burst_len = (aw_pending == {COUNT_W{1'b0}}) ? m_axi_awlen :
      aw_len_reg[w_burst_count_reg[QUEUE_AW-1:0]];

  always @(posedge clk) begin
    if (aw_accept) begin
      aw_len_reg[aw_count_reg[QUEUE_AW-1:0]] <= m_axi_awlen;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      aw_count_reg      <= {COUNT_W{1'b0}};
      w_burst_count_reg <= {COUNT_W{1'b0}};
      w_beat_reg        <= 8'd0;
    end else begin
      aw_count_reg <= aw_count_now;
      if (w_accept) begin
        if (m_axi_wlast) begin
          w_burst_count_reg <= w_burst_count_reg + 1'b1;
          w_beat_reg        <= 8'd0;
        end else begin
          w_beat_reg <= w_beat_reg + 1'b1;
        end
      end
    end
  end

  // channel state at the last edge
  reg                    aw_waiting_reg;
  reg                    w_waiting_reg;
  reg                    ar_waiting_reg;
  reg [AW_PAYLOAD_W-1:0] aw_payload_reg;
  reg [ W_PAYLOAD_W-1:0] w_payload_reg;
  reg [AW_PAYLOAD_W-1:0] ar_payload_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      aw_waiting_reg <= 1'b0;
      w_waiting_reg  <= 1'b0;
      ar_waiting_reg <= 1'b0;
    end else begin
      aw_waiting_reg <= m_axi_awvalid & ~m_axi_awready;
      w_waiting_reg  <= m_axi_wvalid & ~m_axi_wready;
      ar_waiting_reg <= m_axi_arvalid & ~m_axi_arready;
    end
    aw_payload_reg <= aw_payload;
    w_payload_reg  <= w_payload;
    ar_payload_reg <= ar_payload;
  end

  // RESET
  a_quiet_in_reset :
  assert property (@(posedge clk) !rst_n |-> !m_axi_awvalid && !m_axi_wvalid && !m_axi_arvalid)
  else $error("m_axi VALID high during reset");

  // HANDSHAKES
  a_aw_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      aw_waiting_reg |-> m_axi_awvalid && aw_payload == aw_payload_reg)
  else $error("m_axi AW withdrawn or changed before awready");

  a_w_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      w_waiting_reg |-> m_axi_wvalid && w_payload == w_payload_reg)
  else $error("m_axi W withdrawn or changed before wready");

  a_ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      ar_waiting_reg |-> m_axi_arvalid && ar_payload == ar_payload_reg)
  else $error("m_axi AR withdrawn or changed before arready");

  // BURST FORM
  a_aw_form :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid |-> m_axi_awburst == BURST_INCR && m_axi_awsize == SIZE_16 &&
      m_axi_awlen <= MAX_LEN && m_axi_awid == {`OZP_AXI_IDW{1'b0}})
  else
    $error(
        "m_axi AW burst %0d size %0d len %0d id %0d",
        m_axi_awburst,
        m_axi_awsize,
        m_axi_awlen,
        m_axi_awid
    );

  a_ar_form :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid |-> m_axi_arburst == BURST_INCR && m_axi_arsize == SIZE_16 &&
      m_axi_arlen <= MAX_LEN && m_axi_arid == {`OZP_AXI_IDW{1'b0}})
  else
    $error(
        "m_axi AR burst %0d size %0d len %0d id %0d",
        m_axi_arburst,
        m_axi_arsize,
        m_axi_arlen,
        m_axi_arid
    );

  a_aw_attributes :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid |-> !m_axi_awlock && m_axi_awcache == CACHE_MODIFIABLE &&
      m_axi_awprot == 3'd0 && m_axi_awqos == 4'd0)
  else $error("m_axi AW lock, cache, prot or qos not as specified");

  a_ar_attributes :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid |-> !m_axi_arlock && m_axi_arcache == CACHE_MODIFIABLE &&
      m_axi_arprot == 3'd0 && m_axi_arqos == 4'd0)
  else $error("m_axi AR lock, cache, prot or qos not as specified");

  a_aw_page :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid |-> aw_last_beat < BEATS_PER_PAGE)
  else $error("m_axi AW at %h len %0d crosses 4 KB", m_axi_awaddr, m_axi_awlen);

  a_ar_page :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid |-> ar_last_beat < BEATS_PER_PAGE)
  else $error("m_axi AR at %h len %0d crosses 4 KB", m_axi_araddr, m_axi_arlen);

  // WRITE DATA
  a_w_after_aw :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_wvalid |-> aw_count_now != w_burst_count_reg)
  else $error("m_axi W beat offered before its AW was accepted");

  a_w_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      w_accept |-> m_axi_wlast == (w_beat_reg == w_burst_len))
  else
    $error(
        "m_axi W beat %0d with wlast %0d in a burst of awlen %0d",
        w_beat_reg,
        m_axi_wlast,
        w_burst_len
    );

  a_track_depth :
  assert property (@(posedge clk) disable iff (!rst_n) aw_pending < (1 << QUEUE_AW))
  else $error("more write bursts outstanding than the checker tracks");

endmodule
