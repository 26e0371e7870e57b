// Bound checker for ozp_fault_mgr.
`include "ozp_defs.vh"

module ozp_fault_mgr_sva #(
    parameter DRAIN_MAX   = 16384,  // stopped cycles with the DMA idle
    parameter RESTART_MAX = 8      // retry to the next wd_start
) (
    input logic        clk,
    input logic        rst_n,
    input logic [ 3:0] ctx_clean,
    input logic        ctx_alloc,
    input logic [ 1:0] ctx_alloc_id,
    input logic        init_done,
    input logic [ 3:0] scrub_req,
    input logic [ 3:0] scrub_done,
    input logic        ctx_release,
    input logic [ 1:0] ctx_release_id,
    input logic [ 3:0] fm_stop,
    input logic [ 3:0] ctx_drop,
    input logic [ 3:0] fm_end,
    input logic [ 3:0] rel_grant,
    input logic [ 3:0] st_released,
    input logic [ 3:0] st_stage_ded,
    input logic        wd_start,
    input logic [ 1:0] wd_start_ctx,
    input logic [31:0] wd_bound,
    input logic [31:0] cfg_wd_allow,
    input logic [ 3:0] wd_count_en,
    input logic [ 3:0] dma_burst,
    input logic [ 3:0] dma_ctx_busy,
    input logic [ 3:0] fm_retry,
    input logic [31:0] fm_end_status
);

  // Cycles of a job that the watchdog does not count: three around each
  // attempt's expiry, the drain with the cycle that leaves the stop, and the
  // restart with the cycle of wd_start.
  localparam RUN_SLACK = 3;
  localparam JOB_SLACK = 2 * (RUN_SLACK + DRAIN_MAX + 1) + RESTART_MAX + 1;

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

    // JOB BOUND
    // A job runs from its first wd_start to fm_end, to the release of its
    // result or to the release of the context. Its clock stops only while an
    // attempt runs with the count disabled (a wait for a slot, an ALU grant or
    // another context's transfer) and while a drain waits for the bus, which
    // the specification does not bound. An attempt's bound takes the allowance
    // of its bursts from the allocation, or from the stop before a retry, on.
    logic        open_reg;
    logic        attempt_reg;
    logic        restarting_reg;
    logic [ 1:0] attempts_reg;
    logic [15:0] stop_age_reg;
    logic [15:0] retry_age_reg;
    logic [39:0] early_reg;  // allowance of the bursts before wd_start
    logic [39:0] attempt_bound_reg;  // bound of this attempt with its bursts
    logic [39:0] first_bound_reg;
    logic [39:0] counted_reg;
    logic [39:0] job_clock_reg;
    logic [ 7:0] status;
    logic        start;
    logic        running;
    logic        job_ends;
    logic        waiting;

    assign status   = fm_end_status[8*c+:8];
    assign start    = wd_start && (wd_start_ctx == c) && !fm_stop[c];
    assign running  = attempt_reg && !fm_stop[c];
    assign waiting  = fm_stop[c] && dma_ctx_busy[c];
    assign job_ends = fm_end[c] || st_released[c] || (ctx_release && (ctx_release_id == c));

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        open_reg          <= 1'b0;
        attempt_reg       <= 1'b0;
        restarting_reg    <= 1'b0;
        attempts_reg      <= 2'd0;
        stop_age_reg      <= 16'd0;
        retry_age_reg     <= 16'd0;
        early_reg         <= 40'd0;
        attempt_bound_reg <= 40'd0;
        first_bound_reg   <= 40'd0;
        counted_reg       <= 40'd0;
        job_clock_reg     <= 40'd0;
      end else begin
        if (!fm_stop[c]) begin
          stop_age_reg <= 16'd0;
        end else if (!dma_ctx_busy[c] && (stop_age_reg != 16'hffff)) begin
          stop_age_reg <= stop_age_reg + 16'd1;
        end

        if (job_ends || start || fm_stop[c]) begin
          restarting_reg <= 1'b0;
        end else if (fm_retry[c]) begin
          restarting_reg <= 1'b1;
          retry_age_reg  <= 16'd1;
        end else if (restarting_reg && (retry_age_reg != 16'hffff)) begin
          retry_age_reg <= retry_age_reg + 16'd1;
        end

        if ((ctx_alloc && (ctx_alloc_id == c)) || fm_stop[c] || start) begin
          early_reg <= 40'd0;
        end else if (dma_burst[c]) begin
          early_reg <= early_reg + {8'd0, cfg_wd_allow};
        end

        if (job_ends) begin
          open_reg    <= 1'b0;
          attempt_reg <= 1'b0;
        end else if (start) begin
          open_reg          <= 1'b1;
          attempt_reg       <= 1'b1;
          attempts_reg      <= open_reg ? attempts_reg + 2'd1 : 2'd1;
          attempt_bound_reg <= {8'd0, wd_bound} + early_reg + (dma_burst[c] ? {8'd0, cfg_wd_allow} : 40'd0);
          first_bound_reg   <= open_reg ? attempt_bound_reg : 40'd0;
          counted_reg       <= 40'd0;
          job_clock_reg     <= open_reg ? job_clock_reg + 40'd1 : 40'd0;
        end else begin
          if (fm_stop[c]) begin
            attempt_reg <= 1'b0;
          end
          if (running && dma_burst[c]) begin
            attempt_bound_reg <= attempt_bound_reg + {8'd0, cfg_wd_allow};
          end
          if (running && wd_count_en[c]) begin
            counted_reg <= counted_reg + 40'd1;
          end
          if (open_reg && (running ? wd_count_en[c] : !waiting)) begin
            job_clock_reg <= job_clock_reg + 40'd1;
          end
        end
      end
    end

    a_start_expected: assert property (start |-> !open_reg || restarting_reg);
    a_wdog_counted: assert property (running |-> counted_reg <= attempt_bound_reg + RUN_SLACK);
    a_drain_bound: assert property (fm_stop[c] |-> stop_age_reg <= DRAIN_MAX);
    a_restart_bound: assert property (restarting_reg |-> retry_age_reg <= RESTART_MAX);
    a_retry_once: assert property (fm_retry[c] |-> open_reg && (attempts_reg == 2'd1));
    a_job_bound: assert property (open_reg |-> job_clock_reg <= first_bound_reg + attempt_bound_reg + JOB_SLACK);
    a_end_status: assert property (fm_end[c] |-> (status == `OZP_ST_ABORTED) ||
        ((status >= `OZP_ST_FAULT_RESIDUE) && (status <= `OZP_ST_FAULT_WATCHDOG)));

    // Allocated or restarted and not stopped since. The DMA drops every
    // request of a context whose drop bit is set, so the bit must stay low
    // while the attempt runs.
    logic live_reg;

    always_ff @(posedge clk) begin
      if (!rst_n || fm_stop[c]) begin
        live_reg <= 1'b0;
      end else if ((ctx_alloc && (ctx_alloc_id == c)) || fm_retry[c]) begin
        live_reg <= 1'b1;
      end
    end

    a_no_drop_live: assert property (live_reg && !fm_stop[c] |-> !ctx_drop[c]);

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
