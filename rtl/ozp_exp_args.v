// Descriptor checks, operand loads and argument checks of a job, as its request lists.
`include "ozp_defs.vh"

module ozp_exp_args (
    input wire [`OZP_CTX_W-1:0] ctx,

    // DESCRIPTOR FIELDS
    input  wire [ 7:0] opcode,
    input  wire [ 7:0] flags,
    input  wire [ 7:0] window_field,
    input  wire [15:0] n_words,
    input  wire [15:0] p_words,
    input  wire [15:0] q_words,
    input  wire [15:0] x_bits,
    input  wire [15:0] y_bits,
    input  wire [15:0] e_bits,
    input  wire        reserved,
    output reg  [ 7:0] check_status,
    output reg         run_check,
    output reg         window_bad,

    // JOB PARAMETERS
    input wire                   modexp,
    input wire                   multi,
    input wire                   crt,
    input wire                   fold,
    input wire                   r2n,
    input wire                   r2p,
    input wire                   r2q,
    input wire [ `OZP_LEN_W-1:0] words,
    input wire [ `OZP_LEN_W-1:0] len,
    input wire [ `OZP_LEN_W-1:0] p_len,
    input wire [ `OZP_LEN_W-1:0] q_len,
    input wire [ `OZP_LEN_W-1:0] x_words,
    input wire [            9:0] x_bytes,
    input wire [            5:0] x_exp_bits,  // X_BITS mod 64
    input wire [ `OZP_LEN_W-1:0] y_words,
    input wire [            9:0] y_bytes,
    input wire [            5:0] y_len,       // Y_BITS mod 64
    input wire [ `OZP_LEN_W-1:0] e_words,
    input wire [            9:0] e_bytes,
    input wire [            5:0] e_len,       // E_BITS mod 64
    input wire [`OZP_AXI_AW-1:0] ptr_n,
    input wire [`OZP_AXI_AW-1:0] ptr_a,
    input wire [`OZP_AXI_AW-1:0] ptr_b,
    input wire [`OZP_AXI_AW-1:0] ptr_x,
    input wire [`OZP_AXI_AW-1:0] ptr_y,
    input wire [`OZP_AXI_AW-1:0] ptr_p,
    input wire [`OZP_AXI_AW-1:0] ptr_q,
    input wire [`OZP_AXI_AW-1:0] ptr_qinv,
    input wire [`OZP_AXI_AW-1:0] ptr_e,
    input wire [`OZP_AXI_AW-1:0] ptr_r2n,
    input wire [`OZP_AXI_AW-1:0] ptr_r2p,
    input wire [`OZP_AXI_AW-1:0] ptr_r2q,

    // LOAD LIST
    input  wire [             3:0] ld_index,
    output reg  [ `OZP_AXI_AW-1:0] ld_haddr,
    output reg  [             9:0] ld_bytes,
    output reg  [`OZP_SADDR_W-1:0] ld_dst,
    output reg  [  `OZP_LEN_W-1:0] ld_words,
    output reg                     ld_enable,
    output reg                     ld_last,

    // CHECK LIST
    input  wire [               3:0] alu_index,
    output reg  [ `OZP_ALU_OP_W-1:0] chk_op,
    output reg  [    `OZP_LEN_W-1:0] chk_len,
    output reg  [`OZP_ALU_ARG_W-1:0] chk_arg,
    output reg  [  `OZP_SADDR_W-1:0] chk_x,
    output reg  [  `OZP_SADDR_W-1:0] chk_m,
    output reg  [  `OZP_SADDR_W-1:0] chk_dst,
    output reg                       check_last,
    output reg                       check_exponent
);

  localparam SW = `OZP_SADDR_W;

  // STORE ADDRESSES
  wire [SW-1:0] a_mod = {ctx, 1'b0, `OZP_RG_MOD};
  wire [SW-1:0] a_nprime = {ctx, 1'b0, `OZP_RG_NPRIME};
  wire [SW-1:0] a_exp = {ctx, 1'b0, `OZP_RG_EXP};
  wire [SW-1:0] a_exp_y = {ctx, 1'b1, `OZP_RG_EXP};
  wire [SW-1:0] a_rsq = {ctx, 1'b0, `OZP_RG_RSQ};
  wire [SW-1:0] a_base_a = {ctx, 1'b0, `OZP_RG_BASE};
  wire [SW-1:0] a_base_b = {ctx, 1'b1, `OZP_RG_BASE};
  wire [SW-1:0] a_tmp0 = {ctx, 1'b0, `OZP_RG_TMP0};
  wire [SW-1:0] a_fold_ck = {ctx, 1'b0, 11'h422};

  // CRT operand places, as in the region map
  wire [SW-1:0] a_p = {ctx, 1'b0, `OZP_RG_MOD};
  wire [SW-1:0] a_q = {ctx, 1'b1, `OZP_RG_MOD};
  wire [SW-1:0] a_dp = {ctx, 1'b0, `OZP_RG_EXP};
  wire [SW-1:0] a_dq = {ctx, 1'b1, `OZP_RG_EXP};
  wire [SW-1:0] a_r2p = {ctx, 1'b0, `OZP_RG_RSQ};
  wire [SW-1:0] a_r2q = {ctx, 1'b1, `OZP_RG_RSQ};
  wire [SW-1:0] a_n = {ctx, 1'b0, `OZP_RG_BASE};
  wire [SW-1:0] a_e = {ctx, 1'b1, `OZP_RG_BASE};
  wire [SW-1:0] a_c = {ctx, 1'b0, `OZP_RG_TMP0};
  wire [SW-1:0] a_r2n = {ctx, 1'b1, `OZP_RG_TMP0};
  wire [SW-1:0] a_qinv = {ctx, 1'b0, `OZP_RG_TMP2};
  wire [SW-1:0] a_q_nprime = {ctx, 1'b1, `OZP_RG_NPRIME};

  reg size_bad;
  reg opcode_bad;
  wire check_last_plain;  // index of FPREP, after the checks and NPRIME

  assign check_last_plain = (alu_index == (multi ? 4'd6 : 4'd4));

  // DESCRIPTOR CHECKS 1 AND 2
  always @(*) begin
    opcode_bad = (opcode == 8'd0) || (opcode > `OZP_OP_MODMUL) ||
        ((flags & ~`OZP_FLAG_MASK) != 8'd0) ||
        ((opcode == `OZP_OP_CRT) && flags[`OZP_FLAG_FOLD]) || reserved;
    window_bad = (window_field == 8'd0) || (window_field > `OZP_MAX_WIN);
    case (opcode)
      `OZP_OP_MODEXP: begin
        size_bad = (n_words == 16'd0) || (n_words > `OZP_MAX_S) ||
            (x_bits == 16'd0) || (x_bits > `OZP_MAX_BITS);
      end
      `OZP_OP_MULTIEXP: begin
        size_bad = (n_words == 16'd0) || (n_words > `OZP_MAX_S) ||
            (x_bits == 16'd0) || (x_bits > `OZP_MAX_BITS) ||
            (y_bits == 16'd0) || (y_bits > `OZP_MAX_BITS);
      end
      `OZP_OP_MODMUL: begin
        size_bad = (n_words == 16'd0) || (n_words > `OZP_MAX_S);
      end
      default: begin
        size_bad = (p_words == 16'd0) || (p_words > `OZP_MAX_HALF) ||
            (q_words == 16'd0) || (q_words > `OZP_MAX_HALF) ||
            ((n_words != p_words + q_words) &&
             (n_words != p_words + q_words - 16'd1)) ||
            (e_bits == 16'd0) || (e_bits > `OZP_MAX_BITS);
      end
    endcase

    run_check = 1'b0;
    if (opcode_bad) begin
      check_status = `OZP_ST_BAD_OPCODE;
    end else if (window_bad || size_bad) begin
      check_status = `OZP_ST_BAD_SIZE;
    end else begin
      check_status = `OZP_ST_OK;
      run_check    = 1'b1;
    end
  end

  // OPERAND LOADS
  always @(*) begin
    ld_haddr  = ptr_n;
    ld_bytes  = {words, 3'd0};
    ld_dst    = a_mod;
    ld_words  = len;
    ld_enable = 1'b1;
    if (crt) begin
      case (ld_index)
        4'd0: begin
          ld_haddr = ptr_p;
          ld_bytes = {p_len - 1'b1, 3'd0};
          ld_dst   = a_p;
          ld_words = p_len;
        end
        4'd1: begin
          ld_haddr = ptr_q;
          ld_bytes = {q_len - 1'b1, 3'd0};
          ld_dst   = a_q;
          ld_words = q_len;
        end
        4'd2: begin
          ld_haddr = ptr_x;
          ld_bytes = {p_len - 1'b1, 3'd0};
          ld_dst   = a_dp;
          ld_words = p_len - 1'b1;
        end
        4'd3: begin
          ld_haddr = ptr_y;
          ld_bytes = {q_len - 1'b1, 3'd0};
          ld_dst   = a_dq;
          ld_words = q_len - 1'b1;
        end
        4'd4: begin
          ld_haddr = ptr_qinv;
          ld_bytes = {p_len - 1'b1, 3'd0};
          ld_dst   = a_qinv;
          ld_words = p_len;
        end
        4'd5: begin
          ld_haddr = ptr_n;
          ld_dst   = a_n;
        end
        4'd6: begin
          ld_haddr = ptr_a;
          ld_dst   = a_c;
        end
        4'd7: begin
          ld_haddr = ptr_e;
          ld_bytes = e_bytes;
          ld_dst   = a_e;
          ld_words = e_words;
        end
        4'd8: begin
          ld_haddr  = ptr_r2p;
          ld_bytes  = {p_len - 1'b1, 3'd0};
          ld_dst    = a_r2p;
          ld_words  = p_len;
          ld_enable = r2p;
        end
        4'd9: begin
          ld_haddr  = ptr_r2q;
          ld_bytes  = {q_len - 1'b1, 3'd0};
          ld_dst    = a_r2q;
          ld_words  = q_len;
          ld_enable = r2q;
        end
        default: begin
          ld_haddr  = ptr_r2n;
          ld_dst    = a_r2n;
          ld_enable = r2n;
        end
      endcase
      ld_last = (ld_index == 4'd10);
    end else begin
      case (ld_index)
        4'd1: begin
          ld_haddr = ptr_a;
          ld_dst   = a_base_a;
        end
        4'd2: begin
          if (modexp) begin
            ld_haddr = ptr_x;
            ld_bytes = x_bytes;
            ld_dst   = a_exp;
            ld_words = x_words;
          end else begin
            ld_haddr = ptr_b;
            ld_dst   = a_base_b;
          end
        end
        4'd3: begin
          // X of MULTIEXP after B
          ld_haddr  = ptr_x;
          ld_bytes  = x_bytes;
          ld_dst    = a_exp;
          ld_words  = x_words;
          ld_enable = multi;
        end
        4'd4: begin
          ld_haddr  = ptr_y;
          ld_bytes  = y_bytes;
          ld_dst    = a_exp_y;
          ld_words  = y_words;
          ld_enable = multi;
        end
        4'd5: begin
          ld_haddr  = ptr_r2n;
          ld_dst    = a_rsq;
          ld_enable = r2n;
        end
        default: begin
          ld_haddr = ptr_n;
        end
      endcase
      ld_last = (ld_index == 4'd5);
    end
  end

  // ARGUMENT CHECKS
  always @(*) begin
    chk_op         = `OZP_ALU_CHECK;
    chk_len        = len;
    chk_arg        = {`OZP_ALU_ARG_W{1'b0}};
    chk_x          = a_mod;
    chk_m          = a_mod;
    chk_dst        = a_tmp0;
    check_last     = 1'b0;
    check_exponent = 1'b0;
    if (fold && check_last_plain) begin
      // check 8 after every other check
      chk_op     = `OZP_ALU_FPREP;
      chk_dst    = a_fold_ck;
      check_last = 1'b1;
    end else if (crt) begin
      // in load order: p, q and their n', dp, dq, N, c < N, e
      check_last = (alu_index == 4'd8);
      case (alu_index)
        4'd0: begin
          chk_len = p_len - 1'b1;
          chk_x   = a_p;
        end
        4'd1: begin
          chk_len = q_len - 1'b1;
          chk_x   = a_q;
        end
        4'd2: begin
          chk_op  = `OZP_ALU_NPRIME;
          chk_len = p_len;
          chk_x   = a_p;
          chk_m   = a_p;
          chk_dst = a_nprime;
        end
        4'd3: begin
          chk_op  = `OZP_ALU_NPRIME;
          chk_len = q_len;
          chk_x   = a_q;
          chk_m   = a_q;
          chk_dst = a_q_nprime;
        end
        4'd4: begin
          chk_len        = p_len - 1'b1;
          chk_x          = a_dp;
          check_exponent = 1'b1;
        end
        4'd5: begin
          chk_len        = q_len - 1'b1;
          chk_x          = a_dq;
          check_exponent = 1'b1;
        end
        4'd6: begin
          chk_len = words;
          chk_x   = a_n;
        end
        4'd7: begin
          chk_op = `OZP_ALU_CMP;
          chk_x  = a_c;
          chk_m  = a_n;
        end
        default: begin
          chk_len        = e_words;
          chk_arg        = {2'd0, e_len};
          chk_x          = a_e;
          check_exponent = 1'b1;
        end
      endcase
    end else if (multi) begin
      // N, X, Y, A < N, B < N, n'
      check_last = (alu_index == 4'd5) & ~fold;
      case (alu_index)
        4'd0: begin
          chk_len = words;
        end
        4'd1: begin
          chk_len        = x_words;
          chk_arg        = {2'd0, x_exp_bits};
          chk_x          = a_exp;
          check_exponent = 1'b1;
        end
        4'd2: begin
          chk_len        = y_words;
          chk_arg        = {2'd0, y_len};
          chk_x          = a_exp_y;
          check_exponent = 1'b1;
        end
        4'd3: begin
          chk_op = `OZP_ALU_CMP;
          chk_x  = a_base_a;
        end
        4'd4: begin
          chk_op = `OZP_ALU_CMP;
          chk_x  = a_base_b;
        end
        default: begin
          chk_op  = `OZP_ALU_NPRIME;
          chk_dst = a_nprime;
        end
      endcase
    end else begin
      check_last = (alu_index == 4'd3) & ~fold;
      case (alu_index)
        4'd0: begin
          chk_len = words;
        end
        4'd1: begin
          if (modexp) begin
            chk_len        = x_words;
            chk_arg        = {2'd0, x_exp_bits};
            chk_x          = a_exp;
            check_exponent = 1'b1;
          end else begin
            chk_op = `OZP_ALU_CMP;
            chk_x  = a_base_b;
          end
        end
        4'd2: begin
          chk_op = `OZP_ALU_CMP;
          chk_x  = a_base_a;
        end
        default: begin
          chk_op  = `OZP_ALU_NPRIME;
          chk_dst = a_nprime;
        end
      endcase
    end
  end

endmodule
