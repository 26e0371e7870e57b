// Job program engine of one context: checks, loads, chain engines, result store and drain.
`include "ozp_defs.vh"

module ozp_exp_ctx #(
    parameter [`OZP_CTX_W-1:0] CTX = 2'd0,
    parameter POS_W = 12
) (
    input wire clk,
    input wire rst_n,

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
    output wire [             9:0] st_bytes,
    output wire [    `OZP_RES_W:0] st_res,         // {valid, residue}
    input  wire                    st_taken,
    input  wire                    st_rsp,
    input  wire [             1:0] st_rsp_status,
    input  wire                    dma_busy,

    // ALU
    output wire                      alu_req,
    output reg  [ `OZP_ALU_OP_W-1:0] alu_op,
    output reg  [    `OZP_LEN_W-1:0] alu_len,
    output reg  [`OZP_ALU_ARG_W-1:0] alu_arg,
    output reg  [  `OZP_SADDR_W-1:0] alu_x,
    output reg  [  `OZP_SADDR_W-1:0] alu_y,
    output reg  [  `OZP_SADDR_W-1:0] alu_m,
    output reg  [  `OZP_SADDR_W-1:0] alu_dst,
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

    // FAULT MANAGER
    input  wire       fm_stop,
    input  wire       fm_end,
    input  wire       fm_retry,
    input  wire [7:0] fm_end_status,
    output wire       seq_drained,
    output wire       rel_req,
    input  wire       rel_grant,
    output wire       det_verify
);

  localparam LW = `OZP_LEN_W;
  localparam SW = `OZP_SADDR_W;
  localparam AW = `OZP_BANK_AW + 1;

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

  // CHAIN KINDS
  localparam [2:0] K_MODEXP = 3'd0;
  localparam [2:0] K_MODMUL = 3'd1;
  localparam [2:0] K_MULTI = 3'd5;

  // STORE ADDRESSES
  localparam [SW-1:0] A_MOD = {CTX, 1'b0, `OZP_RG_MOD};
  localparam [SW-1:0] A_NPRIME = {CTX, 1'b0, `OZP_RG_NPRIME};
  localparam [SW-1:0] A_EXP = {CTX, 1'b0, `OZP_RG_EXP};
  localparam [SW-1:0] A_EXP_Y = {CTX, 1'b1, `OZP_RG_EXP};
  localparam [SW-1:0] A_FOLD_ACC = {CTX, 1'b0, 11'h430};
  localparam [SW-1:0] A_RSQ = {CTX, 1'b0, `OZP_RG_RSQ};
  localparam [SW-1:0] A_BASE_A = {CTX, 1'b0, `OZP_RG_BASE};
  localparam [SW-1:0] A_BASE_B = {CTX, 1'b1, `OZP_RG_BASE};
  localparam [SW-1:0] A_TMP0 = {CTX, 1'b0, `OZP_RG_TMP0};
  localparam [SW-1:0] A_TMP1 = {CTX, 1'b0, `OZP_RG_TMP1};
  localparam [SW-1:0] A_TMP2 = {CTX, 1'b0, `OZP_RG_TMP2};

  // CRT operand places, as in the region map
  localparam [SW-1:0] A_Q = {CTX, 1'b1, `OZP_RG_MOD};
  localparam [SW-1:0] A_DQ = {CTX, 1'b1, `OZP_RG_EXP};
  localparam [SW-1:0] A_R2Q = {CTX, 1'b1, `OZP_RG_RSQ};
  localparam [SW-1:0] A_M = {CTX, 1'b1, `OZP_RG_TMP1};

  reg [4:0] state_reg;
  reg [7:0] status_reg;

  // descriptor fields
  reg [7:0] opcode_reg;
  reg [7:0] flags_reg;
  reg [7:0] window_field_reg;
  reg [15:0] n_words_reg;
  reg [15:0] p_words_reg;
  reg [15:0] q_words_reg;
  reg [15:0] x_bits_reg;
  reg [15:0] y_bits_reg;
  reg [15:0] e_bits_reg;
  reg reserved_reg;  // a reserved byte or field is nonzero
  reg [`OZP_AXI_AW-1:0] ptr_result_reg;
  reg [`OZP_AXI_AW-1:0] ptr_n_reg;
  reg [`OZP_AXI_AW-1:0] ptr_a_reg;
  reg [`OZP_AXI_AW-1:0] ptr_b_reg;
  reg [`OZP_AXI_AW-1:0] ptr_x_reg;
  reg [`OZP_AXI_AW-1:0] ptr_y_reg;
  reg [`OZP_AXI_AW-1:0] ptr_p_reg;
  reg [`OZP_AXI_AW-1:0] ptr_q_reg;
  reg [`OZP_AXI_AW-1:0] ptr_qinv_reg;
  reg [`OZP_AXI_AW-1:0] ptr_e_reg;
  reg [`OZP_AXI_AW-1:0] ptr_r2n_reg;
  reg [`OZP_AXI_AW-1:0] ptr_r2p_reg;
  reg [`OZP_AXI_AW-1:0] ptr_r2q_reg;

  // job parameters
  reg run_reg;
  reg modexp_reg;
  reg multi_reg;
  reg fold_reg;
  reg crt_reg;
  reg r2n_reg;
  reg r2p_reg;
  reg r2q_reg;
  reg [`OZP_WIN_W-1:0] window_reg;
  reg [LW-1:0] words_reg;  // s
  reg [LW-1:0] len_reg;  // L = s + 1
  reg [LW-1:0] p_len_reg;
  reg [LW-1:0] q_len_reg;
  reg [`OZP_BITS_W-1:0] x_len_reg;  // X_BITS, or 64 P_WORDS for CRT
  reg [LW-1:0] x_words_reg;
  reg [9:0] x_bytes_reg;
  reg [`OZP_BITS_W-1:0] x_exp_bits_reg;  // X_BITS for the window masks
  reg [`OZP_BITS_W-1:0] y_len_reg;
  reg [LW-1:0] y_words_reg;
  reg [9:0] y_bytes_reg;
  reg [`OZP_BITS_W-1:0] e_len_reg;
  reg [LW-1:0] e_words_reg;
  reg [9:0] e_bytes_reg;
  reg [3:0] squares_reg;  // m = 6 + v
  reg [LW-1:0] odd_part_reg;  // t
  reg [3:0] p_squares_reg;
  reg [LW-1:0] p_odd_reg;
  reg [3:0] q_squares_reg;
  reg [LW-1:0] q_odd_reg;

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
  reg [2:0] alu_index_reg;
  reg n_size_bad_reg;
  reg n_even_reg;
  reg x_zero_reg;
  reg base_bad_reg;
  reg fold_bad_reg;
  reg verify_fail_reg;
  reg wd_early_reg;  // load started, watchdog not yet armed
  reg bound_ready_reg;

  wire [7:0] check_status;
  wire run_check;
  wire window_bad;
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
  wire [POS_W-1:0] top_index;
  wire [POS_W-1:0] top_pos;
  wire [POS_W-1:0] top_index_q;
  wire [POS_W-1:0] top_pos_q;
  wire [POS_W-1:0] top_index_e;
  wire [POS_W-1:0] top_pos_e;
  wire [6:0] chunks_p;
  wire [6:0] chunks_q;
  wire [6:0] chunks_g;
  wire alu_state;
  wire running;
  wire drain_clear;
  wire [1:0] eng_go;
  wire [1:0] eng_busy;
  wire [1:0] eng_slot_wait;
  wire [1:0] eng_drained;
  wire [2:0] trailing_n;
  wire [2:0] trailing_p;
  wire [2:0] trailing_q;
  wire [LW-1:0] len_n_field;
  wire [LW-1:0] len_p_field;
  wire [LW-1:0] len_q_field;

  // first engine's chain shape
  reg [2:0] e0_kind;
  reg e0_r2n;
  reg [POS_W-1:0] e0_top_index;
  reg [POS_W-1:0] e0_top_pos;

  // FOLD program outputs
  wire fold_done;
  wire fold_alu_req;
  wire [`OZP_ALU_OP_W-1:0] fold_alu_op;
  wire [LW-1:0] fold_alu_len;
  wire [`OZP_ALU_ARG_W-1:0] fold_alu_arg;
  wire [AW-1:0] fold_alu_x;
  wire [AW-1:0] fold_alu_y;
  wire [AW-1:0] fold_alu_m;
  wire [AW-1:0] fold_alu_dst;
  wire fold_eng_go;
  wire [2:0] fold_kind;
  wire [POS_W-1:0] fold_win_index;
  wire [POS_W-1:0] fold_win_pos;
  wire [AW-1:0] fold_a0;
  wire [AW-1:0] fold_b0;
  wire [AW-1:0] fold_d0;
  wire fold_a_one;
  wire fold_b_one;

  // CRT program outputs
  wire crt_done;
  wire crt_verified;
  wire crt_alu_req;
  wire [`OZP_ALU_OP_W-1:0] crt_alu_op;
  wire [LW-1:0] crt_alu_len;
  wire [`OZP_ALU_ARG_W-1:0] crt_alu_arg;
  wire [AW-1:0] crt_alu_x;
  wire [AW-1:0] crt_alu_y;
  wire [AW-1:0] crt_alu_m;
  wire [AW-1:0] crt_alu_dst;
  wire [1:0] crt_eng_go;
  wire [2:0] crt_kind;
  wire crt_r2n;
  wire [`OZP_WIN_W-1:0] crt_window;
  wire [LW-1:0] crt_len;
  wire [3:0] crt_squares;
  wire [`OZP_BITS_W-1:0] crt_x_bits;
  wire [POS_W-1:0] crt_top_index;
  wire [POS_W-1:0] crt_top_pos;
  wire [AW-1:0] crt_mod;
  wire [AW-1:0] crt_np;
  wire [AW-1:0] crt_seed;
  wire [AW-1:0] crt_rsq;
  wire [AW-1:0] crt_base;
  wire [AW-1:0] crt_conv;
  wire crt_conv_base;
  wire crt_table_bank;
  wire [AW-1:0] crt_exp;
  wire [AW-1:0] crt_a0;
  wire [AW-1:0] crt_b0;
  wire [AW-1:0] crt_d0;
  wire [AW-1:0] crt_a1;
  wire [AW-1:0] crt_b1;
  wire [AW-1:0] crt_d1;
  wire crt_two;
  wire crt_mid;
  wire [AW-1:0] crt_a_mid;
  wire [AW-1:0] crt_d_mid;
  wire crt_plain;
  wire [2:0] crt_q_kind;
  wire [AW-1:0] crt_q_a0;
  wire [AW-1:0] crt_q_b0;
  wire [AW-1:0] crt_q_d0;
  wire [AW-1:0] crt_q_a1;
  wire crt_q_two;
  wire crt_q_mid;
  wire [`OZP_BITS_W-1:0] crt_q_x_bits;
  wire [POS_W-1:0] crt_q_top_index;
  wire [POS_W-1:0] crt_q_top_pos;

  // The tag goes back through the ring manager.
  wire unused_desc = ^{job_desc[`OZP_D_TAG], alu_rsp_flags[`OZP_AF_W-1:`OZP_AF_EQ+1]};

  // L = t 2^v with t odd, for N, p and q
  assign len_n_field = n_words_reg[LW-1:0] + 1'b1;
  assign len_p_field = p_words_reg[LW-1:0] + 1'b1;
  assign len_q_field = q_words_reg[LW-1:0] + 1'b1;
  assign trailing_n  = trailing_zeros(len_n_field);
  assign trailing_p  = trailing_zeros(len_p_field);
  assign trailing_q  = trailing_zeros(len_q_field);

  function [2:0] trailing_zeros;
    input [LW-1:0] value;
    begin
      casez (value)
        7'b??????1: trailing_zeros = 3'd0;
        7'b?????10: trailing_zeros = 3'd1;
        7'b????100: trailing_zeros = 3'd2;
        7'b???1000: trailing_zeros = 3'd3;
        7'b??10000: trailing_zeros = 3'd4;
        7'b?100000: trailing_zeros = 3'd5;
        default: trailing_zeros = 3'd6;
      endcase
    end
  endfunction

  // WATCHDOG BOUND
  ozp_exp_bound #(
      .BOUND_W(32),
      .POS_W  (POS_W)
  ) u_bound (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (state_reg == S_PREP),
      .run        (run_reg),
      .modexp     (modexp_reg),
      .multi      (multi_reg),
      .fold       (fold_reg),
      .crt        (crt_reg),
      .r2n        (r2n_reg),
      .r2p        (r2p_reg),
      .r2q        (r2q_reg),
      .window     (window_reg),
      .x_bits     (x_len_reg),
      .e_bits     (e_len_reg),
      .y_bits     (y_len_reg),
      .words      (words_reg),
      .p_words    (p_len_reg - 1'b1),
      .q_words    (q_len_reg - 1'b1),
      .squares_n  (squares_reg),
      .squares_p  (p_squares_reg),
      .squares_q  (q_squares_reg),
      .odd_n      (odd_part_reg),
      .odd_p      (p_odd_reg),
      .odd_q      (q_odd_reg),
      .done       (bound_done),
      .bound      (bound_value),
      .top_index  (top_index),
      .top_pos    (top_pos),
      .top_index_q(top_index_q),
      .top_pos_q  (top_pos_q),
      .top_index_e(top_index_e),
      .top_pos_e  (top_pos_e),
      .chunks_p   (chunks_p),
      .chunks_q   (chunks_q),
      .chunks_g   (chunks_g)
  );

  // DESCRIPTOR, LOAD AND CHECK LISTS
  ozp_exp_args #(
      .CTX(CTX)
  ) u_args (
      .opcode        (opcode_reg),
      .flags         (flags_reg),
      .window_field  (window_field_reg),
      .n_words       (n_words_reg),
      .p_words       (p_words_reg),
      .q_words       (q_words_reg),
      .x_bits        (x_bits_reg),
      .y_bits        (y_bits_reg),
      .e_bits        (e_bits_reg),
      .reserved      (reserved_reg),
      .check_status  (check_status),
      .run_check     (run_check),
      .window_bad    (window_bad),
      .modexp        (modexp_reg),
      .multi         (multi_reg),
      .crt           (crt_reg),
      .fold          (fold_reg),
      .r2n           (r2n_reg),
      .r2p           (r2p_reg),
      .r2q           (r2q_reg),
      .words         (words_reg),
      .len           (len_reg),
      .p_len         (p_len_reg),
      .q_len         (q_len_reg),
      .x_words       (x_words_reg),
      .x_bytes       (x_bytes_reg),
      .x_exp_bits    (x_exp_bits_reg[5:0]),
      .y_words       (y_words_reg),
      .y_bytes       (y_bytes_reg),
      .y_len         (y_len_reg[5:0]),
      .e_words       (e_words_reg),
      .e_bytes       (e_bytes_reg),
      .e_len         (e_len_reg[5:0]),
      .ptr_n         (ptr_n_reg),
      .ptr_a         (ptr_a_reg),
      .ptr_b         (ptr_b_reg),
      .ptr_x         (ptr_x_reg),
      .ptr_y         (ptr_y_reg),
      .ptr_p         (ptr_p_reg),
      .ptr_q         (ptr_q_reg),
      .ptr_qinv      (ptr_qinv_reg),
      .ptr_e         (ptr_e_reg),
      .ptr_r2n       (ptr_r2n_reg),
      .ptr_r2p       (ptr_r2p_reg),
      .ptr_r2q       (ptr_r2q_reg),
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
      .check_exponent(check_exponent)
  );

  assign ld_req = (state_reg == S_LOAD) & ld_enable & ~fm_stop;

  // ALU REQUESTS
  always @(*) begin
    alu_op  = `OZP_ALU_CHECK;
    alu_len = len_reg;
    alu_arg = {`OZP_ALU_ARG_W{1'b0}};
    alu_x   = A_MOD;
    alu_y   = A_MOD;
    alu_m   = A_MOD;
    alu_dst = A_TMP0;
    if (state_reg == S_CRT) begin
      alu_op  = crt_alu_op;
      alu_len = crt_alu_len;
      alu_arg = crt_alu_arg;
      alu_x   = {CTX, crt_alu_x};
      alu_y   = {CTX, crt_alu_y};
      alu_m   = {CTX, crt_alu_m};
      alu_dst = {CTX, crt_alu_dst};
    end else if (state_reg == S_RDBL) begin
      alu_op  = `OZP_ALU_RDBL;
      alu_arg = 8'd128 + {1'b0, odd_part_reg};
    end else if (state_reg == S_FINSUB) begin
      alu_op  = `OZP_ALU_FINSUB;
      alu_x   = fold_reg ? A_FOLD_ACC : A_TMP1;
      alu_dst = A_TMP2;
    end else if (state_reg == S_FOLD) begin
      alu_op  = fold_alu_op;
      alu_len = fold_alu_len;
      alu_arg = fold_alu_arg;
      alu_x   = {CTX, fold_alu_x};
      alu_y   = {CTX, fold_alu_y};
      alu_m   = {CTX, fold_alu_m};
      alu_dst = {CTX, fold_alu_dst};
    end else begin
      alu_op  = chk_op;
      alu_len = chk_len;
      alu_arg = chk_arg;
      alu_x   = chk_x;
      alu_m   = chk_m;
      alu_dst = chk_dst;
    end
  end

  assign alu_state = (state_reg == S_CHECK) | (state_reg == S_RDBL) | (state_reg == S_FINSUB);
  assign alu_req = ((alu_state & ~alu_sent_reg) | ((state_reg == S_CRT) & crt_alu_req) |
      ((state_reg == S_FOLD) & fold_alu_req)) & ~fm_stop;

  // RESULT STORE
  assign st_req = (state_reg == S_STORE) & ~st_out_reg & ~fm_stop;
  assign st_src = crt_reg ? A_M : A_TMP2;
  assign st_words = words_reg;
  assign st_haddr = ptr_result_reg;
  assign st_bytes = {words_reg, 3'd0};
  assign st_res = st_res_reg;
  assign rel_req = (state_reg == S_RELEASE) & ~fm_stop;
  assign det_verify = verify_fail_reg;

  // CRT PROGRAM
  ozp_exp_crt #(
      .POS_W(POS_W)
  ) u_crt (
      .clk          (clk),
      .rst_n        (rst_n),
      .go           (state_reg == S_EVAL && crt_reg && eval_ok),
      .stop         (fm_stop),
      .done         (crt_done),
      .verified     (crt_verified),
      .r2n          (r2n_reg),
      .r2p          (r2p_reg),
      .r2q          (r2q_reg),
      .window       (window_reg),
      .len_n        (len_reg),
      .len_p        (p_len_reg),
      .len_q        (q_len_reg),
      .squares_n    (squares_reg),
      .squares_p    (p_squares_reg),
      .squares_q    (q_squares_reg),
      .odd_n        (odd_part_reg),
      .odd_p        (p_odd_reg),
      .odd_q        (q_odd_reg),
      .chunks_p     (chunks_p),
      .chunks_q     (chunks_q),
      .chunks_g     (chunks_g),
      .e_bits       (e_len_reg),
      .top_index_p  (top_index),
      .top_pos_p    (top_pos),
      .top_index_q  (top_index_q),
      .top_pos_q    (top_pos_q),
      .top_index_e  (top_index_e),
      .top_pos_e    (top_pos_e),
      .alu_req      (crt_alu_req),
      .alu_op       (crt_alu_op),
      .alu_len      (crt_alu_len),
      .alu_arg      (crt_alu_arg),
      .alu_x        (crt_alu_x),
      .alu_y        (crt_alu_y),
      .alu_m        (crt_alu_m),
      .alu_dst      (crt_alu_dst),
      .alu_taken    (alu_taken),
      .alu_rsp      (alu_rsp),
      .alu_rsp_flags(alu_rsp_flags),
      .eng_go       (crt_eng_go),
      .eng_busy     (eng_busy),
      .kind         (crt_kind),
      .r2n_chain    (crt_r2n),
      .chain_window (crt_window),
      .len          (crt_len),
      .squares      (crt_squares),
      .x_bits       (crt_x_bits),
      .top_index    (crt_top_index),
      .top_pos      (crt_top_pos),
      .mod_addr     (crt_mod),
      .np_addr      (crt_np),
      .seed_addr    (crt_seed),
      .rsq_addr     (crt_rsq),
      .base_addr    (crt_base),
      .conv_addr    (crt_conv),
      .conv_base    (crt_conv_base),
      .table_bank   (crt_table_bank),
      .exp_addr     (crt_exp),
      .prod_a0      (crt_a0),
      .prod_b0      (crt_b0),
      .prod_d0      (crt_d0),
      .prod_a1      (crt_a1),
      .prod_b1      (crt_b1),
      .prod_d1      (crt_d1),
      .prod_two     (crt_two),
      .prod_mid     (crt_mid),
      .prod_a_mid   (crt_a_mid),
      .prod_d_mid   (crt_d_mid),
      .prod_plain   (crt_plain),
      .q_kind       (crt_q_kind),
      .q_prod_a0    (crt_q_a0),
      .q_prod_b0    (crt_q_b0),
      .q_prod_d0    (crt_q_d0),
      .q_prod_a1    (crt_q_a1),
      .q_prod_two   (crt_q_two),
      .q_prod_mid   (crt_q_mid),
      .q_x_bits     (crt_q_x_bits),
      .q_top_index  (crt_q_top_index),
      .q_top_pos    (crt_q_top_pos)
  );

  // CHAIN ENGINES
  // The first engine runs MODEXP and MODMUL and every CRT chain but the q
  // exponent chain, which the second engine runs at the same time as the p one.
  assign eng_go = crt_reg ? crt_eng_go :
      {1'b0, fold_reg ? fold_eng_go : (state_reg == S_SLOT) & ~fm_stop};

  // shape of the first engine's chain
  always @(*) begin
    if (crt_reg) begin
      e0_kind      = crt_kind;
      e0_r2n       = crt_r2n;
      e0_top_index = crt_top_index;
      e0_top_pos   = crt_top_pos;
    end else if (fold_reg) begin
      e0_kind      = fold_kind;
      e0_r2n       = 1'b1;
      e0_top_index = fold_win_index;
      e0_top_pos   = fold_win_pos;
    end else begin
      e0_kind      = multi_reg ? K_MULTI : modexp_reg ? K_MODEXP : K_MODMUL;
      e0_r2n       = r2n_reg;
      e0_top_index = top_index;
      e0_top_pos   = top_pos;
    end
  end

  // FOLD PROGRAM
  ozp_exp_fold #(
      .POS_W(POS_W)
  ) u_fold (
      .clk       (clk),
      .rst_n     (rst_n),
      .go        (state_reg == S_EVAL && fold_reg && eval_ok),
      .stop      (fm_stop),
      .done      (fold_done),
      .modmul    (~modexp_reg & ~multi_reg),
      .multi     (multi_reg),
      .window    (window_reg),
      .len       (len_reg),
      .table_bank(1'b1),
      .top_index (top_index),
      .top_pos   (top_pos),
      .alu_req   (fold_alu_req),
      .alu_op    (fold_alu_op),
      .alu_len   (fold_alu_len),
      .alu_arg   (fold_alu_arg),
      .alu_x     (fold_alu_x),
      .alu_y     (fold_alu_y),
      .alu_m     (fold_alu_m),
      .alu_dst   (fold_alu_dst),
      .alu_taken (alu_taken),
      .alu_rsp   (alu_rsp),
      .eng_go    (fold_eng_go),
      .eng_busy  (eng_busy[0]),
      .kind      (fold_kind),
      .win_index (fold_win_index),
      .win_pos   (fold_win_pos),
      .prod_a0   (fold_a0),
      .prod_b0   (fold_b0),
      .prod_d0   (fold_d0),
      .prod_a_one(fold_a_one),
      .prod_b_one(fold_b_one)
  );

  ozp_exp_engine #(
      .CTX  (CTX),
      .POS_W(POS_W)
  ) u_engine0 (
      .clk          (clk),
      .rst_n        (rst_n),
      .go           (eng_go[0]),
      .stop         (fm_stop),
      .busy         (eng_busy[0]),
      .slot_wait    (eng_slot_wait[0]),
      .drained      (eng_drained[0]),
      .kind         (e0_kind),
      .r2n          (e0_r2n),
      .window       (crt_reg ? crt_window : window_reg),
      .len          (crt_reg ? crt_len : len_reg),
      .squares      (crt_reg ? crt_squares : squares_reg),
      .x_bits       (crt_reg ? crt_x_bits : x_exp_bits_reg),
      .y_bits       (y_len_reg),
      .top_index    (e0_top_index),
      .top_pos      (e0_top_pos),
      .mod_addr     (crt_reg ? crt_mod : A_MOD[AW-1:0]),
      .np_addr      (crt_reg ? crt_np : A_NPRIME[AW-1:0]),
      .seed_addr    (crt_reg ? crt_seed : A_TMP0[AW-1:0]),
      .rsq_addr     (crt_reg ? crt_rsq : A_RSQ[AW-1:0]),
      .base_addr    (crt_reg ? crt_base : A_BASE_A[AW-1:0]),
      .base_b_addr  (A_BASE_B[AW-1:0]),
      .conv_addr    (crt_reg ? crt_conv : A_TMP1[AW-1:0]),
      .conv_base    (crt_reg & crt_conv_base),
      .table_bank   (crt_reg ? crt_table_bank : 1'b1),
      .exp_addr     (crt_reg ? crt_exp : A_EXP[AW-1:0]),
      .exp_b_addr   (A_EXP_Y[AW-1:0]),
      .prod_a0      (fold_reg ? fold_a0 : crt_a0),
      .prod_b0      (fold_reg ? fold_b0 : crt_b0),
      .prod_d0      (fold_reg ? fold_d0 : crt_d0),
      .prod_a1      (crt_a1),
      .prod_b1      (crt_b1),
      .prod_d1      (crt_d1),
      .prod_two     (crt_two & ~fold_reg),
      .prod_mid     (crt_reg & crt_mid),
      .prod_a_mid   (crt_a_mid),
      .prod_d_mid   (crt_d_mid),
      .prod_plain   (crt_plain | fold_reg),
      .prod_a_one   (fold_reg & fold_a_one),
      .prod_b_one   (fold_reg & fold_b_one),
      .joint        (multi_reg),
      .slot_req     (slot_req[0]),
      .slot_grant   (slot_grant[0]),
      .slot_grant_id(slot_grant_id),
      .slot_idle    (slot_idle),
      .cmd_req      (cmd_req[0]),
      .cmd_data     (cmd_data[0+:`OZP_ACMD_W]),
      .cmd_taken    (cmd_taken[0]),
      .chain_done   (chain_done[0]),
      .flush_req    (flush_req[0]),
      .flush_taken  (flush_taken[0]),
      .win_req      (win_req[0]),
      .win_pos      (win_pos[0+:POS_W]),
      .win_base     (win_base[0+:AW]),
      .win_taken    (win_taken[0]),
      .win_rsp      (win_rsp[0]),
      .win_bits     (win_bits)
  );

  ozp_exp_engine #(
      .CTX  (CTX),
      .POS_W(POS_W)
  ) u_engine1 (
      .clk          (clk),
      .rst_n        (rst_n),
      .go           (eng_go[1]),
      .stop         (fm_stop),
      .busy         (eng_busy[1]),
      .slot_wait    (eng_slot_wait[1]),
      .drained      (eng_drained[1]),
      .kind         (crt_q_kind),
      .r2n          (1'b1),
      .window       (window_reg),
      .len          (q_len_reg),
      .squares      (q_squares_reg),
      .x_bits       (crt_q_x_bits),
      .y_bits       (crt_q_x_bits),
      .top_index    (crt_q_top_index),
      .top_pos      (crt_q_top_pos),
      .mod_addr     (A_Q[AW-1:0]),
      .np_addr      ({1'b1, `OZP_RG_NPRIME}),
      .seed_addr    ({1'b1, `OZP_RG_TMP0}),
      .rsq_addr     (A_R2Q[AW-1:0]),
      .base_addr    ({1'b1, `OZP_RG_BASE}),
      .base_b_addr  ({1'b1, `OZP_RG_BASE}),
      .conv_addr    ({1'b1, 11'h440}),
      .conv_base    (1'b0),
      .table_bank   (1'b1),
      .exp_addr     (A_DQ[AW-1:0]),
      .exp_b_addr   (A_DQ[AW-1:0]),
      .prod_a0      (crt_q_a0),
      .prod_b0      (crt_q_b0),
      .prod_d0      (crt_q_d0),
      .prod_a1      (crt_q_a1),
      .prod_b1      (A_R2Q[AW-1:0]),
      .prod_d1      ({1'b1, 11'h280}),
      .prod_two     (crt_q_two),
      .prod_mid     (crt_q_mid),
      .prod_a_mid   (A_R2Q[AW-1:0]),
      .prod_d_mid   ({1'b1, 11'h200}),
      .prod_plain   (1'b0),
      .prod_a_one   (1'b0),
      .prod_b_one   (1'b0),
      .joint        (1'b0),
      .slot_req     (slot_req[1]),
      .slot_grant   (slot_grant[1]),
      .slot_grant_id(slot_grant_id),
      .slot_idle    (slot_idle),
      .cmd_req      (cmd_req[1]),
      .cmd_data     (cmd_data[`OZP_ACMD_W+:`OZP_ACMD_W]),
      .cmd_taken    (cmd_taken[1]),
      .chain_done   (chain_done[1]),
      .flush_req    (flush_req[1]),
      .flush_taken  (flush_taken[1]),
      .win_req      (win_req[1]),
      .win_pos      (win_pos[POS_W+:POS_W]),
      .win_base     (win_base[AW+:AW]),
      .win_taken    (win_taken[1]),
      .win_rsp      (win_rsp[1]),
      .win_bits     (win_bits)
  );

  // every argument check passed
  assign eval_ok = ~n_size_bad_reg & ~n_even_reg & ~x_zero_reg & ~base_bad_reg & ~fold_bad_reg;

  // DRAIN
  assign drain_clear = (ld_count_reg == 4'd0) & ~st_out_reg & ~alu_sent_reg & ~dma_busy &
      (&eng_drained);

  // WATCHDOG AND STATUS OUTPUTS
  assign running = ((state_reg >= S_LOAD) && (state_reg <= S_HOLD)) || (state_reg == S_CRT) ||
      (state_reg == S_FOLD);
  assign wd_count_en = running & ~(|eng_slot_wait) & ~(alu_req & ~alu_sent_reg) &
      ~alu_wait_reg & ~fm_stop;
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
      state_reg      <= S_IDLE;
      status_reg     <= `OZP_ST_OK;
      ld_index_reg   <= 4'd0;
      alu_index_reg  <= 3'd0;
      n_size_bad_reg <= 1'b0;
      n_even_reg     <= 1'b0;
      x_zero_reg     <= 1'b0;
      base_bad_reg   <= 1'b0;
      fold_bad_reg   <= 1'b0;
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
          if (run_reg) begin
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
            if (!run_reg) begin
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
          if ((ld_count_reg == 4'd0) && !ld_taken && !wd_early_reg) begin
            alu_index_reg  <= 3'd0;
            n_size_bad_reg <= 1'b0;
            n_even_reg     <= 1'b0;
            x_zero_reg     <= 1'b0;
            base_bad_reg   <= 1'b0;
            fold_bad_reg   <= 1'b0;
            if (ld_err_reg) begin
              status_reg <= `OZP_ST_BUS_ERROR;
              state_reg  <= S_DONE;
            end else begin
              state_reg <= S_CHECK;
            end
          end
        end
        S_CHECK: begin
          if (alu_rsp) begin
            alu_index_reg <= alu_index_reg + 1'b1;
            if (alu_op == `OZP_ALU_CHECK) begin
              if (check_exponent) begin
                x_zero_reg <= x_zero_reg | alu_rsp_flags[`OZP_AF_ZERO];
              end else begin
                n_size_bad_reg <= n_size_bad_reg | ~alu_rsp_flags[`OZP_AF_TOPNZ] |
                    alu_rsp_flags[`OZP_AF_SMALL];
                n_even_reg <= n_even_reg | ~alu_rsp_flags[`OZP_AF_ODD];
              end
            end else if (alu_op == `OZP_ALU_CMP) begin
              base_bad_reg <= base_bad_reg | ~alu_rsp_flags[`OZP_AF_LT];
            end else if (alu_op == `OZP_ALU_FPREP) begin
              fold_bad_reg <= ~alu_rsp_flags[`OZP_AF_FOLDOK];
            end
            if (check_last) begin
              state_reg <= S_EVAL;
            end
          end
        end
        S_EVAL: begin
          // every check has run; the first failure in order gives the status
          if (n_size_bad_reg) begin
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
          end else if (crt_reg) begin
            state_reg <= S_CRT;
          end else if (fold_reg) begin
            state_reg <= S_FOLD;
          end else begin
            state_reg <= r2n_reg ? S_SLOT : S_RDBL;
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
          if (!eng_busy[0]) begin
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
      if ((state_reg == S_PREP) && run_reg) begin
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

  // DESCRIPTOR CAPTURE
  always @(posedge clk) begin
    if (!rst_n) begin
      opcode_reg       <= 8'd0;
      flags_reg        <= 8'd0;
      window_field_reg <= 8'd0;
      n_words_reg      <= 16'd0;
      p_words_reg      <= 16'd0;
      q_words_reg      <= 16'd0;
      x_bits_reg       <= 16'd0;
      y_bits_reg       <= 16'd0;
      e_bits_reg       <= 16'd0;
      reserved_reg     <= 1'b0;
      ptr_result_reg   <= {`OZP_AXI_AW{1'b0}};
      ptr_n_reg        <= {`OZP_AXI_AW{1'b0}};
      ptr_a_reg        <= {`OZP_AXI_AW{1'b0}};
      ptr_b_reg        <= {`OZP_AXI_AW{1'b0}};
      ptr_x_reg        <= {`OZP_AXI_AW{1'b0}};
      ptr_y_reg        <= {`OZP_AXI_AW{1'b0}};
      ptr_p_reg        <= {`OZP_AXI_AW{1'b0}};
      ptr_q_reg        <= {`OZP_AXI_AW{1'b0}};
      ptr_qinv_reg     <= {`OZP_AXI_AW{1'b0}};
      ptr_e_reg        <= {`OZP_AXI_AW{1'b0}};
      ptr_r2n_reg      <= {`OZP_AXI_AW{1'b0}};
      ptr_r2p_reg      <= {`OZP_AXI_AW{1'b0}};
      ptr_r2q_reg      <= {`OZP_AXI_AW{1'b0}};
    end else if (job_start && (state_reg == S_IDLE)) begin
      opcode_reg <= job_desc[`OZP_D_OPCODE];
      flags_reg <= job_desc[`OZP_D_FLAGS];
      window_field_reg <= job_desc[`OZP_D_WINDOW];
      n_words_reg <= job_desc[`OZP_D_NWORDS];
      p_words_reg <= job_desc[`OZP_D_PWORDS];
      q_words_reg <= job_desc[`OZP_D_QWORDS];
      x_bits_reg <= job_desc[`OZP_D_XBITS];
      y_bits_reg <= job_desc[`OZP_D_YBITS];
      e_bits_reg <= job_desc[`OZP_D_EBITS];
      reserved_reg     <= (job_desc[`OZP_D_RSVD0] != 8'd0) ||
          (job_desc[`OZP_D_RSVD1] != 16'd0) || (job_desc[`OZP_D_RSVD2] != 16'd0);
      ptr_result_reg <= job_desc[`OZP_D_PTR_RES];
      ptr_n_reg <= job_desc[`OZP_D_PTR_N];
      ptr_a_reg <= job_desc[`OZP_D_PTR_A];
      ptr_b_reg <= job_desc[`OZP_D_PTR_B];
      ptr_x_reg <= job_desc[`OZP_D_PTR_X];
      ptr_y_reg <= job_desc[`OZP_D_PTR_Y];
      ptr_p_reg <= job_desc[`OZP_D_PTR_P];
      ptr_q_reg <= job_desc[`OZP_D_PTR_Q];
      ptr_qinv_reg <= job_desc[`OZP_D_PTR_QINV];
      ptr_e_reg <= job_desc[`OZP_D_PTR_E];
      ptr_r2n_reg <= job_desc[`OZP_D_PTR_R2N];
      ptr_r2p_reg <= job_desc[`OZP_D_PTR_R2P];
      ptr_r2q_reg <= job_desc[`OZP_D_PTR_R2Q];
    end
  end

  // JOB PARAMETERS
  always @(posedge clk) begin
    if (!rst_n) begin
      run_reg        <= 1'b0;
      modexp_reg     <= 1'b0;
      crt_reg        <= 1'b0;
      r2n_reg        <= 1'b0;
      r2p_reg        <= 1'b0;
      r2q_reg        <= 1'b0;
      window_reg     <= 3'd1;
      words_reg      <= {LW{1'b0}};
      len_reg        <= {LW{1'b0}};
      p_len_reg      <= 7'd2;
      q_len_reg      <= 7'd2;
      x_len_reg      <= {`OZP_BITS_W{1'b0}};
      x_exp_bits_reg <= 13'd1;
      y_len_reg      <= 13'd1;
      y_words_reg    <= 7'd1;
      y_bytes_reg    <= 10'd1;
      multi_reg      <= 1'b0;
      fold_reg       <= 1'b0;
      x_words_reg    <= {LW{1'b0}};
      x_bytes_reg    <= 10'd0;
      e_len_reg      <= 13'd1;
      e_words_reg    <= 7'd1;
      e_bytes_reg    <= 10'd1;
      squares_reg    <= 4'd0;
      odd_part_reg   <= {LW{1'b0}};
      p_squares_reg  <= 4'd0;
      p_odd_reg      <= {LW{1'b0}};
      q_squares_reg  <= 4'd0;
      q_odd_reg      <= {LW{1'b0}};
    end else if (state_reg == S_DECODE) begin
      // sizes are clamped so that a rejected job still gives a small bound
      run_reg <= run_check;
      modexp_reg <= (opcode_reg == `OZP_OP_MODEXP);
      crt_reg <= run_check && (opcode_reg == `OZP_OP_CRT);
      r2n_reg <= flags_reg[`OZP_FLAG_R2N];
      r2p_reg <= flags_reg[`OZP_FLAG_R2P];
      r2q_reg <= flags_reg[`OZP_FLAG_R2Q];
      if (window_bad) begin
        window_reg <= 3'd1;
      end else if ((opcode_reg == `OZP_OP_MULTIEXP) && (window_field_reg > 8'd2)) begin
        // v = min(w, 2) for the joint table
        window_reg <= 3'd2;
      end else if ((opcode_reg == `OZP_OP_MODEXP) && (window_field_reg == 8'd5) &&
                   (n_words_reg == 16'd64)) begin
        // Every table read must touch the one table bank, and 32 entries of 65
        // words do not fit a bank.
        window_reg <= 3'd4;
      end else begin
        window_reg <= window_field_reg[`OZP_WIN_W-1:0];
      end
      words_reg <= run_check ? n_words_reg[LW-1:0] : 7'd1;
      len_reg   <= run_check ? len_n_field : 7'd2;
      p_len_reg <= (run_check && (opcode_reg == `OZP_OP_CRT)) ? len_p_field : 7'd2;
      q_len_reg <= (run_check && (opcode_reg == `OZP_OP_CRT)) ? len_q_field : 7'd2;
      if (run_check && (opcode_reg == `OZP_OP_CRT)) begin
        x_len_reg <= {p_words_reg[LW-1:0], 6'd0};
      end else if (run_check && (opcode_reg == `OZP_OP_MODEXP)) begin
        x_len_reg <= x_bits_reg[`OZP_BITS_W-1:0];
      end else if (run_check && (opcode_reg == `OZP_OP_MULTIEXP)) begin
        // the shorter exponent is padded to the longer
        x_len_reg <= (x_bits_reg > y_bits_reg) ? x_bits_reg[`OZP_BITS_W-1:0] :
            y_bits_reg[`OZP_BITS_W-1:0];
      end else begin
        x_len_reg <= 13'd1;
      end
      x_exp_bits_reg <= x_bits_reg[`OZP_BITS_W-1:0];
      y_len_reg <= y_bits_reg[`OZP_BITS_W-1:0];
      y_words_reg <= y_bits_reg[`OZP_BITS_W-1:6] + {6'd0, (y_bits_reg[5:0] != 6'd0)};
      y_bytes_reg <= y_bits_reg[12:3] + {9'd0, (y_bits_reg[2:0] != 3'd0)};
      multi_reg <= run_check && (opcode_reg == `OZP_OP_MULTIEXP);
      fold_reg <= run_check && flags_reg[`OZP_FLAG_FOLD];
      x_words_reg <= x_bits_reg[`OZP_BITS_W-1:6] + {6'd0, (x_bits_reg[5:0] != 6'd0)};
      x_bytes_reg <= x_bits_reg[12:3] + {9'd0, (x_bits_reg[2:0] != 3'd0)};
      e_len_reg <= (run_check && (opcode_reg == `OZP_OP_CRT)) ? e_bits_reg[`OZP_BITS_W-1:0] : 13'd1;
      e_words_reg <= e_bits_reg[`OZP_BITS_W-1:6] + {6'd0, (e_bits_reg[5:0] != 6'd0)};
      e_bytes_reg <= e_bits_reg[12:3] + {9'd0, (e_bits_reg[2:0] != 3'd0)};
      squares_reg <= 4'd6 + {1'b0, trailing_n};
      odd_part_reg <= len_n_field >> trailing_n;
      p_squares_reg <= 4'd6 + {1'b0, trailing_p};
      p_odd_reg <= len_p_field >> trailing_p;
      q_squares_reg <= 4'd6 + {1'b0, trailing_q};
      q_odd_reg <= len_q_field >> trailing_q;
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
    end else if (alu_rsp && (alu_dst == st_src) && (crt_reg || (state_reg == S_FINSUB))) begin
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
