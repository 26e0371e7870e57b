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
      assert property (@(posedge clk) disable iff (!rst_n)
          arr_cmd_valid[s] && !arr_cmd_ready[s] |=>
          arr_cmd_valid[s] && $stable(arr_cmd_data[s*AW+:AW]));
      assert property (@(posedge clk) disable iff (!rst_n) arr_flush[s] |-> !arr_cmd_valid[s]);
      assert property (@(posedge clk) disable iff (!rst_n)
          arr_cmd_valid[s] && !arr_cmd_data[s*AW] |-> arr_slot_free[s]);
    end
  endgenerate

  // NEVER WRITES THE STORE
  assert property (@(posedge clk) disable iff (!rst_n) sreq_valid |-> !sreq_write);

  // STOPPED CONTEXTS ASK FOR NOTHING
  assert property (@(posedge clk) disable iff (!rst_n) (rel_req & fm_stop) == '0);
  assert property (@(posedge clk) disable iff (!rst_n) det_verify == '0);

endmodule

// Per-context invariants, bound into every context engine.
module ozp_exp_ctx_sva (
    input wire       clk,
    input wire       rst_n,
    input wire [4:0] state_reg,
    input wire [2:0] ld_count_reg,
    input wire       ld_rsp,
    input wire       ld_req,
    input wire       ld_taken,
    input wire       alu_req,
    input wire       alu_sent_reg,
    input wire       alu_rsp,
    input wire       st_req,
    input wire       st_out_reg,
    input wire       st_rsp,
    input wire       slot_req,
    input wire       slot_own_reg,
    input wire       cmd_req,
    input wire       win_req,
    input wire       fm_stop,
    input wire       fm_end,
    input wire       dma_busy,
    input wire       seq_drained,
    input wire       wd_req
);

  localparam S_IDLE = 5'd0;
  localparam S_DONE = 5'd17;
  localparam S_DRAINED = 5'd19;

  // one ALU operation and one store per context, responses only when expected
  assert property (@(posedge clk) disable iff (!rst_n) alu_req |-> !alu_sent_reg);
  assert property (@(posedge clk) disable iff (!rst_n) alu_rsp |-> alu_sent_reg);
  assert property (@(posedge clk) disable iff (!rst_n) st_req |-> !st_out_reg);
  assert property (@(posedge clk) disable iff (!rst_n) st_rsp |-> st_out_reg);
  assert property (@(posedge clk) disable iff (!rst_n)
      ld_rsp |-> (ld_count_reg != 3'd0) || (ld_req && ld_taken));
  assert property (@(posedge clk) disable iff (!rst_n) slot_req |-> !slot_own_reg);

  // a stopped context issues nothing
  assert property (@(posedge clk) disable iff (!rst_n)
      fm_stop |-> !(ld_req || alu_req || st_req || slot_req || cmd_req || win_req || wd_req));

  // drained means nothing outstanding
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_drained |-> (ld_count_reg == 3'd0) && !alu_sent_reg && !st_out_reg && !dma_busy &&
      !slot_own_reg);

  // the fault manager ends a job only once it has drained
  assert property (@(posedge clk) disable iff (!rst_n)
      fm_end |-> (state_reg == S_DRAINED) || (state_reg == S_IDLE) || (state_reg == S_DONE));

endmodule

bind ozp_exp_seq ozp_exp_seq_sva u_seq_sva (.*);
bind ozp_exp_ctx ozp_exp_ctx_sva u_ctx_sva (.*);
