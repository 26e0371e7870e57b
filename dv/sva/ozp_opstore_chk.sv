// Grant bound, error events and scrub rules of the operand store.
`include "ozp_defs.vh"

module ozp_opstore_chk (
    input wire                                   clk,
    input wire                                   rst_n,
    input wire [             `OZP_NUM_SPORT-1:0] req_valid,
    input wire [             `OZP_NUM_SPORT-1:0] req_ready,
    input wire [             `OZP_NUM_SPORT-1:0] req_write,
    input wire [`OZP_NUM_SPORT*`OZP_SADDR_W-1:0] req_addr,
    input wire [             `OZP_NUM_SPORT-1:0] rsp_valid,
    input wire [             `OZP_NUM_SPORT-1:0] rsp_ded,
    input wire [               `OZP_NUM_CTX-1:0] scrub_req,
    input wire [               `OZP_NUM_CTX-1:0] scrub_done,
    input wire [                            2:0] ev_sec_cnt,
    input wire [               `OZP_NUM_CTX-1:0] ded_ctx,
    input wire [               `OZP_NUM_CTX-1:0] scrub_hit_by_ctx
);

  localparam NUM_PORT = `OZP_NUM_SPORT;
  localparam NUM_CTX = `OZP_NUM_CTX;
  localparam ADDR_W = `OZP_SADDR_W;
  localparam CTX_LSB = `OZP_BANK_AW + 1;
  localparam LATENCY = `OZP_STORE_LAT;
  localparam MAX_WAIT = NUM_PORT;  // other requesters of a bank, scrubber included
  localparam SCRUB_MIN = `OZP_BANK_WORDS + 1;
  localparam SCRUB_MAX = (NUM_PORT + 1) * `OZP_BANK_WORDS + 1;

  integer port;
  integer ctx;
  genvar p;
  genvar c;

  // CONTEXT OF EACH RETURNING READ
  reg [NUM_PORT*NUM_CTX-1:0] read_ctx;
  reg [NUM_PORT*NUM_CTX-1:0] ctx_pipe_reg[0:LATENCY-1];
  reg [         NUM_CTX-1:0] ded_expect;
  reg [                 2:0] valid_count;
  reg [         NUM_CTX-1:0] scrub_hit_reg;  // accesses during a scrub, reported with the errors

  always @(*) begin
    read_ctx = {(NUM_PORT * NUM_CTX) {1'b0}};
    for (port = 0; port < NUM_PORT; port = port + 1) begin
      for (ctx = 0; ctx < NUM_CTX; ctx = ctx + 1) begin
        read_ctx[port*NUM_CTX+ctx] = req_valid[port] & req_ready[port] & ~req_write[port] &
            (req_addr[port*ADDR_W+CTX_LSB+:`OZP_CTX_W] == ctx[`OZP_CTX_W-1:0]);
      end
    end
  end

  // Cleared in reset as the design's error registers are, because one reset
  // edge would otherwise carry power-up values into the first compare.
  always @(posedge clk) begin
    if (!rst_n) begin
      scrub_hit_reg <= {NUM_CTX{1'b0}};
      for (port = 0; port < LATENCY; port = port + 1) begin
        ctx_pipe_reg[port] <= {(NUM_PORT * NUM_CTX) {1'b0}};
      end
    end else begin
      scrub_hit_reg   <= scrub_hit_by_ctx;
      ctx_pipe_reg[0] <= read_ctx;
      for (port = 1; port < LATENCY; port = port + 1) begin
        ctx_pipe_reg[port] <= ctx_pipe_reg[port-1];
      end
    end
  end

  always @(*) begin
    ded_expect  = {NUM_CTX{1'b0}};
    valid_count = 3'd0;
    for (port = 0; port < NUM_PORT; port = port + 1) begin
      valid_count = valid_count + {2'd0, rsp_valid[port]};
      for (ctx = 0; ctx < NUM_CTX; ctx = ctx + 1) begin
        ded_expect[ctx] = ded_expect[ctx] |
            (rsp_ded[port] & ctx_pipe_reg[LATENCY-1][port*NUM_CTX+ctx]);
      end
    end
  end

  // ERROR EVENTS
  a_ded_with_data :
  assert property (@(posedge clk) disable iff (!rst_n) (rsp_ded & ~rsp_valid) == 0)
  else $error("rsp_ded without rsp_valid");

  a_sec_count :
  assert property (@(posedge clk) disable iff (!rst_n) ev_sec_cnt <= valid_count)
  else $error("ev_sec_cnt %0d above %0d returned reads", ev_sec_cnt, valid_count);

  a_ded_ctx :
  assert property (@(posedge clk) disable iff (!rst_n) ded_ctx == (ded_expect | scrub_hit_reg))
  else $error("ded_ctx %b, double errors returned for %b", ded_ctx, ded_expect);

  // GRANT BOUND
  generate
    for (p = 0; p < NUM_PORT; p = p + 1) begin : g_port
      reg [2:0] wait_reg;

      always @(posedge clk) begin
        if (!rst_n) begin
          wait_reg <= 3'd0;
        end else if (req_valid[p] && !req_ready[p]) begin
          wait_reg <= wait_reg + 3'd1;
        end else begin
          wait_reg <= 3'd0;
        end
      end

      a_ready_with_valid :
      assert property (@(posedge clk) req_ready[p] |-> req_valid[p])
      else $error("store port %0d ready without valid", p);

      a_no_grant_in_reset :
      assert property (@(posedge clk) !rst_n |-> !req_ready[p])
      else $error("store port %0d granted during reset", p);

      a_wait_bound :
      assert property (@(posedge clk) disable iff (!rst_n)
          req_valid[p] && !req_ready[p] |-> wait_reg < MAX_WAIT)
      else $error("store port %0d waited more than %0d cycles", p, MAX_WAIT);
    end
  endgenerate

  // SCRUB
  generate
    for (c = 0; c < NUM_CTX; c = c + 1) begin : g_ctx
      reg        open_reg;
      reg [15:0] age_reg;

      always @(posedge clk) begin
        if (!rst_n) begin
          open_reg <= 1'b0;
          age_reg  <= 16'd0;
        end else if (scrub_req[c]) begin
          open_reg <= 1'b1;
          age_reg  <= 16'd1;
        end else begin
          if (scrub_done[c]) begin
            open_reg <= 1'b0;
          end
          if (age_reg != 16'hffff) begin
            age_reg <= age_reg + 16'd1;
          end
        end
      end

      a_done_requested :
      assert property (@(posedge clk) disable iff (!rst_n) scrub_done[c] |-> open_reg)
      else $error("scrub_done[%0d] without a scrub", c);

      a_done_not_early :
      assert property (@(posedge clk) disable iff (!rst_n) scrub_done[c] |-> age_reg >= SCRUB_MIN)
      else $error("scrub of context %0d done after %0d cycles", c, age_reg);

      a_done_in_time :
      assert property (@(posedge clk) disable iff (!rst_n) open_reg |-> age_reg <= SCRUB_MAX)
      else $error("scrub of context %0d still running after %0d cycles", c, SCRUB_MAX);

      c_scrub_under_traffic :
      cover property (@(posedge clk) disable iff (!rst_n) scrub_done[c] && age_reg > SCRUB_MIN);
    end
  endgenerate

  // COVER POINTS
  c_five_grants :
  cover property (@(posedge clk) disable iff (!rst_n) req_ready == {NUM_PORT{1'b1}});

  c_two_corrections :
  cover property (@(posedge clk) disable iff (!rst_n) ev_sec_cnt >= 3'd2);

  c_double_error :
  cover property (@(posedge clk) disable iff (!rst_n) ded_ctx != 0);

endmodule
