// Per-context invariants, bound into every context engine.
module ozp_exp_ctx_sva (
    input wire       clk,
    input wire       rst_n,
    input wire [4:0] state_reg,
    input wire [3:0] ld_count_reg,
    input wire       ld_rsp,
    input wire       ld_req,
    input wire       ld_taken,
    input wire       alu_req,
    input wire       alu_sent_reg,
    input wire       alu_rsp,
    input wire       st_req,
    input wire       st_out_reg,
    input wire       st_rsp,
    input wire [1:0] slot_req,
    input wire [1:0] eng_drained,
    input wire [1:0] cmd_req,
    input wire [1:0] win_req,
    input wire       det_verify,
    input wire       rel_req,
    input wire       fm_stop,
    input wire       fm_end,
    input wire       fm_retry,
    input wire       dma_busy,
    input wire       seq_drained,
    input wire       wd_req,
    input wire       wd_early_reg
);

  localparam S_IDLE = 5'd0;
  localparam S_CHECK = 5'd7;
  localparam S_DONE = 5'd17;
  localparam S_DRAINED = 5'd19;

  // one ALU operation and one store per context, responses only when expected
  assert property (@(posedge clk) disable iff (!rst_n) alu_req |-> !alu_sent_reg);
  assert property (@(posedge clk) disable iff (!rst_n) alu_rsp |-> alu_sent_reg);
  assert property (@(posedge clk) disable iff (!rst_n) st_req |-> !st_out_reg);
  assert property (@(posedge clk) disable iff (!rst_n) st_rsp |-> st_out_reg);
  assert property (@(posedge clk) disable iff (!rst_n)
      ld_rsp |-> (ld_count_reg != 4'd0) || (ld_req && ld_taken));
  assert property (@(posedge clk) disable iff (!rst_n) slot_req[0] |-> eng_drained[0]);
  assert property (@(posedge clk) disable iff (!rst_n) slot_req[1] |-> eng_drained[1]);

  // a verification mismatch never comes with a release request
  assert property (@(posedge clk) disable iff (!rst_n) det_verify |-> !rel_req);
  assert property (@(posedge clk) disable iff (!rst_n) det_verify |=> !rel_req);

  // a stopped context issues nothing
  assert property (@(posedge clk) disable iff (!rst_n)
      fm_stop |-> !(ld_req || alu_req || st_req || (|slot_req) || (|cmd_req) || (|win_req) ||
      wd_req));

  // drained means nothing outstanding
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_drained |-> (ld_count_reg == 4'd0) && !alu_sent_reg && !st_out_reg && !dma_busy &&
      (&eng_drained));

  // the watchdog is armed before the first ALU operation of a job
  assert property (@(posedge clk) disable iff (!rst_n) (state_reg == S_CHECK) |-> !wd_early_reg);

  // a retry comes only to a drained context
  assert property (@(posedge clk) disable iff (!rst_n) fm_retry |-> (state_reg == S_DRAINED));

  // the fault manager ends a job only once it has drained
  assert property (@(posedge clk) disable iff (!rst_n)
      fm_end |-> (state_reg == S_DRAINED) || (state_reg == S_IDLE) || (state_reg == S_DONE));

endmodule

bind ozp_exp_ctx ozp_exp_ctx_sva u_ctx_sva (.*);

// Chain engine invariants, bound into the chains of every context.
module ozp_exp_chains_sva (
    input wire       clk,
    input wire       rst_n,
    input wire [1:0] eng_go,
    input wire [1:0] eng_busy
);

  // a chain is asked of an engine only while it is idle
  assert property (@(posedge clk) disable iff (!rst_n) eng_go[0] |-> !eng_busy[0]);
  assert property (@(posedge clk) disable iff (!rst_n) eng_go[1] |-> !eng_busy[1]);

endmodule

bind ozp_exp_chains ozp_exp_chains_sva u_chains_sva (.*);
