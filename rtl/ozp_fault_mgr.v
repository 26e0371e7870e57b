// Fault manager: context pool, scrub, watchdogs, detections and result release.
`include "ozp_defs.vh"

module ozp_fault_mgr (
    input  wire                                clk,
    input  wire                                rst_n,
    // context pool
    output wire [            `OZP_NUM_CTX-1:0] ctx_clean,
    input  wire                                ctx_alloc,
    input  wire [              `OZP_CTX_W-1:0] ctx_alloc_id,
    input  wire                                ctx_release,
    input  wire [              `OZP_CTX_W-1:0] ctx_release_id,
    input  wire [            `OZP_NUM_CTX-1:0] ctx_abort,
    output wire                                init_done,
    output wire [            `OZP_NUM_CTX-1:0] scrub_req,
    input  wire [            `OZP_NUM_CTX-1:0] scrub_done,
    input  wire [            `OZP_NUM_CTX-1:0] scrub_busy,
    // detections
    input  wire [            `OZP_NUM_CTX-1:0] ded_ctx,
    input  wire [           `OZP_NUM_SLOT-1:0] arr_det_valid,
    input  wire [         2*`OZP_NUM_SLOT-1:0] arr_det_code,
    input  wire [`OZP_NUM_SLOT*`OZP_CTX_W-1:0] arr_slot_ctx,
    input  wire                                alu_det_valid,
    input  wire                                alu_det_range,
    input  wire [              `OZP_CTX_W-1:0] alu_det_ctx,
    input  wire [            `OZP_NUM_CTX-1:0] det_verify,
    // watchdog
    input  wire [                        31:0] cfg_wd_allow,
    input  wire                                wd_start,
    input  wire [              `OZP_CTX_W-1:0] wd_start_ctx,
    input  wire [                        31:0] wd_bound,
    input  wire [            `OZP_NUM_CTX-1:0] wd_count_en,
    input  wire [            `OZP_NUM_CTX-1:0] dma_burst,
    input  wire [            `OZP_NUM_CTX-1:0] dma_ctx_busy,
    input  wire [            `OZP_NUM_CTX-1:0] st_released,
    input  wire [            `OZP_NUM_CTX-1:0] st_res_err,
    input  wire [            `OZP_NUM_CTX-1:0] st_stage_ded,
    // stop, drain and end
    output wire [            `OZP_NUM_CTX-1:0] fm_stop,
    output wire [            `OZP_NUM_CTX-1:0] ctx_drop,
    input  wire [            `OZP_NUM_CTX-1:0] seq_drained,
    output wire [            `OZP_NUM_CTX-1:0] fm_retry,
    output wire [            `OZP_NUM_CTX-1:0] fm_end,
    output wire [          8*`OZP_NUM_CTX-1:0] fm_end_status,
    input  wire [            `OZP_NUM_CTX-1:0] rel_req,
    output wire [            `OZP_NUM_CTX-1:0] rel_grant,
    // counter events
    output wire [                         2:0] ev_ecc_unc,
    output wire [                         2:0] ev_residue,
    output wire [                         2:0] ev_range,
    output wire [                         2:0] ev_verify,
    output wire [                         2:0] ev_wdog,
    output wire [                         2:0] ev_retry,
    output wire                                ev_fault
);

  localparam NC = `OZP_NUM_CTX;
  localparam NS = `OZP_NUM_SLOT;
  localparam CW = `OZP_CTX_W;

  reg     [NC-1:0] det_range;
  reg     [NC-1:0] det_residue;
  reg     [NC-1:0] scrubbed_reg;  // scrubbed once since reset
  reg              init_done_reg;
  wire    [NC-1:0] pool_clean;
  reg     [   2:0] ev_ecc_unc_reg;
  wire    [NC-1:0] ctx_ev_residue;
  wire    [NC-1:0] ctx_ev_range;
  wire    [NC-1:0] ctx_ev_verify;
  wire    [NC-1:0] ctx_ev_wdog;
  wire    [NC-1:0] ctx_ev_fault;
  wire    [NC-1:0] ctx_ev_retry;
  integer          s;
  integer          c;

  // DETECTION DECODE
  always @(*) begin
    for (c = 0; c < NC; c = c + 1) begin
      det_range[c] = alu_det_valid && alu_det_range && (alu_det_ctx == c[CW-1:0]);
      det_residue[c] = (alu_det_valid && !alu_det_range && (alu_det_ctx == c[CW-1:0])) ||
          st_res_err[c];
      for (s = 0; s < NS; s = s + 1) begin
        if (arr_det_valid[s] && (arr_slot_ctx[s*CW+:CW] == c[CW-1:0])) begin
          if (arr_det_code[s*2+:2] == `OZP_DET_RANGE) begin
            det_range[c] = 1'b1;
          end else begin
            det_residue[c] = 1'b1;
          end
        end
      end
    end
  end

  // CONTEXTS
  genvar g;
  generate
    for (g = 0; g < NC; g = g + 1) begin : g_ctx
      localparam [CW-1:0] ID = g;

      ozp_fault_ctx u_ctx (
          .clk        (clk),
          .rst_n      (rst_n),
          .alloc      (ctx_alloc && (ctx_alloc_id == ID)),
          .release_ctx(ctx_release && (ctx_release_id == ID)),
          .clean      (pool_clean[g]),
          .scrub_req  (scrub_req[g]),
          .scrub_done (scrub_done[g]),
          .wd_start   (wd_start && (wd_start_ctx == ID)),
          .wd_bound   (wd_bound),
          .wd_allow   (cfg_wd_allow),
          .wd_count_en(wd_count_en[g]),
          .dma_burst  (dma_burst[g]),
          .abort_job  (ctx_abort[g]),
          .det_ecc    (ded_ctx[g] || st_stage_ded[g]),
          .det_stage  (st_stage_ded[g]),
          .det_range  (det_range[g]),
          .det_residue(det_residue[g]),
          .det_verify (det_verify[g]),
          .st_released(st_released[g]),
          .seq_drained(seq_drained[g]),
          .dma_busy   (dma_ctx_busy[g]),
          .rel_req    (rel_req[g]),
          .rel_grant  (rel_grant[g]),
          .stop       (fm_stop[g]),
          .retry      (fm_retry[g]),
          .end_job    (fm_end[g]),
          .end_status (fm_end_status[8*g+:8]),
          .ev_residue (ctx_ev_residue[g]),
          .ev_range   (ctx_ev_range[g]),
          .ev_verify  (ctx_ev_verify[g]),
          .ev_wdog    (ctx_ev_wdog[g]),
          .ev_retry   (ctx_ev_retry[g]),
          .ev_fault   (ctx_ev_fault[g])
      );
    end
  endgenerate

  // A context is offered only while the store is not scrubbing it, so a flip
  // of the pool state cannot hand out a context in the middle of its scrub.
  assign ctx_clean = pool_clean & ~scrub_busy;
  assign ctx_drop  = fm_stop;

  // INIT
  always @(posedge clk) begin
    if (!rst_n) begin
      scrubbed_reg  <= {NC{1'b0}};
      init_done_reg <= 1'b0;
    end else begin
      scrubbed_reg  <= scrubbed_reg | scrub_done;
      init_done_reg <= init_done_reg || (&scrubbed_reg);
    end
  end

  assign init_done = init_done_reg;

  // EVENTS
  // Several contexts can fail in one cycle, so each event is a count.
  function [2:0] count4;
    input [NC-1:0] bits;
    begin
      count4 = {2'd0, bits[0]} + {2'd0, bits[1]} + {2'd0, bits[2]} + {2'd0, bits[3]};
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      ev_ecc_unc_reg <= 3'd0;
    end else begin
      ev_ecc_unc_reg <= count4(ded_ctx | st_stage_ded);
    end
  end

  assign ev_ecc_unc = ev_ecc_unc_reg;
  assign ev_residue = count4(ctx_ev_residue);
  assign ev_range   = count4(ctx_ev_range);
  assign ev_verify  = count4(ctx_ev_verify);
  assign ev_wdog    = count4(ctx_ev_wdog);
  assign ev_retry   = count4(ctx_ev_retry);
  assign ev_fault   = |ctx_ev_fault;

endmodule
