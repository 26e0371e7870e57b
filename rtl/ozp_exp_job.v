// Descriptor fields, job parameters and request lists of one context's job.
`include "ozp_defs.vh"

module ozp_exp_job (
    input wire                  clk,
    input wire                  rst_n,
    input wire [`OZP_CTX_W-1:0] ctx,

    // DESCRIPTOR
    input  wire                   capture,
    input  wire                   decode,
    input  wire [`OZP_DESC_W-1:0] job_desc,
    output wire [            7:0] check_status,
    output wire [`OZP_AXI_AW-1:0] ptr_result,
    output wire                   ptr_result_par,

    // JOB PARAMETERS
    output wire                   run,
    output wire                   modexp,
    output wire                   multi,
    output wire                   fold,
    output wire                   crt,
    output wire                   r2n,
    output wire                   r2p,
    output wire                   r2q,
    output wire [ `OZP_WIN_W-1:0] window,
    output wire [ `OZP_LEN_W-1:0] words,
    output wire [ `OZP_LEN_W-1:0] len,
    output wire [ `OZP_LEN_W-1:0] p_len,
    output wire [ `OZP_LEN_W-1:0] q_len,
    output wire [`OZP_BITS_W-1:0] x_len,
    output wire [`OZP_BITS_W-1:0] x_exp_bits,
    output wire [`OZP_BITS_W-1:0] y_len,
    output wire [`OZP_BITS_W-1:0] e_len,
    output wire [            3:0] squares_n,
    output wire [            3:0] squares_p,
    output wire [            3:0] squares_q,
    output wire [ `OZP_LEN_W-1:0] odd_n,
    output wire [ `OZP_LEN_W-1:0] odd_p,
    output wire [ `OZP_LEN_W-1:0] odd_q,

    // LOAD LIST
    input  wire [             3:0] ld_index,
    output wire [ `OZP_AXI_AW-1:0] ld_haddr,
    output wire [             9:0] ld_bytes,
    output wire [`OZP_SADDR_W-1:0] ld_dst,
    output wire [  `OZP_LEN_W-1:0] ld_words,
    output wire                    ld_enable,
    output wire                    ld_last,

    // CHECK LIST
    input  wire [               3:0] alu_index,
    output wire [ `OZP_ALU_OP_W-1:0] chk_op,
    output wire [    `OZP_LEN_W-1:0] chk_len,
    output wire [`OZP_ALU_ARG_W-1:0] chk_arg,
    output wire [  `OZP_SADDR_W-1:0] chk_x,
    output wire [  `OZP_SADDR_W-1:0] chk_m,
    output wire [  `OZP_SADDR_W-1:0] chk_dst,
    output wire                      check_last,
    output wire                      check_exponent,

    // HELD STATE CHECK
    input  wire check_enable,  // the job runs and is not stopped
    output wire desc_bad
);

  localparam LW = `OZP_LEN_W;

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

  wire run_check;
  wire window_bad;
  wire [2:0] trailing_n;
  wire [2:0] trailing_p;
  wire [2:0] trailing_q;
  wire [LW-1:0] len_n_field;
  wire [LW-1:0] len_p_field;
  wire [LW-1:0] len_q_field;

  wire reserved_new;

  // The tag goes back through the ring manager.
  wire unused_desc = ^job_desc[`OZP_D_TAG];

  assign reserved_new = (job_desc[`OZP_D_RSVD0] != 8'd0) || (job_desc[`OZP_D_RSVD1] != 16'd0) ||
      (job_desc[`OZP_D_RSVD2] != 16'd0);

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

  // OUTPUTS
  assign ptr_result = ptr_result_reg;
  assign run        = run_reg;
  assign modexp     = modexp_reg;
  assign multi      = multi_reg;
  assign fold       = fold_reg;
  assign crt        = crt_reg;
  assign r2n        = r2n_reg;
  assign r2p        = r2p_reg;
  assign r2q        = r2q_reg;
  assign window     = window_reg;
  assign words      = words_reg;
  assign len        = len_reg;
  assign p_len      = p_len_reg;
  assign q_len      = q_len_reg;
  assign x_len      = x_len_reg;
  assign x_exp_bits = x_exp_bits_reg;
  assign y_len      = y_len_reg;
  assign e_len      = e_len_reg;
  assign squares_n  = squares_reg;
  assign squares_p  = p_squares_reg;
  assign squares_q  = q_squares_reg;
  assign odd_n      = odd_part_reg;
  assign odd_p      = p_odd_reg;
  assign odd_q      = q_odd_reg;

  // DESCRIPTOR, LOAD AND CHECK LISTS
  ozp_exp_args u_args (
      .ctx           (ctx),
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
      .ld_index      (ld_index),
      .ld_haddr      (ld_haddr),
      .ld_bytes      (ld_bytes),
      .ld_dst        (ld_dst),
      .ld_words      (ld_words),
      .ld_enable     (ld_enable),
      .ld_last       (ld_last),
      .alu_index     (alu_index),
      .chk_op        (chk_op),
      .chk_len       (chk_len),
      .chk_arg       (chk_arg),
      .chk_x         (chk_x),
      .chk_m         (chk_m),
      .chk_dst       (chk_dst),
      .check_last    (check_last),
      .check_exponent(check_exponent)
  );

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
    end else if (capture) begin
      opcode_reg <= job_desc[`OZP_D_OPCODE];
      flags_reg <= job_desc[`OZP_D_FLAGS];
      window_field_reg <= job_desc[`OZP_D_WINDOW];
      n_words_reg <= job_desc[`OZP_D_NWORDS];
      p_words_reg <= job_desc[`OZP_D_PWORDS];
      q_words_reg <= job_desc[`OZP_D_QWORDS];
      x_bits_reg <= job_desc[`OZP_D_XBITS];
      y_bits_reg <= job_desc[`OZP_D_YBITS];
      e_bits_reg <= job_desc[`OZP_D_EBITS];
      reserved_reg     <= reserved_new;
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
  reg                   run_next;
  reg                   modexp_next;
  reg                   crt_next;
  reg  [`OZP_WIN_W-1:0] window_next;
  reg  [        LW-1:0] words_next;
  reg  [        LW-1:0] len_next;
  reg  [        LW-1:0] p_len_next;
  reg  [        LW-1:0] q_len_next;
  reg [`OZP_BITS_W-1:0] x_len_next;
  reg  [        LW-1:0] x_words_next;
  reg  [           9:0] x_bytes_next;
  reg  [        LW-1:0] y_words_next;
  reg  [           9:0] y_bytes_next;
  reg [`OZP_BITS_W-1:0] e_len_next;
  reg  [        LW-1:0] e_words_next;
  reg  [           9:0] e_bytes_next;
  reg                   multi_next;
  reg                   fold_next;
  wire [       LW-1:0] odd_n_next;
  wire [       LW-1:0] odd_p_next;
  wire [       LW-1:0] odd_q_next;
  wire [          3:0] squares_n_next;
  wire [          3:0] squares_p_next;
  wire [          3:0] squares_q_next;

  assign squares_n_next = 4'd6 + {1'b0, trailing_n};
  assign squares_p_next = 4'd6 + {1'b0, trailing_p};
  assign squares_q_next = 4'd6 + {1'b0, trailing_q};
  assign odd_n_next = len_n_field >> trailing_n;
  assign odd_p_next = len_p_field >> trailing_p;
  assign odd_q_next = len_q_field >> trailing_q;

  // sizes are clamped so that a rejected job still gives a small bound
  always @(*) begin
    run_next    = run_check;
    modexp_next = (opcode_reg == `OZP_OP_MODEXP);
    crt_next    = run_check && (opcode_reg == `OZP_OP_CRT);
    if (window_bad) begin
      window_next = 3'd1;
    end else if ((opcode_reg == `OZP_OP_MULTIEXP) && (window_field_reg > 8'd2)) begin
      // v = min(w, 2) for the joint table
      window_next = 3'd2;
    end else if ((opcode_reg == `OZP_OP_MODEXP) && (window_field_reg == 8'd5) &&
                 (n_words_reg == 16'd64)) begin
      // Every table read must touch the one table bank, and 32 entries of 65
      // words do not fit a bank.
      window_next = 3'd4;
    end else begin
      window_next = window_field_reg[`OZP_WIN_W-1:0];
    end
    words_next = run_check ? n_words_reg[LW-1:0] : 7'd1;
    len_next   = run_check ? len_n_field : 7'd2;
    p_len_next = (run_check && (opcode_reg == `OZP_OP_CRT)) ? len_p_field : 7'd2;
    q_len_next = (run_check && (opcode_reg == `OZP_OP_CRT)) ? len_q_field : 7'd2;
    if (run_check && (opcode_reg == `OZP_OP_CRT)) begin
      x_len_next = {p_words_reg[LW-1:0], 6'd0};
    end else if (run_check && (opcode_reg == `OZP_OP_MODEXP)) begin
      x_len_next = x_bits_reg[`OZP_BITS_W-1:0];
    end else if (run_check && (opcode_reg == `OZP_OP_MULTIEXP)) begin
      // the shorter exponent is padded to the longer
      x_len_next = (x_bits_reg > y_bits_reg) ? x_bits_reg[`OZP_BITS_W-1:0] :
          y_bits_reg[`OZP_BITS_W-1:0];
    end else begin
      x_len_next = 13'd1;
    end
    y_words_next = y_bits_reg[`OZP_BITS_W-1:6] + {6'd0, (y_bits_reg[5:0] != 6'd0)};
    y_bytes_next = y_bits_reg[12:3] + {9'd0, (y_bits_reg[2:0] != 3'd0)};
    multi_next = run_check && (opcode_reg == `OZP_OP_MULTIEXP);
    fold_next = run_check && flags_reg[`OZP_FLAG_FOLD];
    x_words_next = x_bits_reg[`OZP_BITS_W-1:6] + {6'd0, (x_bits_reg[5:0] != 6'd0)};
    x_bytes_next = x_bits_reg[12:3] + {9'd0, (x_bits_reg[2:0] != 3'd0)};
    e_len_next = (run_check && (opcode_reg == `OZP_OP_CRT)) ? e_bits_reg[`OZP_BITS_W-1:0] : 13'd1;
    e_words_next = e_bits_reg[`OZP_BITS_W-1:6] + {6'd0, (e_bits_reg[5:0] != 6'd0)};
    e_bytes_next = e_bits_reg[12:3] + {9'd0, (e_bits_reg[2:0] != 3'd0)};
  end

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
    end else if (decode) begin
      run_reg        <= run_next;
      modexp_reg     <= modexp_next;
      crt_reg        <= crt_next;
      r2n_reg        <= flags_reg[`OZP_FLAG_R2N];
      r2p_reg        <= flags_reg[`OZP_FLAG_R2P];
      r2q_reg        <= flags_reg[`OZP_FLAG_R2Q];
      window_reg     <= window_next;
      words_reg      <= words_next;
      len_reg        <= len_next;
      p_len_reg      <= p_len_next;
      q_len_reg      <= q_len_next;
      x_len_reg      <= x_len_next;
      x_exp_bits_reg <= x_bits_reg[`OZP_BITS_W-1:0];
      y_len_reg      <= y_bits_reg[`OZP_BITS_W-1:0];
      y_words_reg    <= y_words_next;
      y_bytes_reg    <= y_bytes_next;
      multi_reg      <= multi_next;
      fold_reg       <= fold_next;
      x_words_reg    <= x_words_next;
      x_bytes_reg    <= x_bytes_next;
      e_len_reg      <= e_len_next;
      e_words_reg    <= e_words_next;
      e_bytes_reg    <= e_bytes_next;
      squares_reg    <= squares_n_next;
      odd_part_reg   <= odd_n_next;
      p_squares_reg  <= squares_p_next;
      p_odd_reg      <= odd_p_next;
      q_squares_reg  <= squares_q_next;
      q_odd_reg      <= odd_q_next;
    end
  end

  // HELD STATE PARITY
  // Every pointer has a parity bit of its own, and the size fields and the
  // job parameters have one each, all set from the values being written.
  // The check runs in every cycle, so a field is never used for long after a
  // flip, and the context turns it into a detection while the job runs.
  localparam NUM_PTR = 13;

  reg  [NUM_PTR-1:0] ptr_par_reg;
  reg                field_par_reg;
  reg                param_par_reg;
  reg                bad_reg;
  wire [NUM_PTR-1:0] ptr_par_new;
  wire [NUM_PTR-1:0] ptr_par_now;
  wire               field_par_new;
  wire               field_par_now;
  wire               param_par_new;
  wire               param_par_now;

  assign ptr_par_new = {
    ^job_desc[`OZP_D_PTR_RES],
    ^job_desc[`OZP_D_PTR_N],
    ^job_desc[`OZP_D_PTR_A],
    ^job_desc[`OZP_D_PTR_B],
    ^job_desc[`OZP_D_PTR_X],
    ^job_desc[`OZP_D_PTR_Y],
    ^job_desc[`OZP_D_PTR_P],
    ^job_desc[`OZP_D_PTR_Q],
    ^job_desc[`OZP_D_PTR_QINV],
    ^job_desc[`OZP_D_PTR_E],
    ^job_desc[`OZP_D_PTR_R2N],
    ^job_desc[`OZP_D_PTR_R2P],
    ^job_desc[`OZP_D_PTR_R2Q]
  };
  assign ptr_par_now = {
    ^ptr_result_reg,
    ^ptr_n_reg,
    ^ptr_a_reg,
    ^ptr_b_reg,
    ^ptr_x_reg,
    ^ptr_y_reg,
    ^ptr_p_reg,
    ^ptr_q_reg,
    ^ptr_qinv_reg,
    ^ptr_e_reg,
    ^ptr_r2n_reg,
    ^ptr_r2p_reg,
    ^ptr_r2q_reg
  };

  assign field_par_new = ^{
    job_desc[`OZP_D_OPCODE],
    job_desc[`OZP_D_FLAGS],
    job_desc[`OZP_D_WINDOW],
    job_desc[`OZP_D_NWORDS],
    job_desc[`OZP_D_PWORDS],
    job_desc[`OZP_D_QWORDS],
    job_desc[`OZP_D_XBITS],
    job_desc[`OZP_D_YBITS],
    job_desc[`OZP_D_EBITS],
    reserved_new
  };
  assign field_par_now = ^{
    opcode_reg,
    flags_reg,
    window_field_reg,
    n_words_reg,
    p_words_reg,
    q_words_reg,
    x_bits_reg,
    y_bits_reg,
    e_bits_reg,
    reserved_reg
  };

  assign param_par_new = ^{
    run_next,
    modexp_next,
    crt_next,
    flags_reg[`OZP_FLAG_R2N],
    flags_reg[`OZP_FLAG_R2P],
    flags_reg[`OZP_FLAG_R2Q],
    window_next,
    words_next,
    len_next,
    p_len_next,
    q_len_next,
    x_len_next,
    x_bits_reg[`OZP_BITS_W-1:0],
    y_bits_reg[`OZP_BITS_W-1:0],
    y_words_next,
    y_bytes_next,
    multi_next,
    fold_next,
    x_words_next,
    x_bytes_next,
    e_len_next,
    e_words_next,
    e_bytes_next,
    squares_n_next,
    odd_n_next,
    squares_p_next,
    odd_p_next,
    squares_q_next,
    odd_q_next
  };
  assign param_par_now = ^{
    run_reg,
    modexp_reg,
    crt_reg,
    r2n_reg,
    r2p_reg,
    r2q_reg,
    window_reg,
    words_reg,
    len_reg,
    p_len_reg,
    q_len_reg,
    x_len_reg,
    x_exp_bits_reg,
    y_len_reg,
    y_words_reg,
    y_bytes_reg,
    multi_reg,
    fold_reg,
    x_words_reg,
    x_bytes_reg,
    e_len_reg,
    e_words_reg,
    e_bytes_reg,
    squares_reg,
    odd_part_reg,
    p_squares_reg,
    p_odd_reg,
    q_squares_reg,
    q_odd_reg
  };

  always @(posedge clk) begin
    if (!rst_n) begin
      ptr_par_reg   <= {NUM_PTR{1'b0}};
      field_par_reg <= 1'b0;
      param_par_reg <= 1'b0;
      bad_reg       <= 1'b0;
    end else begin
      if (capture) begin
        ptr_par_reg   <= ptr_par_new;
        field_par_reg <= field_par_new;
      end
      if (decode) begin
        param_par_reg <= param_par_new;
      end
      bad_reg <= (ptr_par_now != ptr_par_reg) || (field_par_now != field_par_reg) ||
          (param_par_now != param_par_reg);
    end
  end

  // The detection is held while the job runs unstopped, because the fault
  // manager takes detections only once the attempt's watchdog has started.
  // The retry reads the same held copy, so it fails again and the job ends
  // with a fault status.
  assign desc_bad = check_enable && bad_reg;

  // PTR_RESULT leaves with its own parity bit, which the DMA checks as it takes
  // the store request.
  assign ptr_result_par = ptr_par_reg[NUM_PTR-1];

endmodule
