// Completion harness of one fault-manager context: a started job ends within two watchdog bounds, two drains and a restart.
`include "ozp_defs.vh"

module ozp_fault_ctx_live #(
    parameter BOUND_MAX = 64,  // watchdog bounds below this
    parameter ALLOW_MAX = 16,  // burst allowances below this
    parameter BURST_MAX = 3,  // bursts credited per attempt
    parameter DRAIN = 16384,  // stop to drained and DMA idle
    parameter RESTART = 8  // retry to the next wd_start
) (
    input wire        clk,
    input wire        rst_n,
    input wire        alloc,
    input wire        release_ctx,
    input wire        scrub_done,
    input wire        wd_start,
    input wire [31:0] wd_bound,
    input wire [31:0] wd_allow,
    input wire        wd_count_en,
    input wire        dma_burst,
    input wire        abort_job,
    input wire        det_ecc,
    input wire        det_range,
    input wire        det_residue,
    input wire        det_verify,
    input wire        st_released,
    input wire        seq_drained,
    input wire        dma_busy,
    input wire        rel_req
);

  // Cycles of a job that the watchdog does not count: three around each
  // attempt's expiry, the drain with the cycle that leaves STOP, and the
  // restart with the cycle of wd_start.
  localparam RUN_SLACK = 3;
  localparam DRAIN_LEN = DRAIN + 1;
  localparam RESTART_LEN = RESTART + 1;
  localparam JOB_SLACK = 2 * (RUN_SLACK + DRAIN_LEN) + RESTART_LEN;

  wire       clean;
  wire       scrub_req;
  wire       rel_grant;
  wire       stop;
  wire       retry;
  wire       end_job;
  wire [7:0] end_status;
  wire [5:0] events;

  ozp_fault_ctx u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .alloc      (alloc),
      .release_ctx(release_ctx),
      .clean      (clean),
      .scrub_req  (scrub_req),
      .scrub_done (scrub_done),
      .wd_start   (wd_start),
      .wd_bound   (wd_bound),
      .wd_allow   (wd_allow),
      .wd_count_en(wd_count_en),
      .dma_burst  (dma_burst),
      .abort_job  (abort_job),
      .det_ecc    (det_ecc),
      .det_range  (det_range),
      .det_residue(det_residue),
      .det_verify (det_verify),
      .det_stage  (1'b0),  // after release, outside this proof
      .st_released(st_released),
      .seq_drained(seq_drained),
      .dma_busy   (dma_busy),
      .rel_req    (rel_req),
      .rel_grant  (rel_grant),
      .stop       (stop),
      .retry      (retry),
      .end_job    (end_job),
      .end_status (end_status),
      .ev_residue (events[0]),
      .ev_range   (events[1]),
      .ev_verify  (events[2]),
      .ev_wdog    (events[3]),
      .ev_retry   (events[5]),
      .ev_fault   (events[4])
  );

  reg         init_reg = 1'b1;
  reg         pending_reg;  // scrub requested and not finished
  reg         owned_reg;  // allocated and not yet released
  reg         may_start_reg;  // allocated or restarted, not yet started
  reg         granted_reg;  // result release granted in this attempt
  reg         stopped_reg;  // stop high in the previous cycle
  reg  [14:0] stop_age_reg;  // stopped cycles with the DMA idle
  reg         restarting_reg;  // retried, no start yet
  reg  [ 3:0] retry_age_reg;  // cycles since retry

  reg         open_reg;  // job started and not ended
  reg         attempt_reg;  // attempt started and not stopped
  reg  [ 1:0] attempts_reg;
  reg  [ 1:0] retries_reg;
  reg  [ 1:0] bursts_reg;
  reg  [ 1:0] early_bursts_reg;
  reg  [15:0] early_reg;  // allowance of the bursts before the attempt's start
  reg  [15:0] attempt_bound_reg;  // bound of this attempt with its bursts
  reg  [15:0] first_bound_reg;  // the same of the first attempt
  reg  [15:0] counted_reg;  // counted cycles of this attempt
  reg  [15:0] idle_reg;  // job cycles since this attempt stopped
  reg  [15:0] base_reg;  // job cycles before this attempt
  reg  [15:0] job_clock_reg;

  wire        running = attempt_reg && !stop;
  wire        job_ends = end_job || st_released || release_ctx;
  wire        credit = running && dma_burst;
  wire        early_credit = (may_start_reg || retry) && dma_burst && !wd_start;
  wire        waiting = stop && dma_busy;  // drain held by the bus

  // ENVIRONMENT
  always @(posedge clk) begin
    init_reg <= 1'b0;
    if (!rst_n) begin
      pending_reg    <= 1'b0;
      owned_reg      <= 1'b0;
      may_start_reg  <= 1'b0;
      granted_reg    <= 1'b0;
      stopped_reg    <= 1'b0;
      stop_age_reg   <= 15'd0;
      restarting_reg <= 1'b0;
      retry_age_reg  <= 4'd0;
    end else begin
      if (scrub_req) begin
        pending_reg <= 1'b1;
      end else if (scrub_done) begin
        pending_reg <= 1'b0;
      end

      if (alloc) begin
        owned_reg <= 1'b1;
      end else if (release_ctx) begin
        owned_reg <= 1'b0;
      end

      if (release_ctx || wd_start || stop) begin
        may_start_reg <= 1'b0;
      end else if (alloc || retry) begin
        may_start_reg <= 1'b1;
      end

      if (release_ctx || wd_start || stop || st_released) begin
        granted_reg <= 1'b0;
      end else if (rel_grant && running) begin
        granted_reg <= 1'b1;
      end

      stopped_reg <= stop;
      if (!stop) begin
        stop_age_reg <= 15'd0;
      end else if (!dma_busy) begin
        stop_age_reg <= stop_age_reg + 15'd1;
      end

      if (release_ctx || wd_start || stop) begin
        restarting_reg <= 1'b0;
        retry_age_reg  <= 4'd0;
      end else if (retry) begin
        restarting_reg <= 1'b1;
        retry_age_reg  <= 4'd1;
      end else if (restarting_reg) begin
        retry_age_reg <= retry_age_reg + 4'd1;
      end
    end
  end

  // The sequencer drains a stopped context within DRAIN cycles in which the
  // DMA holds nothing of it, and both stay drained. The wait for the bus's
  // answers has no bound in the specification, so it is not counted. The
  // sequencer restarts a retried job within RESTART cycles. The DMA releases a result only after its grant and never
  // while the context is stopped.
  always @(*) begin
    assume (rst_n == !init_reg);
    assume (!scrub_done || pending_reg);
    assume (!alloc || clean);
    assume (!release_ctx || owned_reg);
    assume (!(alloc && release_ctx));
    assume (!wd_start || may_start_reg);
    assume (!st_released || (granted_reg && !stop));
    assume (wd_bound < BOUND_MAX);
    assume (wd_allow < ALLOW_MAX);
    assume (!credit || (bursts_reg < BURST_MAX));
    assume (!(early_credit || (wd_start && dma_burst)) || (early_bursts_reg < BURST_MAX));
    if (stop && (stop_age_reg >= DRAIN)) begin
      assume (seq_drained && !dma_busy);
    end
    if (restarting_reg && (retry_age_reg >= RESTART)) begin
      assume (wd_start);
    end
  end

  // EARLY ALLOWANCE
  // Bursts between the allocation, or the retry, and the attempt's start add
  // to the bound loaded at the start.
  always @(posedge clk) begin
    if (!rst_n || alloc || release_ctx || stop || wd_start) begin
      early_bursts_reg <= 2'd0;
      early_reg        <= 16'd0;
    end else if (early_credit) begin
      early_bursts_reg <= early_bursts_reg + 2'd1;
      early_reg        <= early_reg + wd_allow[15:0];
    end
  end

  // JOB TRACKING
  // A job starts at its first wd_start and ends with end_job, with the
  // release of its result or with the release of the context. Its clock runs
  // in every cycle after the start except those of a running attempt in
  // which the sequencer does not enable the count (a wait for a slot or an
  // ALU grant) and those of a drain that waits for the bus.
  always @(posedge clk) begin
    if (!rst_n) begin
      open_reg          <= 1'b0;
      attempt_reg       <= 1'b0;
      attempts_reg      <= 2'd0;
      retries_reg       <= 2'd0;
      bursts_reg        <= 2'd0;
      attempt_bound_reg <= 16'd0;
      first_bound_reg   <= 16'd0;
      counted_reg       <= 16'd0;
      idle_reg          <= 16'd0;
      base_reg          <= 16'd0;
      job_clock_reg     <= 16'd0;
    end else if (job_ends) begin
      open_reg    <= 1'b0;
      attempt_reg <= 1'b0;
    end else if (wd_start && !stop) begin
      open_reg          <= 1'b1;
      attempt_reg       <= 1'b1;
      attempts_reg      <= open_reg ? attempts_reg + 2'd1 : 2'd1;
      retries_reg       <= open_reg ? retries_reg : 2'd0;
      bursts_reg        <= early_bursts_reg + (dma_burst ? 2'd1 : 2'd0);
      attempt_bound_reg <= wd_bound[15:0] + early_reg + (dma_burst ? wd_allow[15:0] : 16'd0);
      first_bound_reg   <= open_reg ? attempt_bound_reg : 16'd0;
      counted_reg       <= 16'd0;
      idle_reg          <= 16'd0;
      base_reg          <= open_reg ? base_reg + counted_reg + idle_reg + 16'd1 : 16'd0;
      job_clock_reg     <= open_reg ? job_clock_reg + 16'd1 : 16'd0;
    end else begin
      if (stop) begin
        attempt_reg <= 1'b0;
      end
      if (retry) begin
        retries_reg <= retries_reg + 2'd1;
      end
      if (credit) begin
        bursts_reg        <= bursts_reg + 2'd1;
        attempt_bound_reg <= attempt_bound_reg + wd_allow[15:0];
      end
      if (running && wd_count_en) begin
        counted_reg <= counted_reg + 16'd1;
      end
      if (open_reg && !running && !waiting) begin
        idle_reg <= idle_reg + 16'd1;
      end
      if (open_reg && (running ? wd_count_en : !waiting)) begin
        job_clock_reg <= job_clock_reg + 16'd1;
      end
    end
  end

  // PROPERTIES
  always @(*) begin
    if (!init_reg && rst_n) begin
      // Each phase within its bound
      assert (counted_reg <= attempt_bound_reg + RUN_SLACK);
      assert (!stop || (stop_age_reg <= DRAIN));
      assert (!restarting_reg || (retry_age_reg <= RESTART));

      // One restart at most, and the whole job within both attempts
      assert (attempts_reg <= 2'd2);
      assert (!retry || (attempts_reg == 2'd1));
      assert (!open_reg || (job_clock_reg <= first_bound_reg + attempt_bound_reg + JOB_SLACK));

      // An ended job carries an abort or fault status
      assert (!end_job || (end_status == `OZP_ST_ABORTED) ||
              ((end_status >= `OZP_ST_FAULT_RESIDUE) && (end_status <= `OZP_ST_FAULT_WATCHDOG)));
    end
  end

  // INDUCTION INVARIANTS
  // These tie the harness to the context's own state, so that induction
  // closes at a small depth.
  localparam [2:0] JOB_IDLE = 3'd0;
  localparam [2:0] JOB_RUN = 3'd1;
  localparam [2:0] JOB_STOP = 3'd2;
  localparam [2:0] JOB_OUT = 3'd3;
  localparam [2:0] JOB_END = 3'd4;
  localparam [2:0] JOB_RETRY = 3'd5;
  localparam [1:0] POOL_BUSY = 2'd3;

  wire [ 2:0] job = u_dut.job_reg;
  wire [31:0] count = u_dut.count_reg;
  wire [31:0] bound = u_dut.bound_reg;

  always @(*) begin
    if (!init_reg && rst_n) begin
      assert (job <= JOB_RETRY);
      assert (u_dut.job_copy_reg == job);
      assert (u_dut.job_parity_reg == ^job);
      assert (u_dut.abort_copy_reg == u_dut.abort_pending_reg);
      assert (u_dut.scrub_copy_reg == u_dut.scrub_req_reg);
      assert (!u_dut.control_error_reg);
      assert (owned_reg == (u_dut.pool_reg == POOL_BUSY));
      assert (!open_reg || owned_reg);
      assert (!u_dut.abort_pending_reg || (job == JOB_IDLE) || (job == JOB_RUN));
      assert ((job == JOB_IDLE) || owned_reg);

      // job and attempt
      if ((job == JOB_STOP) || (job == JOB_END) || (job == JOB_RETRY)) begin
        assert ((end_status == `OZP_ST_ABORTED) ||
                ((end_status >= `OZP_ST_FAULT_RESIDUE) && (end_status <= `OZP_ST_FAULT_WATCHDOG)));
      end
      assert (open_reg == ((job == JOB_RUN) || (job == JOB_STOP) || (job == JOB_RETRY) ||
                           ((job == JOB_END) && u_dut.end_reg)));
      assert (!u_dut.end_reg || (job == JOB_END));
      assert (!u_dut.retry_reg || (job == JOB_RETRY));
      assert (!attempt_reg || (job == JOB_RUN) || ((job == JOB_STOP) && !stopped_reg));
      assert ((job != JOB_RUN) || attempt_reg);
      if ((job == JOB_STOP) && !stopped_reg) assert (attempt_reg != restarting_reg);
      assert (u_dut.stop_seen_reg == ((job == JOB_STOP) && stopped_reg));
      if ((job == JOB_STOP) && !stopped_reg) assert (stop_age_reg == 15'd0);
      assert (!((job == JOB_RETRY) && !u_dut.retry_reg) || restarting_reg);
      assert (!restarting_reg || ((job == JOB_RETRY) && !u_dut.retry_reg) ||
              ((job == JOB_STOP) && !stopped_reg));
      assert (restarting_reg || (retry_age_reg == 4'd0));
      assert (!restarting_reg || (retry_age_reg != 4'd0));
      assert (may_start_reg == (restarting_reg || (owned_reg && (job == JOB_IDLE))));
      assert (!granted_reg || (attempt_reg && u_dut.granted_reg));

      // attempts and the second-attempt flag
      if (open_reg) begin
        assert ((attempts_reg == 2'd1) || (attempts_reg == 2'd2));
        assert (u_dut.second_reg == ((retries_reg != 2'd0) || u_dut.retry_reg));
        assert (retries_reg <= 2'd1);
        assert ((attempts_reg == 2'd1) || (retries_reg == 2'd1));
        assert ((job != JOB_RETRY) || ((attempts_reg == 2'd1) && u_dut.second_reg));
        assert ((attempts_reg == 2'd2) || (first_bound_reg == 16'd0));
      end else begin
        assert (!u_dut.second_reg || (job == JOB_END) || (job == JOB_OUT));
      end

      // watchdog state of a running attempt
      if (job == JOB_RUN) begin
        assert (bound == {16'd0, attempt_bound_reg});
        assert (count == {16'd0, counted_reg});
        assert (count <= bound + 32'd2);
        assert ((count < bound + 32'd2) || u_dut.expired_reg);
      end
      assert (bursts_reg <= BURST_MAX);
      assert (early_bursts_reg <= BURST_MAX);
      assert (early_reg <= early_bursts_reg * (ALLOW_MAX - 1));
      assert (may_start_reg || ((early_reg == 16'd0) && (early_bursts_reg == 2'd0)));
      if (((job == JOB_IDLE) && owned_reg) || (job == JOB_RETRY)) begin
        assert (bound == {16'd0, early_reg});
      end
      assert (attempt_bound_reg < BOUND_MAX + bursts_reg * ALLOW_MAX);
      assert (first_bound_reg < BOUND_MAX + BURST_MAX * ALLOW_MAX);

      // job clock, phase by phase
      assert (!open_reg || (job_clock_reg == base_reg + counted_reg + idle_reg));
      if (open_reg) begin
        if (job == JOB_RUN) assert (idle_reg == 16'd0);
        // a restart aborted before its wd_start drains a second time
        if ((attempts_reg == 2'd1) && (retries_reg == 2'd1) && (job != JOB_RETRY)) begin
          if (job == JOB_STOP) assert (idle_reg <= DRAIN_LEN + RESTART_LEN + stop_age_reg);
          if (job == JOB_END) assert (idle_reg <= 2 * DRAIN_LEN + RESTART_LEN);
        end else begin
          if (job == JOB_STOP) assert (idle_reg == {1'd0, stop_age_reg});
          if (job == JOB_END) assert (idle_reg <= DRAIN_LEN);
        end
        if (job == JOB_RETRY) assert (idle_reg <= DRAIN_LEN + retry_age_reg);
        if (attempts_reg == 2'd1) assert (base_reg == 16'd0);
        if (attempts_reg == 2'd2)
          assert (base_reg <= first_bound_reg + RUN_SLACK + DRAIN_LEN + RESTART_LEN);
      end
    end
  end

endmodule
