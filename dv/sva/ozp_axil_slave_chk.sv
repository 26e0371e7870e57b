// AXI4-Lite slave rules at the register port of the block.
`include "ozp_defs.vh"

module ozp_axil_slave_chk (
    input wire                    clk,
    input wire                    rst_n,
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
    input wire [`OZP_AXIL_DW-1:0] s_axil_rdata,
    input wire [             1:0] s_axil_rresp
);

  localparam RESP_OKAY = 2'b00;
  localparam COUNT_W = 16;

  wire aw_accept = s_axil_awvalid & s_axil_awready;
  wire w_accept = s_axil_wvalid & s_axil_wready;
  wire b_accept = s_axil_bvalid & s_axil_bready;
  wire ar_accept = s_axil_arvalid & s_axil_arready;
  wire r_accept = s_axil_rvalid & s_axil_rready;

  // TRANSFER COUNTS
  reg [COUNT_W-1:0] aw_count_reg;
  reg [COUNT_W-1:0] w_count_reg;
  reg [COUNT_W-1:0] b_count_reg;
  reg [COUNT_W-1:0] ar_count_reg;
  reg [COUNT_W-1:0] r_count_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      aw_count_reg <= {COUNT_W{1'b0}};
      w_count_reg  <= {COUNT_W{1'b0}};
      b_count_reg  <= {COUNT_W{1'b0}};
      ar_count_reg <= {COUNT_W{1'b0}};
      r_count_reg  <= {COUNT_W{1'b0}};
    end else begin
      aw_count_reg <= aw_count_reg + {{(COUNT_W - 1) {1'b0}}, aw_accept};
      w_count_reg  <= w_count_reg + {{(COUNT_W - 1) {1'b0}}, w_accept};
      b_count_reg  <= b_count_reg + {{(COUNT_W - 1) {1'b0}}, b_accept};
      ar_count_reg <= ar_count_reg + {{(COUNT_W - 1) {1'b0}}, ar_accept};
      r_count_reg  <= r_count_reg + {{(COUNT_W - 1) {1'b0}}, r_accept};
    end
  end

  wire [     COUNT_W-1:0] aw_unanswered = aw_count_reg - b_count_reg;
  wire [     COUNT_W-1:0] w_unanswered = w_count_reg - b_count_reg;
  wire [     COUNT_W-1:0] ar_unanswered = ar_count_reg - r_count_reg;

  // response state at the last edge
  reg                     b_waiting_reg;
  reg                     r_waiting_reg;
  reg  [             1:0] bresp_reg;
  reg  [`OZP_AXIL_DW+1:0] r_payload_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      b_waiting_reg <= 1'b0;
      r_waiting_reg <= 1'b0;
    end else begin
      b_waiting_reg <= s_axil_bvalid & ~s_axil_bready;
      r_waiting_reg <= s_axil_rvalid & ~s_axil_rready;
    end
    bresp_reg     <= s_axil_bresp;
    r_payload_reg <= {s_axil_rdata, s_axil_rresp};
  end

  // RESET
  a_quiet_in_reset :
  assert property (@(posedge clk) !rst_n |-> !s_axil_awready && !s_axil_wready &&
      !s_axil_arready && !s_axil_bvalid && !s_axil_rvalid)
  else $error("s_axil READY or response VALID high during reset");

  // RESPONSES
  a_b_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      b_waiting_reg |-> s_axil_bvalid && s_axil_bresp == bresp_reg)
  else $error("s_axil B withdrawn or changed before bready");

  a_r_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      r_waiting_reg |-> s_axil_rvalid && {s_axil_rdata, s_axil_rresp} == r_payload_reg)
  else $error("s_axil R withdrawn or changed before rready");

  a_b_after_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_bvalid |-> aw_unanswered != {COUNT_W{1'b0}} && w_unanswered != {COUNT_W{1'b0}})
  else $error("s_axil B response before both AW and W were accepted");

  a_r_after_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_rvalid |-> ar_unanswered != {COUNT_W{1'b0}})
  else $error("s_axil R response without an accepted AR");

  a_bresp_okay :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_bvalid |-> s_axil_bresp == RESP_OKAY)
  else $error("s_axil write response other than OKAY");

  a_rresp_okay :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_rvalid |-> s_axil_rresp == RESP_OKAY)
  else $error("s_axil read response other than OKAY");

endmodule
