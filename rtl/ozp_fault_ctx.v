// Pool, watchdog and detection state of one job context.
`include "ozp_defs.vh"

module ozp_fault_ctx (
    input  wire        clk,
    input  wire        rst_n,
    // pool
    input  wire        alloc,
    input  wire        release_ctx,
    output wire        clean,
    output wire        scrub_req,
    input  wire        scrub_done,
    // watchdog
    input  wire        wd_start,
    input  wire [31:0] wd_bound,
    input  wire [31:0] wd_allow,
    input  wire        wd_count_en,
    input  wire        dma_burst,
    // detections
    input  wire        abort_job,
    input  wire        det_ecc,
    input  wire        det_range,
    input  wire        det_residue,
    input  wire        det_verify,
    input  wire        det_stage,    // uncorrectable staged result word
    // drain and release
    input  wire        st_released,
    input  wire        seq_drained,
    input  wire        dma_busy,
    input  wire        rel_req,
    output wire        rel_grant,
    output wire        stop,
    output wire        retry,
    output wire        end_job,
    output wire [ 7:0] end_status,
    // counted detections
    output wire        ev_residue,
    output wire        ev_range,
    output wire        ev_verify,
    output wire        ev_wdog,
    output wire        ev_retry,
    output wire        ev_fault
);

  // POOL STATES
  localparam POOL_W = 2;
  localparam [POOL_W-1:0] POOL_DIRTY = 2'd0;
  localparam [POOL_W-1:0] POOL_SCRUB = 2'd1;
  localparam [POOL_W-1:0] POOL_CLEAN = 2'd2;
  localparam [POOL_W-1:0] POOL_BUSY = 2'd3;

  // JOB STATES
  localparam JOB_W = 3;
  localparam [JOB_W-1:0] JOB_IDLE = 3'd0;  // no job started
  localparam [JOB_W-1:0] JOB_RUN = 3'd1;  // detections acted on
  localparam [JOB_W-1:0] JOB_STOP = 3'd2;  // waiting for the drain
  localparam [JOB_W-1:0] JOB_OUT = 3'd3;  // result released
  localparam [JOB_W-1:0] JOB_END = 3'd4;  // ended, waiting for release
  localparam [JOB_W-1:0] JOB_RETRY = 3'd5;  // restarted, waiting for wd_start

  reg  [POOL_W-1:0] pool_reg;
  reg  [POOL_W-1:0] pool_next;
  reg               scrub_req_reg;
  reg               scrub_copy_reg;
  reg  [ JOB_W-1:0] job_reg;
  reg  [ JOB_W-1:0] job_copy_reg;
  reg               job_parity_reg;  // parity of job_reg
  reg  [ JOB_W-1:0] job_next;
  reg  [       7:0] status_reg;
  reg  [       7:0] status_next;
  reg               stop_seen_reg;  // stop visible to the sequencer
  reg               abort_pending_reg;
  reg               abort_copy_reg;
  reg               control_error_reg;  // control copies disagreed, held until the stop
  reg               granted_reg;
  reg               grant_reg;
  reg               end_reg;
  reg               retry_reg;
  reg               second_reg;  // second attempt of the job
  reg               late_reg;  // stopped after release, ends without a retry
  reg  [      31:0] count_reg;
  reg  [      31:0] bound_reg;
  reg               expired_reg;
  reg  [       5:0] ev_reg;

  wire [ JOB_W-1:0] job_state;
  wire              job_split;
  wire              scrub_split;
  wire              control_split;
  wire              running;
  wire              abort_hit;
  wire              fault_hit;
  wire              any_hit;
  wire              drain_ok;
  wire              fault_status;
  wire              restart;
  wire              late_hit;
  wire              orphan;
  wire [      32:0] bound_sum;
  wire [      32:0] start_plain;
  wire [      33:0] start_burst;
  wire [      31:0] start_bound;

  // POOL
  // An allocation always makes the context busy, also one that meets a scrub
  // after a flip, so the context is never handed out twice. Its accesses
  // during the scrub are detections of the store.
  always @(*) begin
    pool_next = pool_reg;
    case (pool_reg)
      POOL_DIRTY: pool_next = POOL_SCRUB;
      POOL_SCRUB: begin
        if (scrub_done) pool_next = POOL_CLEAN;
        else if (scrub_split) pool_next = POOL_DIRTY;
      end
      POOL_CLEAN: ;
      default:    if (release_ctx) pool_next = POOL_DIRTY;
    endcase
    if (alloc && (pool_reg != POOL_BUSY)) pool_next = POOL_BUSY;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      pool_reg       <= POOL_DIRTY;
      scrub_req_reg  <= 1'b0;
      scrub_copy_reg <= 1'b0;
    end else begin
      pool_reg       <= pool_next;
      scrub_req_reg  <= (pool_reg == POOL_DIRTY);
      scrub_copy_reg <= (pool_reg == POOL_DIRTY);
    end
  end

  // The request needs both copies, so a flip of one cannot wipe a busy
  // context. A request lost to a flip is raised again from POOL_DIRTY.
  assign scrub_split = scrub_req_reg ^ scrub_copy_reg;
  assign clean = (pool_reg == POOL_CLEAN);
  assign scrub_req = scrub_req_reg && scrub_copy_reg;

  // CONTROL COPIES
  // The job state is kept twice, with a parity bit on the first copy. The
  // parity picks the copy that a single flip left intact, so the state never
  // hangs or skips a step. Any disagreement of the copies while the context
  // is busy fails the attempt as a watchdog detection.
  assign job_state = ((^job_reg) == job_parity_reg) ? job_reg : job_copy_reg;
  assign job_split = ((^job_reg) != job_parity_reg) || (job_reg != job_copy_reg);
  assign control_split = job_split || scrub_split || (abort_pending_reg ^ abort_copy_reg);

  always @(posedge clk) begin
    if (!rst_n) begin
      control_error_reg <= 1'b0;
    end else if (release_ctx || (job_state == JOB_STOP)) begin
      control_error_reg <= 1'b0;
    end else if (control_split && (pool_reg == POOL_BUSY)) begin
      control_error_reg <= 1'b1;
    end
  end

  // DETECTIONS
  // A detection in the cycle of st_released is dropped, because the DMA has
  // already sampled ctx_drop low for that AW.
  assign running = (job_state == JOB_RUN) && !st_released;
  assign abort_hit = abort_job || (abort_pending_reg && abort_copy_reg);
  assign fault_hit = det_ecc || det_range || det_residue || det_verify || expired_reg || control_error_reg;
  assign any_hit = abort_hit || fault_hit;
  assign drain_ok = stop_seen_reg && seq_drained && !dma_busy;

  // A staged word that cannot be corrected after release cannot hold back the
  // burst, so the job ends FAULT_ECC once the burst is over. A stop without a
  // recorded cause is taken as a watchdog detection, so OK comes only from the
  // release path.
  assign late_hit = (job_state == JOB_OUT) && det_stage;
  assign orphan = (job_state == JOB_STOP) && (status_reg == `OZP_ST_OK);

  // A fault in the first attempt restarts the job. An abort ends it at once.
  assign fault_status = (status_reg >= `OZP_ST_FAULT_RESIDUE) &&
      (status_reg <= `OZP_ST_FAULT_WATCHDOG);
  assign restart = drain_ok && fault_status && !second_reg && !late_reg && !abort_hit;

  // JOB
  always @(*) begin
    job_next    = job_state;
    status_next = status_reg;
    case (job_state)
      JOB_IDLE, JOB_RETRY: begin
        if ((job_state == JOB_RETRY) && abort_hit) begin
          job_next    = JOB_STOP;
          status_next = `OZP_ST_ABORTED;
        end else if (wd_start) begin
          job_next    = JOB_RUN;
          status_next = `OZP_ST_OK;
        end
      end
      JOB_RUN: begin
        if (st_released) begin
          job_next = JOB_OUT;
        end else if (any_hit) begin
          job_next = JOB_STOP;
          if (abort_hit) status_next = `OZP_ST_ABORTED;
          else if (det_ecc) status_next = `OZP_ST_FAULT_ECC;
          else if (det_range) status_next = `OZP_ST_FAULT_RANGE;
          else if (det_residue) status_next = `OZP_ST_FAULT_RESIDUE;
          else if (det_verify) status_next = `OZP_ST_FAULT_VERIFY;
          else status_next = `OZP_ST_FAULT_WATCHDOG;
        end
      end
      JOB_OUT: begin
        if (det_stage) begin
          job_next    = JOB_STOP;
          status_next = `OZP_ST_FAULT_ECC;
        end
      end
      JOB_STOP: begin
        // An abort during the drain wins over the fault, so the job is not restarted.
        if (orphan) status_next = `OZP_ST_FAULT_WATCHDOG;
        if (abort_hit && !late_reg) status_next = `OZP_ST_ABORTED;
        if (restart) job_next = JOB_RETRY;
        else if (drain_ok) job_next = JOB_END;
      end
      JOB_END: ;
      default: job_next = JOB_STOP;
    endcase
    if (release_ctx) job_next = JOB_IDLE;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      job_reg           <= JOB_IDLE;
      job_copy_reg      <= JOB_IDLE;
      job_parity_reg    <= 1'b0;
      status_reg        <= `OZP_ST_OK;
      stop_seen_reg     <= 1'b0;
      abort_pending_reg <= 1'b0;
      abort_copy_reg    <= 1'b0;
      end_reg           <= 1'b0;
      retry_reg         <= 1'b0;
      second_reg        <= 1'b0;
      late_reg          <= 1'b0;
    end else begin
      job_reg        <= job_next;
      job_copy_reg   <= job_next;
      job_parity_reg <= ^job_next;
      status_reg     <= status_next;
      stop_seen_reg  <= (job_state == JOB_STOP) && (job_next == JOB_STOP);
      end_reg        <= (job_state == JOB_STOP) && drain_ok && !restart && !release_ctx;
      retry_reg      <= (job_state == JOB_STOP) && restart && !release_ctx;

      if (release_ctx || (job_state == JOB_IDLE)) begin
        second_reg <= 1'b0;
      end else if ((job_state == JOB_STOP) && restart) begin
        second_reg <= 1'b1;
      end

      if (release_ctx || (job_state == JOB_IDLE)) begin
        late_reg <= 1'b0;
      end else if (late_hit) begin
        late_reg <= 1'b1;
      end

      // An abort before the sequencer has started the job is held until wd_start.
      if (release_ctx || (job_state != JOB_IDLE)) begin
        abort_pending_reg <= 1'b0;
        abort_copy_reg    <= 1'b0;
      end else if (abort_job && (pool_reg == POOL_BUSY)) begin
        abort_pending_reg <= 1'b1;
        abort_copy_reg    <= 1'b1;
      end
    end
  end

  assign stop       = (job_state == JOB_STOP);
  assign retry      = retry_reg;
  assign end_job    = end_reg;
  assign end_status = status_reg;

  // RESULT RELEASE
  always @(posedge clk) begin
    if (!rst_n) begin
      grant_reg   <= 1'b0;
      granted_reg <= 1'b0;
    end else begin
      grant_reg <= running && !any_hit && rel_req && !granted_reg;
      if ((job_state == JOB_IDLE) || (job_state == JOB_RETRY)) begin
        granted_reg <= 1'b0;
      end else if (running && !any_hit && rel_req) begin
        granted_reg <= 1'b1;
      end
    end
  end

  assign rel_grant = grant_reg;

  // WATCHDOG
  // Before wd_start the bound register holds the allowance of the attempt's
  // bursts so far, from the allocation or from the stop that leads to the
  // retry. wd_start adds it, with a burst of the same cycle, to the new bound.
  // Both start sums are formed and dma_burst only picks one, because it comes
  // late in the cycle from the DMA's request arbitration.
  assign bound_sum   = {1'b0, bound_reg} + {1'b0, wd_allow};
  assign start_plain = {1'b0, wd_bound} + {1'b0, bound_reg};
  assign start_burst = {2'b0, wd_bound} + {2'b0, bound_reg} + {2'b0, wd_allow};
  assign start_bound = dma_burst ?
      ((start_burst[33:32] != 2'd0) ? 32'hffff_ffff : start_burst[31:0]) :
      (start_plain[32] ? 32'hffff_ffff : start_plain[31:0]);

  always @(posedge clk) begin
    if (!rst_n) begin
      count_reg   <= 32'd0;
      bound_reg   <= 32'd0;
      expired_reg <= 1'b0;
    end else begin
      if (wd_start && ((job_state == JOB_IDLE) || (job_state == JOB_RETRY))) begin
        count_reg <= 32'd0;
        bound_reg <= start_bound;
      end else begin
        if ((job_state == JOB_RUN) && wd_count_en && !expired_reg) begin
          count_reg <= count_reg + 32'd1;
        end
        if (alloc || (job_state == JOB_STOP)) begin
          bound_reg <= 32'd0;
        end else if (dma_burst) begin
          bound_reg <= bound_sum[32] ? 32'hffff_ffff : bound_sum[31:0];
        end
      end
      expired_reg <= (job_state == JOB_RUN) && (count_reg > bound_reg);
    end
  end

  // EVENTS
  // A failed attempt counts once, in the counter of the detection that gives
  // its status, and every counted detection sets FAULT, also one that meets
  // an abort. Detections while the context is stopped are not counted.
  // Double-bit errors are counted per read elsewhere.
  always @(posedge clk) begin
    if (!rst_n) begin
      ev_reg <= 6'd0;
    end else begin
      ev_reg[0] <= running && !det_ecc && !det_range && det_residue;
      ev_reg[1] <= running && !det_ecc && det_range;
      ev_reg[2] <= running && !det_ecc && !det_range && !det_residue && det_verify;
      ev_reg[3] <= (running && !det_ecc && !det_range && !det_residue && !det_verify &&
                    (expired_reg || control_error_reg)) || orphan;
      ev_reg[4] <= (running && fault_hit) || late_hit || orphan;
      ev_reg[5] <= retry_reg;
    end
  end

  assign ev_residue = ev_reg[0];
  assign ev_range   = ev_reg[1];
  assign ev_verify  = ev_reg[2];
  assign ev_wdog    = ev_reg[3];
  assign ev_fault   = ev_reg[4];
  assign ev_retry   = ev_reg[5];

endmodule
