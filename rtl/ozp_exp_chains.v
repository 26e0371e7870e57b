// Watchdog bound, CRT and FOLD programs, ALU request select and chain engines of one context.
`include "ozp_defs.vh"

module ozp_exp_chains #(
    parameter POS_W = 12
) (
    input wire                  clk,
    input wire                  rst_n,
    input wire [`OZP_CTX_W-1:0] ctx,

    // JOB CONTROL
    input  wire        stop,
    input  wire        bound_start,
    input  wire        program_start,  // every check passed, CRT or FOLD program starts
    input  wire        chain_start,    // MODEXP, MODMUL or MULTIEXP chain starts
    output wire        bound_done,
    output wire [31:0] bound_value,
    output wire        crt_done,
    output wire        crt_verified,
    output wire        fold_done,
    output wire        chain_busy,     // first engine has a chain asked for and not ended
    output wire [ 1:0] eng_slot_wait,
    output wire [ 1:0] eng_drained,

    // JOB PARAMETERS
    input wire                   run,
    input wire                   modexp,
    input wire                   multi,
    input wire                   fold,
    input wire                   crt,
    input wire                   r2n,
    input wire                   r2p,
    input wire                   r2q,
    input wire [ `OZP_WIN_W-1:0] window,
    input wire [ `OZP_LEN_W-1:0] words,
    input wire [ `OZP_LEN_W-1:0] len,
    input wire [ `OZP_LEN_W-1:0] p_len,
    input wire [ `OZP_LEN_W-1:0] q_len,
    input wire [`OZP_BITS_W-1:0] x_len,
    input wire [`OZP_BITS_W-1:0] x_exp_bits,
    input wire [`OZP_BITS_W-1:0] y_len,
    input wire [`OZP_BITS_W-1:0] e_len,
    input wire [            3:0] squares_n,
    input wire [            3:0] squares_p,
    input wire [            3:0] squares_q,
    input wire [ `OZP_LEN_W-1:0] odd_n,
    input wire [ `OZP_LEN_W-1:0] odd_p,
    input wire [ `OZP_LEN_W-1:0] odd_q,

    // ALU
    input  wire                      program_phase,  // CRT or FOLD program owns the ALU
    input  wire                      rdbl_phase,
    input  wire                      finsub_phase,
    input  wire [ `OZP_ALU_OP_W-1:0] chk_op,
    input  wire [    `OZP_LEN_W-1:0] chk_len,
    input  wire [`OZP_ALU_ARG_W-1:0] chk_arg,
    input  wire [  `OZP_SADDR_W-1:0] chk_x,
    input  wire [  `OZP_SADDR_W-1:0] chk_m,
    input  wire [  `OZP_SADDR_W-1:0] chk_dst,
    output wire                      crt_alu_req,
    output wire                      fold_alu_req,
    output reg  [ `OZP_ALU_OP_W-1:0] alu_op,
    output reg  [    `OZP_LEN_W-1:0] alu_len,
    output reg  [`OZP_ALU_ARG_W-1:0] alu_arg,
    output reg  [  `OZP_SADDR_W-1:0] alu_x,
    output reg  [  `OZP_SADDR_W-1:0] alu_y,
    output reg  [  `OZP_SADDR_W-1:0] alu_m,
    output reg  [  `OZP_SADDR_W-1:0] alu_dst,
    input  wire                      alu_taken,
    input  wire                      alu_rsp,
    input  wire [     `OZP_AF_W-1:0] alu_rsp_flags,

    // ARRAY SLOTS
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

    // EXPONENT WINDOWS
    output wire [                   1:0] win_req,
    output wire [           2*POS_W-1:0] win_pos,
    output wire [2*(`OZP_BANK_AW+1)-1:0] win_base,
    input  wire [                   1:0] win_taken,
    input  wire [                   1:0] win_rsp,
    input  wire [      `OZP_MAX_WIN-1:0] win_bits,
    input  wire                          win_check
);

  localparam LW = `OZP_LEN_W;
  localparam AW = `OZP_BANK_AW + 1;

  // CHAIN KINDS
  localparam [2:0] K_MODEXP = 3'd0;
  localparam [2:0] K_MODMUL = 3'd1;
  localparam [2:0] K_MULTI = 3'd5;

  // REGION ADDRESSES ({bank, word})
  localparam [AW-1:0] A_MOD = {1'b0, `OZP_RG_MOD};
  localparam [AW-1:0] A_NPRIME = {1'b0, `OZP_RG_NPRIME};
  localparam [AW-1:0] A_EXP = {1'b0, `OZP_RG_EXP};
  localparam [AW-1:0] A_EXP_Y = {1'b1, `OZP_RG_EXP};
  localparam [AW-1:0] A_FOLD_ACC = {1'b0, 11'h430};
  localparam [AW-1:0] A_RSQ = {1'b0, `OZP_RG_RSQ};
  localparam [AW-1:0] A_BASE_A = {1'b0, `OZP_RG_BASE};
  localparam [AW-1:0] A_BASE_B = {1'b1, `OZP_RG_BASE};
  localparam [AW-1:0] A_TMP0 = {1'b0, `OZP_RG_TMP0};
  localparam [AW-1:0] A_TMP1 = {1'b0, `OZP_RG_TMP1};
  localparam [AW-1:0] A_TMP2 = {1'b0, `OZP_RG_TMP2};

  // CRT operand places, as in the region map
  localparam [AW-1:0] A_DQ = {1'b1, `OZP_RG_EXP};
  localparam [AW-1:0] A_R2Q = {1'b1, `OZP_RG_RSQ};

  wire [POS_W-1:0] top_index;
  wire [POS_W-1:0] top_pos;
  wire [POS_W-1:0] top_index_q;
  wire [POS_W-1:0] top_pos_q;
  wire [POS_W-1:0] top_index_e;
  wire [POS_W-1:0] top_pos_e;
  wire [6:0] chunks_p;
  wire [6:0] chunks_q;
  wire [6:0] chunks_g;
  wire [1:0] eng_go;
  wire [1:0] eng_busy;

  // first engine's chain shape
  localparam E0_W = 3 + 1 + `OZP_WIN_W + LW + 4 + `OZP_BITS_W + 2 * POS_W + 17 * AW + 7;
  reg [2:0] e0_kind_next;
  reg e0_r2n_next;
  reg [POS_W-1:0] e0_top_index_next;
  reg [POS_W-1:0] e0_top_pos_next;
  reg [E0_W-1:0] e0_shape_reg;
  wire [E0_W-1:0] e0_shape_next;
  wire [2:0] e0_kind;
  wire e0_r2n;
  wire [`OZP_WIN_W-1:0] e0_window;
  wire [LW-1:0] e0_len;
  wire [3:0] e0_squares;
  wire [`OZP_BITS_W-1:0] e0_x_bits;
  wire [POS_W-1:0] e0_top_index;
  wire [POS_W-1:0] e0_top_pos;
  wire [AW-1:0] e0_mod;
  wire [AW-1:0] e0_np;
  wire [AW-1:0] e0_seed;
  wire [AW-1:0] e0_rsq;
  wire [AW-1:0] e0_base;
  wire [AW-1:0] e0_base_b;
  wire [AW-1:0] e0_conv;
  wire e0_conv_base;
  wire e0_table_bank;
  wire [AW-1:0] e0_exp;
  wire [AW-1:0] e0_exp_b;
  wire [AW-1:0] e0_a0;
  wire [AW-1:0] e0_b0;
  wire [AW-1:0] e0_d0;
  wire [AW-1:0] e0_a1;
  wire [AW-1:0] e0_b1;
  wire [AW-1:0] e0_d1;
  wire e0_two;
  wire e0_mid;
  wire [AW-1:0] e0_a_mid;
  wire [AW-1:0] e0_d_mid;
  wire e0_plain;
  wire e0_a_one;
  wire e0_b_one;

  // FOLD program outputs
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
  wire [LW-1:0] crt_q_len;
  wire [3:0] crt_q_squares;
  wire [AW-1:0] crt_q_mod;
  wire [AW-1:0] crt_q_np;
  wire [AW-1:0] crt_q_seed;
  wire [AW-1:0] crt_q_rsq;
  wire crt_q_b_one;

  // WATCHDOG BOUND
  ozp_exp_bound #(
      .BOUND_W(32),
      .POS_W  (POS_W)
  ) u_bound (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (bound_start),
      .run        (run),
      .modexp     (modexp),
      .multi      (multi),
      .fold       (fold),
      .crt        (crt),
      .r2n        (r2n),
      .r2p        (r2p),
      .r2q        (r2q),
      .window     (window),
      .x_bits     (x_len),
      .e_bits     (e_len),
      .y_bits     (y_len),
      .words      (words),
      .p_words    (p_len - 1'b1),
      .q_words    (q_len - 1'b1),
      .squares_n  (squares_n),
      .squares_p  (squares_p),
      .squares_q  (squares_q),
      .odd_n      (odd_n),
      .odd_p      (odd_p),
      .odd_q      (odd_q),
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

  // CRT PROGRAM
  ozp_exp_crt #(
      .POS_W(POS_W)
  ) u_crt (
      .clk          (clk),
      .rst_n        (rst_n),
      .go           (program_start && crt),
      .stop         (stop),
      .done         (crt_done),
      .verified     (crt_verified),
      .r2n          (r2n),
      .r2p          (r2p),
      .r2q          (r2q),
      .window       (window),
      .len_n        (len),
      .len_p        (p_len),
      .len_q        (q_len),
      .squares_n    (squares_n),
      .squares_p    (squares_p),
      .squares_q    (squares_q),
      .odd_n        (odd_n),
      .odd_p        (odd_p),
      .odd_q        (odd_q),
      .chunks_p     (chunks_p),
      .chunks_q     (chunks_q),
      .chunks_g     (chunks_g),
      .e_bits       (e_len),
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
      .q_top_pos    (crt_q_top_pos),
      .q_len        (crt_q_len),
      .q_squares    (crt_q_squares),
      .q_mod_addr   (crt_q_mod),
      .q_np_addr    (crt_q_np),
      .q_seed_addr  (crt_q_seed),
      .q_rsq_addr   (crt_q_rsq),
      .q_b_one      (crt_q_b_one)
  );

  // CHAIN ENGINES
  // The first engine runs MODEXP and MODMUL and every CRT chain but the q
  // exponent chain, which the second engine runs at the same time as the p one.
  assign eng_go = crt ? crt_eng_go : {1'b0, fold ? fold_eng_go : chain_start};

  // shape of the first engine's chain
  always @(*) begin
    if (crt) begin
      e0_kind_next      = crt_kind;
      e0_r2n_next       = crt_r2n;
      e0_top_index_next = crt_top_index;
      e0_top_pos_next   = crt_top_pos;
    end else if (fold) begin
      e0_kind_next      = fold_kind;
      e0_r2n_next       = 1'b1;
      e0_top_index_next = fold_win_index;
      e0_top_pos_next   = fold_win_pos;
    end else begin
      e0_kind_next      = multi ? K_MULTI : modexp ? K_MODEXP : K_MODMUL;
      e0_r2n_next       = r2n;
      e0_top_index_next = top_index;
      e0_top_pos_next   = top_pos;
    end
  end

  // The shape is registered once more, so that the job's opcode selects stay
  // out of the command path. The engine first reads it in the cycle after its
  // go, and the programs hold a chain's shape from its go to its end.
  assign e0_shape_next = {
    e0_kind_next,
    e0_r2n_next,
    crt ? crt_window : window,
    crt ? crt_len : len,
    crt ? crt_squares : squares_n,
    crt ? crt_x_bits : x_exp_bits,
    e0_top_index_next,
    e0_top_pos_next,
    crt ? crt_mod : A_MOD,
    crt ? crt_np : A_NPRIME,
    crt ? crt_seed : A_TMP0,
    crt ? crt_rsq : A_RSQ,
    crt ? crt_base : A_BASE_A,
    A_BASE_B,
    crt ? crt_conv : A_TMP1,
    crt & crt_conv_base,
    crt ? crt_table_bank : 1'b1,
    crt ? crt_exp : A_EXP,
    A_EXP_Y,
    fold ? fold_a0 : crt_a0,
    fold ? fold_b0 : crt_b0,
    fold ? fold_d0 : crt_d0,
    crt_a1,
    crt_b1,
    crt_d1,
    crt_two & ~fold,
    crt & crt_mid,
    crt_a_mid,
    crt_d_mid,
    crt_plain | fold,
    fold & fold_a_one,
    fold & fold_b_one
  };

  always @(posedge clk) begin
    if (!rst_n) begin
      e0_shape_reg <= {E0_W{1'b0}};
    end else begin
      e0_shape_reg <= e0_shape_next;
    end
  end

  assign {e0_kind, e0_r2n, e0_window, e0_len, e0_squares, e0_x_bits, e0_top_index, e0_top_pos,
          e0_mod, e0_np, e0_seed, e0_rsq, e0_base, e0_base_b, e0_conv, e0_conv_base,
          e0_table_bank, e0_exp, e0_exp_b, e0_a0, e0_b0, e0_d0, e0_a1, e0_b1, e0_d1, e0_two,
          e0_mid, e0_a_mid, e0_d_mid, e0_plain, e0_a_one, e0_b_one} = e0_shape_reg;

  // FOLD PROGRAM
  wire fold_count_bad;

  ozp_exp_fold #(
      .POS_W(POS_W)
  ) u_fold (
      .clk       (clk),
      .rst_n     (rst_n),
      .go        (program_start && fold),
      .stop      (stop),
      .done      (fold_done),
      .modmul    (~modexp & ~multi),
      .multi     (multi),
      .window    (window),
      .len       (len),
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
      .prod_b_one(fold_b_one),
      .count_bad (fold_count_bad)
  );

  ozp_exp_engine #(
      .POS_W(POS_W)
  ) u_engine0 (
      .clk          (clk),
      .rst_n        (rst_n),
      .ctx          (ctx),
      .go           (eng_go[0]),
      .stop         (stop),
      .busy         (eng_busy[0]),
      .slot_wait    (eng_slot_wait[0]),
      .drained      (eng_drained[0]),
      .kind         (e0_kind),
      .r2n          (e0_r2n),
      .window       (e0_window),
      .len          (e0_len),
      .squares      (e0_squares),
      .x_bits       (e0_x_bits),
      .y_bits       (y_len),
      .top_index    (e0_top_index),
      .top_pos      (e0_top_pos),
      .mod_addr     (e0_mod),
      .np_addr      (e0_np),
      .seed_addr    (e0_seed),
      .rsq_addr     (e0_rsq),
      .base_addr    (e0_base),
      .base_b_addr  (e0_base_b),
      .conv_addr    (e0_conv),
      .conv_base    (e0_conv_base),
      .table_bank   (e0_table_bank),
      .exp_addr     (e0_exp),
      .exp_b_addr   (e0_exp_b),
      .prod_a0      (e0_a0),
      .prod_b0      (e0_b0),
      .prod_d0      (e0_d0),
      .prod_a1      (e0_a1),
      .prod_b1      (e0_b1),
      .prod_d1      (e0_d1),
      .prod_two     (e0_two),
      .prod_mid     (e0_mid),
      .prod_a_mid   (e0_a_mid),
      .prod_d_mid   (e0_d_mid),
      .prod_plain   (e0_plain),
      .prod_a_one   (e0_a_one),
      .prod_b_one   (e0_b_one),
      .joint        (multi),
      .chain_bad    (fold_count_bad),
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
      .win_bits     (win_bits),
      .win_check    (win_check)
  );

  ozp_exp_engine #(
      .POS_W(POS_W)
  ) u_engine1 (
      .clk          (clk),
      .rst_n        (rst_n),
      .ctx          (ctx),
      .go           (eng_go[1]),
      .stop         (stop),
      .busy         (eng_busy[1]),
      .slot_wait    (eng_slot_wait[1]),
      .drained      (eng_drained[1]),
      .kind         (crt_q_kind),
      .r2n          (1'b1),
      .window       (window),
      .len          (crt_q_len),
      .squares      (crt_q_squares),
      .x_bits       (crt_q_x_bits),
      .y_bits       (crt_q_x_bits),
      .top_index    (crt_q_top_index),
      .top_pos      (crt_q_top_pos),
      .mod_addr     (crt_q_mod),
      .np_addr      (crt_q_np),
      .seed_addr    (crt_q_seed),
      .rsq_addr     (crt_q_rsq),
      .base_addr    ({1'b1, `OZP_RG_BASE}),
      .base_b_addr  ({1'b1, `OZP_RG_BASE}),
      .conv_addr    ({1'b1, 11'h440}),
      .conv_base    (1'b0),
      .table_bank   (1'b1),
      .exp_addr     (A_DQ),
      .exp_b_addr   (A_DQ),
      .prod_a0      (crt_q_a0),
      .prod_b0      (crt_q_b0),
      .prod_d0      (crt_q_d0),
      .prod_a1      (crt_q_a1),
      .prod_b1      (crt_q_rsq),
      .prod_d1      ({1'b1, 11'h280}),
      .prod_two     (crt_q_two),
      .prod_mid     (crt_q_mid),
      .prod_a_mid   (A_R2Q),
      .prod_d_mid   ({1'b1, 11'h200}),
      .prod_plain   (1'b0),
      .prod_a_one   (1'b0),
      .prod_b_one   (crt_q_b_one),
      .joint        (1'b0),
      .chain_bad    (1'b0),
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
      .win_bits     (win_bits),
      .win_check    (win_check)
  );

  assign chain_busy = eng_busy[0];

  // ALU REQUESTS
  // A CRT job never enters the FOLD program, so crt picks between the two.
  always @(*) begin
    alu_op  = `OZP_ALU_CHECK;
    alu_len = len;
    alu_arg = {`OZP_ALU_ARG_W{1'b0}};
    alu_x   = {ctx, A_MOD};
    alu_y   = {ctx, A_MOD};
    alu_m   = {ctx, A_MOD};
    alu_dst = {ctx, A_TMP0};
    if (program_phase && crt) begin
      alu_op  = crt_alu_op;
      alu_len = crt_alu_len;
      alu_arg = crt_alu_arg;
      alu_x   = {ctx, crt_alu_x};
      alu_y   = {ctx, crt_alu_y};
      alu_m   = {ctx, crt_alu_m};
      alu_dst = {ctx, crt_alu_dst};
    end else if (rdbl_phase) begin
      alu_op  = `OZP_ALU_RDBL;
      alu_arg = 8'd128 + {1'b0, odd_n};
    end else if (finsub_phase) begin
      alu_op  = `OZP_ALU_FINSUB;
      alu_x   = {ctx, fold ? A_FOLD_ACC : A_TMP1};
      alu_dst = {ctx, A_TMP2};
    end else if (program_phase) begin
      alu_op  = fold_alu_op;
      alu_len = fold_alu_len;
      alu_arg = fold_alu_arg;
      alu_x   = {ctx, fold_alu_x};
      alu_y   = {ctx, fold_alu_y};
      alu_m   = {ctx, fold_alu_m};
      alu_dst = {ctx, fold_alu_dst};
    end else begin
      alu_op  = chk_op;
      alu_len = chk_len;
      alu_arg = chk_arg;
      alu_x   = chk_x;
      alu_m   = chk_m;
      alu_dst = chk_dst;
    end
  end

endmodule
