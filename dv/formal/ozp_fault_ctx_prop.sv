// Harness of one fault-manager context: scrub before reuse, and the watchdog stops a job once it counts past its bound and never before.
`include "ozp_defs.vh"

module ozp_fault_ctx_prop #(
    parameter CHECK_WDOG = 0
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
    input wire        det_stage,
    input wire        st_released,
    input wire        seq_drained,
    input wire        dma_busy,
    input wire        rel_req
);

  wire       clean;
  wire       scrub_req;
  wire       rel_grant;
  wire       stop;
  wire       retry;
  wire       end_job;
  wire [7:0] end_status;
  wire [5:0] events;

  reg        init_reg = 1'b1;
  reg        dirty_reg;  // released or reset, no scrub finished since
  reg        pending_reg;  // scrub requested and not finished
  reg        owned_reg;  // allocated and not yet released
  reg        may_start_reg;  // allocated or restarted, not yet started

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
      .det_stage  (det_stage),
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

  // ENVIRONMENT
  // The store answers only a scrub it was asked for, the ring manager
  // allocates only a clean context and releases only one it owns.
  always @(posedge clk) begin
    init_reg <= 1'b0;
    if (!rst_n) begin
      dirty_reg   <= 1'b1;
      pending_reg <= 1'b0;
      owned_reg   <= 1'b0;
    end else begin
      if (release_ctx) begin
        dirty_reg <= 1'b1;
      end else if (scrub_done) begin
        dirty_reg <= 1'b0;
      end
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
    end
  end

  always @(*) begin
    assume (rst_n == !init_reg);
    assume (!scrub_done || pending_reg);
    assume (!alloc || clean);
    assume (!release_ctx || owned_reg);
    assume (!(alloc && release_ctx));
    assume (!wd_start || may_start_reg);
  end

  // The watchdog proof runs with short bounds and at most three short
  // allowances before each start, so the count stays small.
  reg [1:0] early_bursts_reg;
  reg [7:0] early_reg;  // allowance of the bursts before the start

  always @(*) begin
    if (CHECK_WDOG) begin
      assume (wd_bound < 32'd64);
      assume (wd_allow < 32'd16);
      assume (!dma_burst || (may_start_reg && (early_bursts_reg != 2'd3)));
    end
  end

  always @(posedge clk) begin
    if (!rst_n || alloc || release_ctx || stop || wd_start) begin
      early_bursts_reg <= 2'd0;
      early_reg        <= 8'd0;
    end else if (dma_burst) begin
      early_bursts_reg <= early_bursts_reg + 2'd1;
      early_reg        <= early_reg + wd_allow[7:0];
    end
  end

  // COUNTED CYCLES
  // Cycles counted since the job's last start while it is neither stopped,
  // released nor handed back.
  reg        active_reg;
  reg [31:0] bound_reg;
  reg [31:0] counted_reg;

  always @(posedge clk) begin
    if (!rst_n || release_ctx || wd_start || stop) begin
      may_start_reg <= 1'b0;
    end else if (alloc || retry) begin
      may_start_reg <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || release_ctx || stop || st_released || end_job) begin
      active_reg  <= 1'b0;
      counted_reg <= 32'd0;
    end else if (wd_start && !active_reg) begin
      active_reg  <= 1'b1;
      bound_reg   <= wd_bound + {24'd0, early_reg} + (dma_burst ? wd_allow : 32'd0);
      counted_reg <= 32'd0;
    end else if (active_reg && wd_count_en) begin
      counted_reg <= counted_reg + 32'd1;
    end
  end

  // PROPERTIES
  always @(*) begin
    if (!init_reg) begin
      assert (!clean || !dirty_reg);
      assert (!clean || !owned_reg);
      assert (!(scrub_req && owned_reg));
    end
    if (CHECK_WDOG && !init_reg && rst_n) begin
      assert (!active_reg || (counted_reg <= bound_reg + 32'd3));
      assert (!(active_reg && u_dut.expired_reg) || (counted_reg > bound_reg));
    end
  end

endmodule
