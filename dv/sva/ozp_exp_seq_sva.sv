// Bound checkers of the exponent sequencer: handshakes, slot ownership and drain.
`include "ozp_defs.vh"

module ozp_exp_seq_sva (
    input wire                                 clk,
    input wire                                 rst_n,
    input wire                                 done_valid,
    input wire                                 done_ready,
    input wire [`OZP_CTX_W-1:0]                done_ctx,
    input wire [7:0]                           done_status,
    input wire                                 ld_req_valid,
    input wire                                 ld_req_ready,
    input wire [`OZP_CTX_W-1:0]                ld_req_ctx,
    input wire [`OZP_AXI_AW-1:0]               ld_req_haddr,
    input wire [`OZP_SADDR_W-1:0]              ld_req_dst,
    input wire [`OZP_LEN_W-1:0]                ld_req_words,
    input wire [9:0]                           ld_req_bytes,
    input wire                                 st_req_valid,
    input wire                                 st_req_ready,
    input wire [`OZP_CTX_W-1:0]                st_req_ctx,
    input wire [`OZP_SADDR_W-1:0]              st_req_src,
    input wire                                 alu_req_valid,
    input wire                                 alu_req_ready,
    input wire [`OZP_CTX_W-1:0]                alu_req_ctx,
    input wire [`OZP_ALU_OP_W-1:0]             alu_req_op,
    input wire [`OZP_SADDR_W-1:0]              alu_req_x,
    input wire [`OZP_SADDR_W-1:0]              alu_req_dst,
    input wire [`OZP_NUM_SLOT-1:0]             arr_cmd_valid,
    input wire [`OZP_NUM_SLOT-1:0]             arr_cmd_ready,
    input wire [`OZP_NUM_SLOT*`OZP_ACMD_W-1:0] arr_cmd_data,
    input wire [`OZP_NUM_SLOT-1:0]             arr_slot_free,
    input wire [`OZP_NUM_SLOT-1:0]             arr_flush,
    input wire                                 sreq_valid,
    input wire                                 sreq_ready,
    input wire [`OZP_SADDR_W-1:0]              sreq_addr,
    input wire                                 sreq_write,
    input wire [`OZP_NUM_CTX-1:0]              fm_stop,
    input wire [`OZP_NUM_CTX-1:0]              rel_req,
    input wire [`OZP_NUM_CTX-1:0]              det_verify
);

  localparam AW = `OZP_ACMD_W;

  // HANDSHAKES HOLD UNTIL TAKEN
  assert property (@(posedge clk) disable iff (!rst_n)
      done_valid && !done_ready |=> done_valid && $stable({done_ctx, done_status}));
  assert property (@(posedge clk) disable iff (!rst_n)
      ld_req_valid && !ld_req_ready |=> ld_req_valid &&
      $stable({ld_req_ctx, ld_req_haddr, ld_req_dst, ld_req_words, ld_req_bytes}));
  assert property (@(posedge clk) disable iff (!rst_n)
      st_req_valid && !st_req_ready |=> st_req_valid && $stable({st_req_ctx, st_req_src}));
  assert property (@(posedge clk) disable iff (!rst_n)
      alu_req_valid && !alu_req_ready |=> alu_req_valid &&
      $stable({alu_req_ctx, alu_req_op, alu_req_x, alu_req_dst}));
  assert property (@(posedge clk) disable iff (!rst_n)
      sreq_valid && !sreq_ready |=> sreq_valid && $stable(sreq_addr));

  // ARRAY COMMANDS
  genvar s;
  generate
    for (s = 0; s < `OZP_NUM_SLOT; s = s + 1) begin : g_slot
      // an offered command holds until taken, or is withdrawn by a flush
      assert property (@(posedge clk) disable iff (!rst_n)
          arr_cmd_valid[s] && !arr_cmd_ready[s] |=>
          arr_flush[s] || (arr_cmd_valid[s] && $stable(arr_cmd_data[s*AW+:AW])));
      assert property (@(posedge clk) disable iff (!rst_n) arr_flush[s] |-> !arr_cmd_valid[s]);
      assert property (@(posedge clk) disable iff (!rst_n)
          arr_cmd_valid[s] && !arr_cmd_data[s*AW] |-> arr_slot_free[s]);
    end
  endgenerate

  // NEVER WRITES THE STORE
  assert property (@(posedge clk) disable iff (!rst_n) sreq_valid |-> !sreq_write);

  // STOPPED CONTEXTS ASK FOR NOTHING
  assert property (@(posedge clk) disable iff (!rst_n) (rel_req & fm_stop) == '0);
  assert property (@(posedge clk) disable iff (!rst_n) (det_verify & rel_req) == '0);

endmodule

bind ozp_exp_seq ozp_exp_seq_sva u_seq_sva (.*);
