// Bound checker for ozp_fault_mgr.
module ozp_fault_mgr_sva (
    input logic       clk,
    input logic       rst_n,
    input logic [3:0] ctx_clean,
    input logic       ctx_alloc,
    input logic [1:0] ctx_alloc_id,
    input logic       init_done,
    input logic [3:0] scrub_req,
    input logic [3:0] scrub_done,
    input logic       ctx_release,
    input logic [1:0] ctx_release_id,
    input logic [3:0] fm_stop,
    input logic [3:0] ctx_drop,
    input logic [3:0] fm_end,
    input logic [3:0] rel_grant,
    input logic [3:0] st_released,
    input logic [3:0] st_stage_ded,
    input logic [3:0] fm_retry
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  a_drop_is_stop: assert property (ctx_drop == fm_stop);
  a_init_sticky: assert property (init_done |=> init_done);
  a_alloc_clean: assert property (ctx_alloc |-> ctx_clean[ctx_alloc_id]);

  genvar c;
  for (c = 0; c < 4; c++) begin : g_ctx
    // Released or reset, and no scrub finished since
    logic dirty_reg;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        dirty_reg <= 1'b1;
      end else if (ctx_release && (ctx_release_id == c)) begin
        dirty_reg <= 1'b1;
      end else if (scrub_done[c]) begin
        dirty_reg <= 1'b0;
      end
    end

    a_clean_scrubbed: assert property (ctx_clean[c] |-> !dirty_reg);
    a_end_after_stop: assert property (fm_end[c] |-> $past(fm_stop[c]) && !fm_stop[c]);
    a_end_pulse: assert property (fm_end[c] |=> !fm_end[c]);
    a_grant_not_stopped: assert property (rel_grant[c] |-> !fm_stop[c]);
    a_grant_pulse: assert property (rel_grant[c] |=> !rel_grant[c]);
    a_scrub_not_clean: assert property (scrub_req[c] |-> !ctx_clean[c]);
    a_released_not_stopped: assert property (st_released[c] |=> !fm_stop[c]);

    // Result write begun and the context not yet released
    logic out_reg;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        out_reg <= 1'b0;
      end else if (ctx_release && (ctx_release_id == c)) begin
        out_reg <= 1'b0;
      end else if (st_released[c]) begin
        out_reg <= 1'b1;
      end
    end

    // After release only an uncorrectable staged word stops the context, and
    // nothing restarts it
    a_stop_after_release: assert property (out_reg && $rose(fm_stop[c]) |-> $past(st_stage_ded[c]));
    a_no_retry_after_release: assert property (out_reg |-> !fm_retry[c]);
  end

endmodule

bind ozp_fault_mgr ozp_fault_mgr_sva u_sva (.*);
