// Both AXI checkers side by side, driven from C++ to show that each rule fires.
`include "ozp_defs.vh"

module ozp_chk_harness (
    input wire                    clk,
    input wire                    rst_n,
    input wire                    m_axi_awvalid,
    input wire                    m_axi_awready,
    input wire [`OZP_AXI_IDW-1:0] m_axi_awid,
    input wire [ `OZP_AXI_AW-1:0] m_axi_awaddr,
    input wire [             7:0] m_axi_awlen,
    input wire [             2:0] m_axi_awsize,
    input wire [             1:0] m_axi_awburst,
    input wire [             3:0] m_axi_awcache,
    input wire                    m_axi_wvalid,
    input wire                    m_axi_wready,
    input wire [ `OZP_AXI_DW-1:0] m_axi_wdata,
    input wire                    m_axi_wlast,
    input wire                    m_axi_arvalid,
    input wire                    m_axi_arready,
    input wire [ `OZP_AXI_AW-1:0] m_axi_araddr,
    input wire [             7:0] m_axi_arlen,
    input wire                    s_axil_awvalid,
    input wire                    s_axil_awready,
    input wire                    s_axil_wvalid,
    input wire                    s_axil_wready,
    input wire                    s_axil_bvalid,
    input wire                    s_axil_bready,
    input wire [             1:0] s_axil_bresp,
    input wire                    s_axil_arvalid,
    input wire                    s_axil_arready,
    input wire                    s_axil_rvalid,
    input wire                    s_axil_rready,
    input wire [`OZP_AXIL_DW-1:0] s_axil_rdata
);

  localparam BURST_INCR = 2'b01;
  localparam SIZE_16 = 3'd4;
  localparam CACHE_MODIFIABLE = 4'b0010;

  ozp_axi_master_chk u_axi_master_chk (
      .clk          (clk),
      .rst_n        (rst_n),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_awid   (m_axi_awid),
      .m_axi_awaddr (m_axi_awaddr),
      .m_axi_awlen  (m_axi_awlen),
      .m_axi_awsize (m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awlock (1'b0),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot (3'd0),
      .m_axi_awqos  (4'd0),
      .m_axi_wvalid (m_axi_wvalid),
      .m_axi_wready (m_axi_wready),
      .m_axi_wdata  (m_axi_wdata),
      .m_axi_wstrb  ({`OZP_AXI_SW{1'b1}}),
      .m_axi_wlast  (m_axi_wlast),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_arid   ({`OZP_AXI_IDW{1'b0}}),
      .m_axi_araddr (m_axi_araddr),
      .m_axi_arlen  (m_axi_arlen),
      .m_axi_arsize (SIZE_16),
      .m_axi_arburst(BURST_INCR),
      .m_axi_arlock (1'b0),
      .m_axi_arcache(CACHE_MODIFIABLE),
      .m_axi_arprot (3'd0),
      .m_axi_arqos  (4'd0)
  );

  ozp_axil_slave_chk u_axil_slave_chk (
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
      .s_axil_rresp  (2'b00)
  );

endmodule
