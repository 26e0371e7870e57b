// Functional cover points of the top level, bound into ozp_pka.
`include "ozp_defs.vh"

module ozp_cover (
    input wire clk,
    input wire rst_n,

    // REGISTER SLAVE AND INTERRUPT
    input wire s_axil_awvalid,
    input wire s_axil_arvalid,
    input wire irq,
    input wire init_done,

    // RINGS
    input wire                                 rings_idle,
    input wire [            `OZP_NUM_RING-1:0] ring_enable,
    input wire [            `OZP_NUM_RING-1:0] ring_busy,
    input wire [            `OZP_NUM_RING-1:0] ring_abort,
    input wire [            `OZP_NUM_RING-1:0] ring_reset_done,
    input wire [            `OZP_NUM_RING-1:0] ev_comp,
    input wire [`OZP_NUM_RING*`OZP_LOG2_W-1:0] ring_sq_log2,
    input wire [`OZP_NUM_RING*`OZP_LOG2_W-1:0] ring_cq_log2,
    input wire [ `OZP_NUM_RING*`OZP_PTR_W-1:0] ring_sq_head,
    input wire [ `OZP_NUM_RING*`OZP_PTR_W-1:0] ring_sq_tail,
    input wire [ `OZP_NUM_RING*`OZP_PTR_W-1:0] ring_cq_head,
    input wire [ `OZP_NUM_RING*`OZP_PTR_W-1:0] ring_cq_tail,
    input wire                                 select_both,

    // CONTEXTS
    input wire                    ctx_alloc,
    input wire [  `OZP_CTX_W-1:0] ctx_alloc_id,
    input wire                    ctx_release,
    input wire [  `OZP_CTX_W-1:0] ctx_release_id,
    input wire [`OZP_NUM_CTX-1:0] ctx_abort,

    // JOBS
    input wire                   job_valid,
    input wire                   job_ready,
    input wire [`OZP_DESC_W-1:0] job_desc,
    input wire                   done_valid,
    input wire                   done_ready,
    input wire [            7:0] done_status,
    input wire                   done_retried,

    // BUS RESPONSES
    input wire       desc_rsp_valid,
    input wire       desc_rsp_err,
    input wire       ld_rsp_valid,
    input wire       ld_rsp_err,
    input wire       st_rsp_valid,
    input wire [1:0] st_rsp_status,
    input wire       cpl_rsp_valid,
    input wire       cpl_rsp_err,

    // DETECTIONS
    input wire [ `OZP_NUM_SLOT-1:0] arr_det_valid,
    input wire [ 2*`OZP_NUM_SLOT-1:0] arr_det_code,
    input wire [ `OZP_NUM_SLOT-1:0] arr_flush,
    input wire [ `OZP_NUM_SLOT-1:0] arr_slot_free,
    input wire                      alu_det_valid,
    input wire [  `OZP_NUM_CTX-1:0] det_verify,
    input wire [  `OZP_NUM_CTX-1:0] ded_ctx,
    input wire [               2:0] ev_ecc_cor,
    input wire [               2:0] ev_wdog,
    input wire [  `OZP_NUM_CTX-1:0] fm_retry
);

  localparam NR = `OZP_NUM_RING;
  localparam NC = `OZP_NUM_CTX;
  localparam PW = `OZP_PTR_W;
  localparam LW = `OZP_LOG2_W;

  // JOB FIELDS
  wire       job_take = job_valid && job_ready;
  wire       done_take = done_valid && done_ready;
  wire [7:0] opcode = job_desc[`OZP_D_OPCODE];
  wire [7:0] flags = job_desc[`OZP_D_FLAGS];
  wire [7:0] window = job_desc[`OZP_D_WINDOW];
  wire [15:0] n_words = job_desc[`OZP_D_NWORDS];
  wire [15:0] p_words = job_desc[`OZP_D_PWORDS];
  wire [15:0] q_words = job_desc[`OZP_D_QWORDS];
  wire       fold = flags[`OZP_FLAG_FOLD];
  wire       exp_op = (opcode == `OZP_OP_MODEXP) || (opcode == `OZP_OP_CRT) ||
                      (opcode == `OZP_OP_MULTIEXP);

  // LIVE CONTEXTS
  // Set at allocation and cleared at release, as the ring manager hands them out.
  reg [NC-1:0] ctx_live_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      ctx_live_reg <= {NC{1'b0}};
    end else begin
      if (ctx_alloc) ctx_live_reg[ctx_alloc_id] <= 1'b1;
      if (ctx_release) ctx_live_reg[ctx_release_id] <= 1'b0;
    end
  end

  // JOB TYPES
  cp_job_modexp :
  cover property (@(posedge clk) disable iff (!rst_n) job_take && opcode == `OZP_OP_MODEXP && !fold);
  cp_job_crt :
  cover property (@(posedge clk) disable iff (!rst_n) job_take && opcode == `OZP_OP_CRT);
  cp_job_multiexp :
  cover property (@(posedge clk) disable iff (!rst_n) job_take && opcode == `OZP_OP_MULTIEXP && !fold);
  cp_job_modmul :
  cover property (@(posedge clk) disable iff (!rst_n) job_take && opcode == `OZP_OP_MODMUL && !fold);
  cp_job_fold_modexp :
  cover property (@(posedge clk) disable iff (!rst_n) job_take && opcode == `OZP_OP_MODEXP && fold);
  cp_job_fold_multiexp :
  cover property (@(posedge clk) disable iff (!rst_n) job_take && opcode == `OZP_OP_MULTIEXP && fold);
  cp_job_fold_modmul :
  cover property (@(posedge clk) disable iff (!rst_n) job_take && opcode == `OZP_OP_MODMUL && fold);

  // WINDOW WIDTHS AND SIZES
  genvar w;
  generate
    for (w = 1; w <= `OZP_MAX_WIN; w = w + 1) begin : g_window
      cp_job_window :
      cover property (@(posedge clk) disable iff (!rst_n) job_take && exp_op && window == 8'(w));
    end
  endgenerate

  cp_job_one_word :
  cover property (@(posedge clk) disable iff (!rst_n) job_take && opcode == `OZP_OP_MODEXP && n_words == 16'd1);
  cp_job_max_words :
  cover property (@(posedge clk) disable iff (!rst_n)
      job_take && opcode == `OZP_OP_MODEXP && n_words == 16'(`OZP_MAX_S));
  cp_job_r2_absent :
  cover property (@(posedge clk) disable iff (!rst_n) job_take && !flags[`OZP_FLAG_R2N]);
  cp_job_r2_supplied :
  cover property (@(posedge clk) disable iff (!rst_n) job_take && flags[`OZP_FLAG_R2N]);
  cp_job_crt_unequal :
  cover property (@(posedge clk) disable iff (!rst_n)
      job_take && opcode == `OZP_OP_CRT && p_words != q_words);

  // COMPLETION STATUSES
  genvar s;
  generate
    for (s = 0; s <= 32'(`OZP_ST_ABORTED); s = s + 1) begin : g_status
      cp_done_status :
      cover property (@(posedge clk) disable iff (!rst_n) done_take && done_status == 8'(s));
    end
  endgenerate

  cp_done_retried_ok :
  cover property (@(posedge clk) disable iff (!rst_n)
      done_take && done_retried && done_status == `OZP_ST_OK);
  cp_done_retried_fault :
  cover property (@(posedge clk) disable iff (!rst_n)
      done_take && done_retried && done_status != `OZP_ST_OK);

  // DETECTIONS
  cp_det_residue :
  cover property (@(posedge clk) disable iff (!rst_n)
      (arr_det_valid[0] && arr_det_code[1:0] == `OZP_DET_RESIDUE) ||
      (arr_det_valid[1] && arr_det_code[3:2] == `OZP_DET_RESIDUE));
  cp_det_range :
  cover property (@(posedge clk) disable iff (!rst_n)
      (arr_det_valid[0] && arr_det_code[1:0] == `OZP_DET_RANGE) ||
      (arr_det_valid[1] && arr_det_code[3:2] == `OZP_DET_RANGE));
  cp_det_length :
  cover property (@(posedge clk) disable iff (!rst_n)
      (arr_det_valid[0] && arr_det_code[1:0] == `OZP_DET_LENGTH) ||
      (arr_det_valid[1] && arr_det_code[3:2] == `OZP_DET_LENGTH));
  cp_det_alu :
  cover property (@(posedge clk) disable iff (!rst_n) alu_det_valid);
  cp_det_verify :
  cover property (@(posedge clk) disable iff (!rst_n) det_verify != {NC{1'b0}});
  cp_ecc_corrected :
  cover property (@(posedge clk) disable iff (!rst_n) ev_ecc_cor != 3'd0);
  cp_ecc_double :
  cover property (@(posedge clk) disable iff (!rst_n) ded_ctx != {NC{1'b0}});
  cp_ecc_double_four_live :
  cover property (@(posedge clk) disable iff (!rst_n) ded_ctx != {NC{1'b0}} && &ctx_live_reg);
  cp_watchdog :
  cover property (@(posedge clk) disable iff (!rst_n) ev_wdog != 3'd0);
  cp_retry :
  cover property (@(posedge clk) disable iff (!rst_n) fm_retry != {NC{1'b0}});
  cp_slot_flush :
  cover property (@(posedge clk) disable iff (!rst_n) arr_flush != {`OZP_NUM_SLOT{1'b0}});

  // CONTEXTS AND SLOTS
  cp_ctx_four_live :
  cover property (@(posedge clk) disable iff (!rst_n) &ctx_live_reg);
  cp_slots_both_busy :
  cover property (@(posedge clk) disable iff (!rst_n) arr_slot_free == {`OZP_NUM_SLOT{1'b0}});

  // RINGS
  genvar r;
  generate
    for (r = 0; r < NR; r = r + 1) begin : g_ring
      wire [PW-1:0] sq_mask = ~({PW{1'b1}} << ring_sq_log2[r*LW+:LW]);
      wire [PW-1:0] cq_mask = ~({PW{1'b1}} << ring_cq_log2[r*LW+:LW]);
      wire          sq_pending = |((ring_sq_head[r*PW+:PW] ^ ring_sq_tail[r*PW+:PW]) & sq_mask);
      wire          cq_full = ((ring_cq_tail[r*PW+:PW] + 1'b1) & cq_mask) == ring_cq_head[r*PW+:PW];

      cp_ring_completion :
      cover property (@(posedge clk) disable iff (!rst_n) ev_comp[r]);
      cp_ring_cq_full :
      cover property (@(posedge clk) disable iff (!rst_n) ring_enable[r] && sq_pending && cq_full);
    end
  endgenerate

  cp_ring_both_classes :
  cover property (@(posedge clk) disable iff (!rst_n) select_both);
  cp_ring_abort_busy :
  cover property (@(posedge clk) disable iff (!rst_n) (ring_abort & ring_busy) != {NR{1'b0}});
  cp_ring_abort_job :
  cover property (@(posedge clk) disable iff (!rst_n) ctx_abort != {NC{1'b0}});
  cp_ring_reset :
  cover property (@(posedge clk) disable iff (!rst_n) ring_reset_done != {NR{1'b0}});

  // BUS ERRORS
  cp_bus_desc_error :
  cover property (@(posedge clk) disable iff (!rst_n) desc_rsp_valid && desc_rsp_err);
  cp_bus_load_error :
  cover property (@(posedge clk) disable iff (!rst_n) ld_rsp_valid && ld_rsp_err);
  cp_bus_store_error :
  cover property (@(posedge clk) disable iff (!rst_n) st_rsp_valid && st_rsp_status == `OZP_DST_BUS);
  cp_bus_cpl_error :
  cover property (@(posedge clk) disable iff (!rst_n) cpl_rsp_valid && cpl_rsp_err);

  // RESET AND INTERRUPT
  // No disable here, because these points are about the reset itself.
  cp_reset_busy :
  cover property (@(posedge clk) !rings_idle ##1 !rst_n);
  cp_reset_first_access :
  cover property (@(posedge clk) !rst_n ##1 rst_n && (s_axil_awvalid || s_axil_arvalid));
  cp_init_done :
  cover property (@(posedge clk) disable iff (!rst_n) !init_done ##1 init_done);
  cp_irq :
  cover property (@(posedge clk) disable iff (!rst_n) !irq ##1 irq);

endmodule

bind ozp_pka ozp_cover u_cover (
    .clk            (clk),
    .rst_n          (rst_n),
    .s_axil_awvalid (s_axil_awvalid),
    .s_axil_arvalid (s_axil_arvalid),
    .irq            (irq),
    .init_done      (init_done),
    .rings_idle     (rings_idle),
    .ring_enable    (ring_enable),
    .ring_busy      (ring_busy),
    .ring_abort     (ring_abort),
    .ring_reset_done(ring_reset_done),
    .ev_comp        (ev_comp),
    .ring_sq_log2   (ring_sq_log2),
    .ring_cq_log2   (ring_cq_log2),
    .ring_sq_head   (ring_sq_head),
    .ring_sq_tail   (ring_sq_tail),
    .ring_cq_head   (ring_cq_head),
    .ring_cq_tail   (ring_cq_tail),
    .select_both    (u_ring_mgr.select && u_ring_mgr.high_any && u_ring_mgr.low_any),
    .ctx_alloc      (ctx_alloc),
    .ctx_alloc_id   (ctx_alloc_id),
    .ctx_release    (ctx_release),
    .ctx_release_id (ctx_release_id),
    .ctx_abort      (ctx_abort),
    .job_valid      (job_valid),
    .job_ready      (job_ready),
    .job_desc       (job_desc),
    .done_valid     (done_valid),
    .done_ready     (done_ready),
    .done_status    (done_status),
    .done_retried   (done_retried),
    .desc_rsp_valid (desc_rsp_valid),
    .desc_rsp_err   (desc_rsp_err),
    .ld_rsp_valid   (ld_rsp_valid),
    .ld_rsp_err     (ld_rsp_err),
    .st_rsp_valid   (st_rsp_valid),
    .st_rsp_status  (st_rsp_status),
    .cpl_rsp_valid  (cpl_rsp_valid),
    .cpl_rsp_err    (cpl_rsp_err),
    .arr_det_valid  (arr_det_valid),
    .arr_det_code   (arr_det_code),
    .arr_flush      (arr_flush),
    .arr_slot_free  (arr_slot_free),
    .alu_det_valid  (alu_rsp_valid && alu_rsp_det),
    .det_verify     (seq_det_verify),
    .ded_ctx        (ded_ctx),
    .ev_ecc_cor     (ev_ecc_cor),
    .ev_wdog        (ev_wdog),
    .fm_retry       (fm_retry)
);
