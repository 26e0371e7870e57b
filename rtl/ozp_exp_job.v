// Descriptor fields, job parameters and request lists of one context's job.
`include "ozp_defs.vh"

module ozp_exp_job #(
    parameter [`OZP_CTX_W-1:0] CTX = 2'd0
) (
    input wire clk,
    input wire rst_n,

    // DESCRIPTOR
    input  wire                   capture,
    input  wire                   decode,
    input  wire [`OZP_DESC_W-1:0] job_desc,
    output wire [            7:0] check_status,
    output wire [`OZP_AXI_AW-1:0] ptr_result,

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
    output wire                      check_exponent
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

  // The tag goes back through the ring manager.
  wire unused_desc = ^job_desc[`OZP_D_TAG];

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
    end else if (decode) begin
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

endmodule
