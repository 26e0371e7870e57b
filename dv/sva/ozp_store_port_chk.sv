// Requester-side and response-timing rules of a group of operand-store ports.
`include "ozp_defs.vh"

module ozp_store_port_chk #(
    parameter NUM_PORT = `OZP_NUM_SPORT
) (
    input wire                             clk,
    input wire                             rst_n,
    input wire [             NUM_PORT-1:0] sreq_valid,
    input wire [             NUM_PORT-1:0] sreq_ready,
    input wire [             NUM_PORT-1:0] sreq_write,
    input wire [NUM_PORT*`OZP_SADDR_W-1:0] sreq_addr,
    input wire [ NUM_PORT*`OZP_WORD_W-1:0] sreq_wdata,
    input wire [             NUM_PORT-1:0] srsp_valid
);

  localparam ADDR_W = `OZP_SADDR_W;
  localparam WORD_W = `OZP_WORD_W;
  localparam LATENCY = `OZP_STORE_LAT;

  genvar port;
  generate
    for (port = 0; port < NUM_PORT; port = port + 1) begin : g_port
      wire               valid = sreq_valid[port];
      wire               ready = sreq_ready[port];
      wire               write = sreq_write[port];
      wire [ ADDR_W-1:0] addr = sreq_addr[port*ADDR_W+:ADDR_W];
      wire [ WORD_W-1:0] wdata = sreq_wdata[port*WORD_W+:WORD_W];
      wire               read_accept = valid & ready & ~write;

      // read handshakes in flight, and the request as it stood at the last edge
      reg  [LATENCY-1:0] read_pipe_reg;
      reg                waiting_reg;
      reg                write_reg;
      reg  [ ADDR_W-1:0] addr_reg;
      reg  [ WORD_W-1:0] wdata_reg;

      always @(posedge clk) begin
        if (!rst_n) begin
          read_pipe_reg <= {LATENCY{1'b0}};
          waiting_reg   <= 1'b0;
        end else begin
          read_pipe_reg <= {read_pipe_reg[LATENCY-2:0], read_accept};
          waiting_reg   <= valid & ~ready;
        end
        write_reg <= write;
        addr_reg  <= addr;
        wdata_reg <= wdata;
      end

      // REQUESTER
      a_req_hold :
      assert property (@(posedge clk) disable iff (!rst_n) waiting_reg |-> valid)
      else $error("store port %0d dropped sreq_valid before sreq_ready", port);

      a_req_stable :
      assert property (@(posedge clk) disable iff (!rst_n)
          waiting_reg |-> write == write_reg && addr == addr_reg)
      else $error("store port %0d changed its request before the handshake", port);

      a_wdata_stable :
      assert property (@(posedge clk) disable iff (!rst_n)
          waiting_reg && write_reg |-> wdata == wdata_reg)
      else $error("store port %0d changed sreq_wdata before the handshake", port);

      // RESPONSE TIMING
      a_rsp_latency :
      assert property (@(posedge clk) disable iff (!rst_n) srsp_valid[port] == read_pipe_reg[LATENCY-1])
      else
        $error(
            "store port %0d srsp_valid=%0d but a read handshake %0d cycles ago was %0d",
            port,
            srsp_valid[port],
            LATENCY,
            read_pipe_reg[LATENCY-1]
        );
    end
  endgenerate

endmodule
