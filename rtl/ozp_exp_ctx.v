// Job control of one context: states, loads, argument checks, result store and drain.
`include "ozp_defs.vh"

module ozp_exp_ctx #(
    parameter POS_W = 12
) (
    input wire                  clk,
    input wire                  rst_n,
    input wire [`OZP_CTX_W-1:0] ctx,    // context number, a constant in the sequencer

    // JOB
    input  wire                   job_start,
    input  wire [`OZP_DESC_W-1:0] job_desc,
    output wire                   idle,
    output wire                   done_req,
    output wire [            7:0] done_status,
    output wire                   done_retried,
    input  wire                   done_taken,

    // WATCHDOG
    output wire        wd_req,
    output wire [31:0] wd_bound,
    input  wire        wd_taken,
    output wire        wd_count_en,
    input  wire        dma_ld_other,  // the DMA's oldest load is another context's
    input  wire        dma_st_other,  // the DMA's store in progress is another context's
    input  wire        ld_rsp_other,
    input  wire        st_rsp_other,
    input  wire        dma_det,  // a residue detection held in the DMA

    // OPERAND LOADS
    output wire                    ld_req,
    output wire [ `OZP_AXI_AW-1:0] ld_haddr,
    output wire [             9:0] ld_bytes,
    output wire [`OZP_SADDR_W-1:0] ld_dst,
    output wire [  `OZP_LEN_W-1:0] ld_words,
    input  wire                    ld_taken,
    input  wire                    ld_rsp,
    input  wire                    ld_rsp_err,

    // RESULT STORE
    output wire                    st_req,
    output wire [`OZP_SADDR_W-1:0] st_src,
    output wire [  `OZP_LEN_W-1:0] st_words,
    output wire [ `OZP_AXI_AW-1:0] st_haddr,
    output wire                    st_haddr_par,
    output wire [             9:0] st_bytes,
    output wire [    `OZP_RES_W:0] st_res,         // {valid, residue}
    input  wire                    st_taken,
    input  wire                    st_rsp,
    input  wire [             1:0] st_rsp_status,
    input  wire                    dma_busy,

    // ALU
    output wire                      alu_req,
    output wire [ `OZP_ALU_OP_W-1:0] alu_op,
    output wire [    `OZP_LEN_W-1:0] alu_len,
    output wire [`OZP_ALU_ARG_W-1:0] alu_arg,
    output wire [  `OZP_SADDR_W-1:0] alu_x,
    output wire [  `OZP_SADDR_W-1:0] alu_y,
    output wire [  `OZP_SADDR_W-1:0] alu_m,
    output wire [  `OZP_SADDR_W-1:0] alu_dst,
    input  wire                      alu_taken,
    input  wire                      alu_accept,
    input  wire                      alu_rsp,
    input  wire [     `OZP_AF_W-1:0] alu_rsp_flags,
    input  wire [    `OZP_RES_W-1:0] alu_rsp_res,

    // ARRAY SLOTS, ONE PER CHAIN ENGINE
    output wire [              1:0] slot_req,
    input  wire [              1:0] slot_grant,
    input  wire                     slot_grant_id,
    input  wire [`OZP_NUM_SLOT-1:0] slot_idle,
    output wire [              1:0] cmd_req,
    output wire [2*`OZP_ACMD_W-1:0] cmd_data,
    input  wire [              1:0] cmd_taken,
    input  wire [              1:0] chain_done,
    output wire [              1:0] flush_req,
    input  wire [              1:0] flush_taken,

    // EXPONENT WINDOWS, ONE PER CHAIN ENGINE
    output wire [                   1:0] win_req,
    output wire [           2*POS_W-1:0] win_pos,
    output wire [2*(`OZP_BANK_AW+1)-1:0] win_base,
    input  wire [                   1:0] win_taken,
    input  wire [                   1:0] win_rsp,
    input  wire [      `OZP_MAX_WIN-1:0] win_bits,
    input  wire                          win_check,

    // FAULT MANAGER
    input  wire       fm_stop,
    input  wire       fm_end,
    input  wire       fm_retry,
    input  wire [7:0] fm_end_status,
    output wire       seq_drained,
    output wire       rel_req,
    input  wire       rel_grant,
    output wire       det_verify,
    output wire       det_desc
);

  localparam LW = `OZP_LEN_W;
  localparam SW = `OZP_SADDR_W;

  // JOB STATES
  localparam S_IDLE = 5'd0;
  localparam S_DECODE = 5'd1;
  localparam S_PREP = 5'd2;
  localparam S_BOUND = 5'd3;
  localparam S_WDOG = 5'd4;
  localparam S_LOAD = 5'd5;
  localparam S_LOAD_WAIT = 5'd6;
  localparam S_CHECK = 5'd7;
  localparam S_EVAL = 5'd8;
  localparam S_RDBL = 5'd9;
  localparam S_SLOT = 5'd10;
  localparam S_CHAIN = 5'd11;
  localparam S_FINSUB = 5'd13;
  localparam S_RELEASE = 5'd14;
  localparam S_STORE = 5'd15;
  localparam S_HOLD = 5'd16;
  localparam S_DONE = 5'd17;
  localparam S_STOP = 5'd18;
  localparam S_DRAINED = 5'd19;
  localparam S_CRT = 5'd20;
  localparam S_FOLD = 5'd21;

  // LOADS EACH CHECK READS
  localparam [63:0] CRT_NEED = 64'h1111_1118_7643_2121;
  localparam [63:0] MULTI_NEED = 64'h1111_1111_1113_2541;
  localparam [63:0] PLAIN_NEED = 64'h1111_1111_1111_1231;

  // STORE ADDRESSES
  wire [SW-1:0] a_tmp2 = {ctx, 1'b0, `OZP_RG_TMP2};
  wire [SW-1:0] a_m = {ctx, 1'b1, `OZP_RG_TMP1};

  reg [4:0] state_reg;
  reg [7:0] status_reg;

  // outstanding work
  reg [3:0] ld_count_reg;
  reg loaded_reg;  // every operand of the job is in the store
  reg [`OZP_RES_W:0] st_res_reg;  // valid and residue of the result to release
  reg retried_reg;
  reg ld_err_reg;
  reg [3:0] ld_index_reg;
  reg st_out_reg;
  reg alu_sent_reg;
  reg alu_wait_reg;  // taken, not yet accepted by the ALU
  reg [3:0] alu_index_reg;
  reg n_size_bad_reg;
  reg n_even_reg;
  reg x_zero_reg;
  reg base_bad_reg;
  reg fold_bad_reg;
  reg verify_fail_reg;
  reg wd_early_reg;  // load started, watchdog not yet armed
  reg bound_ready_reg;

  // argument checks beside the loads
  reg [3:0] ld_answered_reg;  // loads of this attempt that have answered
  reg checks_done_reg;
  reg recheck_reg;  // second pass of the list after a failure
  reg [4:0] first_fail_reg;
  reg check_det_reg;
  wire [3:0] check_need;
  reg [4:0] check_fail;
  wire [4:0] failed;  // size, even, zero exponent, base, fold form
  wire check_state;
  wire check_ready;
  wire attempt_start;
  wire eval_again;
  wire eval_differs;

  // job parameters
  wire run;
  wire modexp;
  wire multi;
  wire fold;
  wire crt;
  wire r2n;
  wire r2p;
  wire r2q;
  wire [`OZP_WIN_W-1:0] window;
  wire [LW-1:0] words;
  wire [LW-1:0] len;
  wire [LW-1:0] p_len;
  wire [LW-1:0] q_len;
  wire [`OZP_BITS_W-1:0] x_len;
  wire [`OZP_BITS_W-1:0] x_exp_bits;
  wire [`OZP_BITS_W-1:0] y_len;
  wire [`OZP_BITS_W-1:0] e_len;
  wire [3:0] squares_n;
  wire [3:0] squares_p;
  wire [3:0] squares_q;
  wire [LW-1:0] odd_n;
  wire [LW-1:0] odd_p;
  wire [LW-1:0] odd_q;
  wire [`OZP_AXI_AW-1:0] ptr_result;

  wire [7:0] check_status;
  wire ld_enable;
  wire ld_last;
  wire check_last;
  wire check_exponent;
  wire [`OZP_ALU_OP_W-1:0] chk_op;
  wire [LW-1:0] chk_len;
  wire [`OZP_ALU_ARG_W-1:0] chk_arg;
  wire [SW-1:0] chk_x;
  wire [SW-1:0] chk_m;
  wire [SW-1:0] chk_dst;

  wire eval_ok;
  wire bound_done;
  wire [31:0] bound_value;
  wire crt_done;
  wire crt_verified;
  wire fold_done;
  wire program_phase;  // CRT or FOLD program owns the ALU
  wire crt_alu_req;
  wire fold_alu_req;
  wire alu_state;
  wire running;
  reg wd_count_en_reg;  // the fault manager's count enable, one cycle late
  reg [3:0] ahead_reg;  // answers to other contexts since the last own DMA step
  wire ld_open;
  wire st_open;
  wire dma_wait;
  wire drain_clear;
  wire chain_busy;
  wire [1:0] eng_slot_wait;
  wire [1:0] eng_drained;

  // DESCRIPTOR AND JOB PARAMETERS
  ozp_exp_job u_job (
      .clk           (clk),
      .rst_n         (rst_n),
      .ctx           (ctx),
      .capture       (job_start && (state_reg == S_IDLE)),
      .decode        (state_reg == S_DECODE),
      .job_desc      (job_desc),
      .check_status  (check_status),
      .ptr_result    (ptr_result),
      .ptr_result_par(st_haddr_par),
      .run           (run),
      .modexp        (modexp),
      .multi         (multi),
      .fold          (fold),
      .crt           (crt),
      .r2n           (r2n),
      .r2p           (r2p),
      .r2q           (r2q),
      .window        (window),
      .words         (words),
      .len           (len),
      .p_len         (p_len),
      .q_len         (q_len),
      .x_len         (x_len),
      .x_exp_bits    (x_exp_bits),
      .y_len         (y_len),
      .e_len         (e_len),
      .squares_n     (squares_n),
      .squares_p     (squares_p),
      .squares_q     (squares_q),
      .odd_n         (odd_n),
      .odd_p         (odd_p),
      .odd_q         (odd_q),
      .ld_index      (ld_index_reg),
      .ld_haddr      (ld_haddr),
      .ld_bytes      (ld_bytes),
      .ld_dst        (ld_dst),
      .ld_words      (ld_words),
      .ld_enable     (ld_enable),
      .ld_last       (ld_last),
      .alu_index     (alu_index_reg),
      .chk_op        (chk_op),
      .chk_len       (chk_len),
      .chk_arg       (chk_arg),
      .chk_x         (chk_x),
      .chk_m         (chk_m),
      .chk_dst       (chk_dst),
      .check_last    (check_last),
      .check_exponent(check_exponent),
      .check_enable  (running & ~fm_stop),
      .desc_bad      (det_desc)
  );

  assign ld_req = (state_reg == S_LOAD) & ld_enable & ~fm_stop;

  // CHAINS AND PROGRAMS
  ozp_exp_chains #(
      .POS_W(POS_W)
  ) u_chains (
      .clk          (clk),
      .rst_n        (rst_n),
      .ctx          (ctx),
      .stop         (fm_stop),
      .bound_start  (state_reg == S_PREP),
      .program_start((state_reg == S_EVAL) && eval_ok),
      .chain_start  ((state_reg == S_SLOT) & ~fm_stop),
      .bound_done   (bound_done),
      .bound_value  (bound_value),
      .crt_done     (crt_done),
      .crt_verified (crt_verified),
      .fold_done    (fold_done),
      .chain_busy   (chain_busy),
      .eng_slot_wait(eng_slot_wait),
      .eng_drained  (eng_drained),
      .run          (run),
      .modexp       (modexp),
      .multi        (multi),
      .fold         (fold),
      .crt          (crt),
      .r2n          (r2n),
      .r2p          (r2p),
      .r2q          (r2q),
      .window       (window),
      .words        (words),
      .len          (len),
      .p_len        (p_len),
      .q_len        (q_len),
      .x_len        (x_len),
      .x_exp_bits   (x_exp_bits),
      .y_len        (y_len),
      .e_len        (e_len),
      .squares_n    (squares_n),
      .squares_p    (squares_p),
      .squares_q    (squares_q),
      .odd_n        (odd_n),
      .odd_p        (odd_p),
      .odd_q        (odd_q),
      .program_phase(program_phase),
      .rdbl_phase   (state_reg == S_RDBL),
      .finsub_phase (state_reg == S_FINSUB),
      .chk_op       (chk_op),
      .chk_len      (chk_len),
      .chk_arg      (chk_arg),
      .chk_x        (chk_x),
      .chk_m        (chk_m),
      .chk_dst      (chk_dst),
      .crt_alu_req  (crt_alu_req),
      .fold_alu_req (fold_alu_req),
      .alu_op       (alu_op),
      .alu_len      (alu_len),
      .alu_arg      (alu_arg),
      .alu_x        (alu_x),
      .alu_y        (alu_y),
      .alu_m        (alu_m),
      .alu_dst      (alu_dst),
      .alu_taken    (alu_taken),
      .alu_rsp      (alu_rsp),
      .alu_rsp_flags(alu_rsp_flags),
      .slot_req     (slot_req),
      .slot_grant   (slot_grant),
      .slot_grant_id(slot_grant_id),
      .slot_idle    (slot_idle),
      .cmd_req      (cmd_req),
      .cmd_data     (cmd_data),
      .cmd_taken    (cmd_taken),
      .chain_done   (chain_done),
      .flush_req    (flush_req),
      .flush_taken  (flush_taken),
      .win_req      (win_req),
      .win_pos      (win_pos),
      .win_base     (win_base),
      .win_taken    (win_taken),
      .win_rsp      (win_rsp),
      .win_bits     (win_bits),
      .win_check    (win_check)
  );

  // ALU REQUESTS
  assign program_phase = (state_reg == S_CRT) | (state_reg == S_FOLD);
  assign alu_state = (check_state & check_ready) | (state_reg == S_RDBL) | (state_reg == S_FINSUB);
  assign alu_req = ((alu_state & ~alu_sent_reg) | ((state_reg == S_CRT) & crt_alu_req) |
      ((state_reg == S_FOLD) & fold_alu_req)) & ~fm_stop;

  // RESULT STORE
  assign st_req = (state_reg == S_STORE) & ~st_out_reg & ~fm_stop;
  assign st_src = crt ? a_m : a_tmp2;
  assign st_words = words;
  assign st_haddr = ptr_result;
  assign st_bytes = {words, 3'd0};
  assign st_res = st_res_reg;
  assign rel_req = (state_reg == S_RELEASE) & ~fm_stop;
  assign det_verify = verify_fail_reg | check_det_reg;

  // every argument check passed
  assign eval_ok = ~n_size_bad_reg & ~n_even_reg & ~x_zero_reg & ~base_bad_reg & ~fold_bad_reg;

  // DRAIN
  assign drain_clear = (ld_count_reg == 4'd0) & ~st_out_reg & ~alu_sent_reg & ~dma_busy &
      (&eng_drained);

  // WATCHDOG AND STATUS OUTPUTS
  assign running = ((state_reg >= S_LOAD) && (state_reg <= S_HOLD)) || (state_reg == S_CRT) ||
      (state_reg == S_FOLD);

  // A load or store that waits behind another context's transfer in the DMA
  // stops the count. At most 15 answers to other contexts may pass between two
  // own steps of the wait, more than the channel and the DMA hold ahead of it,
  // so a wait for a request that was lost still runs into the bound.
  assign ld_open = ld_req | (ld_count_reg != 4'd0);
  assign st_open = st_req | st_out_reg;
  assign dma_wait = ((ld_open & dma_ld_other) | (st_open & dma_st_other)) & (ahead_reg != 4'd15);

  always @(posedge clk) begin
    if (!rst_n) begin
      ahead_reg <= 4'd0;
    end else if (!(ld_open | st_open) | (ld_req & ld_taken) | ld_rsp | (st_req & st_taken) | st_rsp) begin
      ahead_reg <= 4'd0;
    end else if (((ld_open & ld_rsp_other) | (st_open & st_rsp_other)) & (ahead_reg != 4'd15)) begin
      ahead_reg <= ahead_reg + 4'd1;
    end
  end

  // The enable is registered because the CRT program's ALU request is a deep
  // path and the fault manager adds a 32-bit count behind it. Counting one
  // cycle late moves no expiry by more than a cycle.
  always @(posedge clk) begin
    if (!rst_n) begin
      wd_count_en_reg <= 1'b0;
    end else begin
      wd_count_en_reg <= running & ~(|eng_slot_wait) & ~(alu_req & ~alu_sent_reg) & ~alu_wait_reg &
          ~fm_stop & ~dma_wait;
    end
  end

  assign wd_count_en = wd_count_en_reg & ~fm_stop;
  assign wd_req = ((state_reg == S_WDOG) | (wd_early_reg & bound_ready_reg)) & ~fm_stop;
  assign wd_bound = bound_value;
  assign idle = (state_reg == S_IDLE);
  assign done_req = (state_reg == S_DONE);
  assign done_status = status_reg;
  assign done_retried = retried_reg;
  assign seq_drained = (state_reg == S_DRAINED) |
      (fm_stop & ((state_reg == S_IDLE) | (state_reg == S_DONE)));

  // JOB STATE
  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg    <= S_IDLE;
      status_reg   <= `OZP_ST_OK;
      ld_index_reg <= 4'd0;
    end else begin
      case (state_reg)
        S_IDLE: begin
          if (job_start) begin
            state_reg <= S_DECODE;
          end
        end
        S_DECODE: begin
          status_reg <= check_status;
          state_reg  <= S_PREP;
        end
        S_PREP: begin
          // A job that runs loads its operands while the bound is worked out.
          if (run) begin
            ld_index_reg <= 4'd0;
            state_reg    <= S_LOAD;
          end else begin
            state_reg <= S_BOUND;
          end
        end
        S_BOUND: begin
          if (bound_done) begin
            state_reg <= S_WDOG;
          end
        end
        S_WDOG: begin
          // a retry whose load had finished starts again from the stored operands
          if (wd_taken) begin
            ld_index_reg <= 4'd0;
            if (!run) begin
              state_reg <= S_DONE;
            end else begin
              state_reg <= loaded_reg ? S_LOAD_WAIT : S_LOAD;
            end
          end
        end
        S_LOAD: begin
          if (ld_taken || !ld_enable) begin
            ld_index_reg <= ld_index_reg + 1'b1;
            if (ld_last) begin
              state_reg <= S_LOAD_WAIT;
            end
          end
        end
        S_LOAD_WAIT: begin
          // A check already sent is answered before the job ends. A failed
          // load that also holds a detection in the DMA waits for the fault
          // manager's stop, because the detection wins over the bus error.
          if ((ld_count_reg == 4'd0) && !ld_taken && !wd_early_reg) begin
            if (!ld_err_reg) begin
              state_reg <= S_CHECK;
            end else if (!alu_sent_reg && !dma_det) begin
              status_reg <= `OZP_ST_BUS_ERROR;
              state_reg  <= S_DONE;
            end
          end
        end
        S_CHECK: begin
          if (checks_done_reg) begin
            state_reg <= S_EVAL;
          end
        end
        S_EVAL: begin
          // every check has run; the first failure in order gives the status
          if (eval_again) begin
            state_reg <= S_CHECK;
          end else if (eval_differs) begin
            state_reg <= S_HOLD;
          end else if (n_size_bad_reg) begin
            status_reg <= `OZP_ST_BAD_SIZE;
            state_reg  <= S_DONE;
          end else if (n_even_reg) begin
            status_reg <= `OZP_ST_EVEN_MODULUS;
            state_reg  <= S_DONE;
          end else if (x_zero_reg) begin
            status_reg <= `OZP_ST_ZERO_EXPONENT;
            state_reg  <= S_DONE;
          end else if (base_bad_reg) begin
            status_reg <= `OZP_ST_BASE_RANGE;
            state_reg  <= S_DONE;
          end else if (fold_bad_reg) begin
            status_reg <= `OZP_ST_FOLD_FORM;
            state_reg  <= S_DONE;
          end else if (crt) begin
            state_reg <= S_CRT;
          end else if (fold) begin
            state_reg <= S_FOLD;
          end else begin
            state_reg <= r2n ? S_SLOT : S_RDBL;
          end
        end
        S_RDBL: begin
          if (alu_rsp) begin
            state_reg <= S_SLOT;
          end
        end
        S_SLOT: begin
          state_reg <= S_CHAIN;
        end
        S_CHAIN: begin
          if (!chain_busy) begin
            state_reg <= S_FINSUB;
          end
        end
        S_FOLD: begin
          if (fold_done) begin
            state_reg <= S_FINSUB;
          end
        end
        S_CRT: begin
          if (crt_done) begin
            state_reg <= crt_verified ? S_RELEASE : S_HOLD;
          end
        end
        S_FINSUB: begin
          if (alu_rsp) begin
            state_reg <= S_RELEASE;
          end
        end
        S_RELEASE: begin
          if (rel_grant) begin
            state_reg <= S_STORE;
          end
        end
        S_STORE: begin
          if (st_rsp) begin
            if (st_rsp_status == `OZP_DST_OK) begin
              status_reg <= `OZP_ST_OK;
              state_reg  <= S_DONE;
            end else if (st_rsp_status == `OZP_DST_BUS) begin
              status_reg <= `OZP_ST_BUS_ERROR;
              state_reg  <= S_DONE;
            end else begin
              // ECC or DROP: the fault manager stops the context and ends the job
              state_reg <= S_HOLD;
            end
          end
        end
        S_HOLD: begin
          // The watchdog still counts here, so a stop that never comes ends the job.
          state_reg <= S_HOLD;
        end
        S_DONE: begin
          if (done_taken) begin
            state_reg <= S_IDLE;
          end
        end
        S_STOP: begin
          if (drain_clear) begin
            state_reg <= S_DRAINED;
          end
        end
        S_DRAINED: begin
          if (fm_end) begin
            status_reg <= fm_end_status;
            state_reg  <= S_DONE;
          end else if (fm_retry) begin
            state_reg <= S_WDOG;
          end
        end
        default: begin
          state_reg <= S_IDLE;
        end
      endcase

      // stop overrides every state of a job in progress
      if (fm_stop && (state_reg != S_IDLE) && (state_reg != S_DONE) &&
          (state_reg != S_STOP) && (state_reg != S_DRAINED)) begin
        state_reg <= S_STOP;
      end
    end
  end

  // ARGUMENT CHECKS
  // Loads answer in the order they were issued, so a check may go as soon as
  // the number of answered loads covers the operands it reads.
  //
  // A job that fails a check runs the whole list once more and compares the
  // two sets of failures. A difference is a detection, so one upset answer or
  // held flag cannot end a valid job with an argument status. Passing jobs
  // run the list once.
  assign attempt_start = (state_reg == S_PREP) | ((state_reg == S_WDOG) & wd_taken);
  assign check_state = (state_reg == S_LOAD) | (state_reg == S_LOAD_WAIT) | (state_reg == S_CHECK);
  assign check_ready = (ld_answered_reg >= check_need) & ~wd_early_reg & ~checks_done_reg &
      ~ld_err_reg;
  assign failed = {fold_bad_reg, base_bad_reg, x_zero_reg, n_even_reg, n_size_bad_reg};
  assign eval_again = (state_reg == S_EVAL) & (failed != 5'd0) & ~recheck_reg;
  assign eval_differs = (state_reg == S_EVAL) & recheck_reg & (failed != first_fail_reg);

  // loads answered before check i can go, four bits per check index
  assign check_need = crt ? CRT_NEED[{alu_index_reg, 2'b00}+:4] :
      multi ? MULTI_NEED[{alu_index_reg, 2'b00}+:4] : PLAIN_NEED[{alu_index_reg, 2'b00}+:4];

  // failure bits of an answer: size, even, zero exponent, base, fold form
  always @(*) begin
    check_fail = 5'd0;
    if (alu_op == `OZP_ALU_CHECK) begin
      if (check_exponent) begin
        check_fail[2] = alu_rsp_flags[`OZP_AF_ZERO];
      end else begin
        check_fail[0] = ~alu_rsp_flags[`OZP_AF_TOPNZ] | alu_rsp_flags[`OZP_AF_SMALL];
        check_fail[1] = ~alu_rsp_flags[`OZP_AF_ODD];
      end
    end else if (alu_op == `OZP_ALU_CMP) begin
      check_fail[3] = ~alu_rsp_flags[`OZP_AF_LT];
    end else if (alu_op == `OZP_ALU_FPREP) begin
      check_fail[4] = ~alu_rsp_flags[`OZP_AF_FOLDOK];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      ld_answered_reg <= 4'd0;
      alu_index_reg   <= 4'd0;
      checks_done_reg <= 1'b0;
      recheck_reg     <= 1'b0;
      first_fail_reg  <= 5'd0;
      check_det_reg   <= 1'b0;

      // held failures
      n_size_bad_reg <= 1'b0;
      n_even_reg     <= 1'b0;
      x_zero_reg     <= 1'b0;
      base_bad_reg   <= 1'b0;
      fold_bad_reg   <= 1'b0;
    end else begin
      check_det_reg <= eval_differs & ~fm_stop;
      if (attempt_start || eval_again) begin
        alu_index_reg   <= 4'd0;
        checks_done_reg <= 1'b0;
        recheck_reg     <= eval_again;
        n_size_bad_reg  <= 1'b0;
        n_even_reg      <= 1'b0;
        x_zero_reg      <= 1'b0;
        base_bad_reg    <= 1'b0;
        fold_bad_reg    <= 1'b0;
      end else if (alu_rsp && check_state && !fm_stop) begin
        n_size_bad_reg <= n_size_bad_reg | check_fail[0];
        n_even_reg     <= n_even_reg | check_fail[1];
        x_zero_reg     <= x_zero_reg | check_fail[2];
        base_bad_reg   <= base_bad_reg | check_fail[3];
        fold_bad_reg   <= fold_bad_reg | check_fail[4];
        alu_index_reg  <= alu_index_reg + 1'b1;
        if (check_last) begin
          checks_done_reg <= 1'b1;
        end
      end

      if (eval_again) begin
        first_fail_reg <= failed;
      end

      // a retry from the stored operands has every load answered
      if (attempt_start) begin
        ld_answered_reg <= ((state_reg == S_WDOG) && loaded_reg) ? 4'd15 : 4'd0;
      end else if (ld_rsp && (ld_answered_reg != 4'd15)) begin
        ld_answered_reg <= ld_answered_reg + 1'b1;
      end
    end
  end

  // EARLY WATCHDOG START
  // The first load goes out before the bound is ready. The watchdog is armed
  // as soon as it is, and the checks wait for that, so every ALU operation and
  // product of the job runs under it.
  always @(posedge clk) begin
    if (!rst_n) begin
      wd_early_reg    <= 1'b0;
      bound_ready_reg <= 1'b0;
    end else begin
      if (state_reg == S_PREP) begin
        bound_ready_reg <= 1'b0;
      end else if (bound_done) begin
        bound_ready_reg <= 1'b1;
      end
      if ((state_reg == S_PREP) && run) begin
        wd_early_reg <= 1'b1;
      end else if (wd_taken || fm_stop || (state_reg == S_IDLE)) begin
        wd_early_reg <= 1'b0;
      end
    end
  end

  // VERIFICATION MISMATCH
  always @(posedge clk) begin
    if (!rst_n) begin
      verify_fail_reg <= 1'b0;
    end else begin
      verify_fail_reg <= (state_reg == S_CRT) & crt_done & ~crt_verified & ~fm_stop;
    end
  end

  // LOADS OUTSTANDING AND RETRY
  always @(posedge clk) begin
    if (!rst_n) begin
      ld_count_reg <= 4'd0;
      ld_err_reg   <= 1'b0;
      loaded_reg   <= 1'b0;
      retried_reg  <= 1'b0;
    end else begin
      if (job_start && (state_reg == S_IDLE)) begin
        ld_err_reg  <= 1'b0;
        loaded_reg  <= 1'b0;
        retried_reg <= 1'b0;
      end else if ((state_reg == S_DRAINED) && fm_retry && !fm_end) begin
        ld_err_reg  <= 1'b0;
        retried_reg <= 1'b1;
      end else if (ld_rsp && ld_rsp_err) begin
        ld_err_reg <= 1'b1;
      end
      if ((state_reg == S_LOAD_WAIT) && (ld_count_reg == 4'd0) && !ld_taken && !ld_err_reg) begin
        loaded_reg <= 1'b1;
      end
      ld_count_reg <= ld_count_reg + {3'd0, (ld_req & ld_taken)} - {3'd0, ld_rsp};
    end
  end

  // RESULT RESIDUE
  // Only the final result write of the attempt makes the residue valid, so a
  // release that skips it fails the DMA's check.
  always @(posedge clk) begin
    if (!rst_n || (state_reg == S_WDOG)) begin
      st_res_reg <= {(`OZP_RES_W + 1) {1'b0}};
    end else if (alu_rsp && (alu_dst == st_src) && (crt || (state_reg == S_FINSUB))) begin
      st_res_reg <= {1'b1, alu_rsp_res};
    end
  end

  // ALU AND STORE OUTSTANDING
  always @(posedge clk) begin
    if (!rst_n) begin
      alu_sent_reg <= 1'b0;
      alu_wait_reg <= 1'b0;
      st_out_reg   <= 1'b0;
    end else begin
      if (alu_req && alu_taken) begin
        alu_sent_reg <= 1'b1;
      end else if (alu_rsp) begin
        alu_sent_reg <= 1'b0;
      end
      if (alu_req && alu_taken) begin
        alu_wait_reg <= 1'b1;
      end else if (alu_accept) begin
        alu_wait_reg <= 1'b0;
      end
      if (st_req && st_taken) begin
        st_out_reg <= 1'b1;
      end else if (st_rsp) begin
        st_out_reg <= 1'b0;
      end
    end
  end

endmodule
