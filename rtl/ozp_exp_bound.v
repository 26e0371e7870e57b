// Window counts, CRT chunk counts and the watchdog bound of a job, by shift-and-add.
`include "ozp_defs.vh"

module ozp_exp_bound #(
    parameter BOUND_W = 32,
    parameter POS_W   = 12
) (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire                   start,
    input  wire                   run,          // job runs a program
    input  wire                   modexp,
    input  wire                   multi,        // MULTIEXP, window v
    input  wire                   fold,         // every product its own chain and FOLD
    input  wire                   crt,
    input  wire                   r2n,
    input  wire                   r2p,
    input  wire                   r2q,
    input  wire [ `OZP_WIN_W-1:0] window,
    input  wire [`OZP_BITS_W-1:0] x_bits,       // X, or 64 P_WORDS for CRT
    input  wire [`OZP_BITS_W-1:0] e_bits,
    input  wire [`OZP_BITS_W-1:0] y_bits,       // MULTIEXP Y
    input  wire [ `OZP_LEN_W-1:0] words,        // s
    input  wire [ `OZP_LEN_W-1:0] p_words,
    input  wire [ `OZP_LEN_W-1:0] q_words,
    input  wire [            3:0] squares_n,    // m = 6 + v of each modulus
    input  wire [            3:0] squares_p,
    input  wire [            3:0] squares_q,
    input  wire [ `OZP_LEN_W-1:0] odd_n,        // t of each modulus
    input  wire [ `OZP_LEN_W-1:0] odd_p,
    input  wire [ `OZP_LEN_W-1:0] odd_q,
    output wire                   done,
    output wire [    BOUND_W-1:0] bound,
    output wire [      POS_W-1:0] top_index,    // W - 1 of X or dp
    output wire [      POS_W-1:0] top_pos,      // (W - 1) w
    output wire [      POS_W-1:0] top_index_q,
    output wire [      POS_W-1:0] top_pos_q,
    output wire [      POS_W-1:0] top_index_e,
    output wire [      POS_W-1:0] top_pos_e,
    output wire [            6:0] chunks_p,     // ceil(s / L_p)
    output wire [            6:0] chunks_q,     // ceil(s / L_q)
    output wire [            6:0] chunks_g      // ceil(s_q / L_p)
);

  localparam MPL_W = 16;
  localparam CNT_W = 5;
  localparam RECIP_SHIFT = 14;
  localparam [15:0] MODEXP_ALU_OPS = 16'd5;  // CHECK, CHECK or CMP, CMP, NPRIME, FINSUB
  localparam [15:0] MULTIEXP_ALU_OPS = 16'd7;  // two more CHECK or CMP
  localparam [15:0] CRT_ALU_OPS = 16'd16;  // 19 less the three RADD counted with the chunks
  localparam [BOUND_W-1:0] FIXED = 32'd4096;

  localparam STEP_IDLE = 4'd0;
  localparam STEP_DIV_P = 4'd1;
  localparam STEP_DIV_Q = 4'd2;
  localparam STEP_DIV_G = 4'd3;
  localparam STEP_TI_A = 4'd4;
  localparam STEP_TI_B = 4'd5;
  localparam STEP_TW_A = 4'd6;
  localparam STEP_TW_B = 4'd7;
  localparam STEP_LL_N = 4'd8;
  localparam STEP_LL_P = 4'd9;
  localparam STEP_LL_Q = 4'd10;
  localparam STEP_LL_B = 4'd11;
  localparam STEP_PN = 4'd12;
  localparam STEP_PP = 4'd13;
  localparam STEP_PQ = 4'd14;
  localparam STEP_ALU = 4'd15;

  reg  [           3:0] step_reg;
  reg                   load_reg;
  reg                   sum_reg;
  reg  [   BOUND_W-1:0] mcand_reg;
  reg  [     MPL_W-1:0] mplier_reg;
  reg  [   BOUND_W-1:0] prod_reg;
  reg  [     CNT_W-1:0] count_reg;
  reg  [           7:0] rem_reg;  // signed remainder of a division
  reg  [           6:0] quot_reg;
  reg  [           6:0] chunks_p_reg;
  reg  [           6:0] chunks_q_reg;
  reg  [           6:0] chunks_g_reg;
  reg  [     POS_W-1:0] ti_a_reg;
  reg  [     POS_W-1:0] ti_b_reg;
  reg  [     POS_W+2:0] tw_a_reg;
  reg  [     POS_W+2:0] tw_b_reg;
  reg  [          13:0] ll_n_reg;
  reg  [          13:0] ll_p_reg;
  reg  [          13:0] ll_q_reg;
  reg  [          13:0] ll_b_reg;
  reg  [   BOUND_W-1:0] total_reg;
  reg                   done_reg;

  // job terms, registered once the counts they use have settled
  reg  [          15:0] products_n_reg;
  reg  [          15:0] products_p_reg;
  reg  [          15:0] products_q_reg;
  reg  [          15:0] alu_units_reg;
  reg  [          15:0] chains_reg;
  reg  [          11:0] io_words_reg;
  reg  [   BOUND_W-1:0] closing_reg;

  reg  [   BOUND_W-1:0] op_mcand;
  reg  [     MPL_W-1:0] op_mplier;
  reg  [     CNT_W-1:0] op_count;
  reg  [           7:0] div_num;
  reg  [           7:0] div_den;
  reg  [          14:0] recip;
  wire                  div_step;
  wire [   BOUND_W-1:0] prod_next;
  wire [`OZP_LEN_W-1:0] len_n;
  wire [`OZP_LEN_W-1:0] len_p;
  wire [`OZP_LEN_W-1:0] len_q;
  wire [`OZP_LEN_W-1:0] len_b;
  wire [`OZP_LEN_W-1:0] x_words;
  wire [`OZP_LEN_W-1:0] e_words;
  wire [`OZP_LEN_W-1:0] y_words;
  wire [          15:0] table_size;
  wire [          15:0] products_n;
  wire [          15:0] products_p;
  wire [          15:0] products_q;
  wire [          15:0] alu_units;
  wire [          15:0] chains;
  wire [          11:0] io_words;
  wire [     POS_W-1:0] ti_e;
  wire [   BOUND_W-1:0] closing;

  // JOB TERMS
  assign len_n = words + 1'b1;
  assign len_p = p_words + 1'b1;
  assign len_q = q_words + 1'b1;
  assign len_b = (p_words > q_words) ? len_p : len_q;
  assign x_words = x_bits[`OZP_BITS_W-1:6] + {6'd0, (x_bits[5:0] != 6'd0)};
  assign y_words = y_bits[`OZP_BITS_W-1:6] + {6'd0, (y_bits[5:0] != 6'd0)};
  assign e_words = e_bits[`OZP_BITS_W-1:6] + {6'd0, (e_bits[5:0] != 6'd0)};
  assign table_size = multi ? 16'd1 << {window, 1'b0} : 16'd1 << window;
  assign ti_e = e_bits[POS_W:1] - {{(POS_W - 1) {1'b0}}, ~e_bits[0]};

  // products of each length
  assign products_n = !run ? 16'd0 :
      (crt ? 16'd5 + {3'd0, ti_e, 1'b0} + {4'd0, ti_e} :
       (modexp | multi) ? table_size + {1'b0, tw_a_reg} + {4'd0, ti_a_reg} + 16'd1 : 16'd2) +
      ((r2n || fold) ? 16'd0 : {12'd0, squares_n}) - ((fold && !modexp && !multi) ? 16'd1 : 16'd0);
  assign products_p = !(run && crt) ? 16'd0 :
      {8'd0, chunks_p_reg, 1'b0} + table_size + {1'b0, tw_a_reg} + {4'd0, ti_a_reg} - 16'd1 +
      {8'd0, chunks_g_reg, 1'b0} + (r2p ? 16'd0 : {12'd0, squares_p});
  assign products_q = !(run && crt) ? 16'd0 :
      {8'd0, chunks_q_reg, 1'b0} + table_size + {1'b0, tw_b_reg} + {4'd0, ti_b_reg} - 16'd1 +
      (r2q ? 16'd0 : {12'd0, squares_q});

  // ALU operations and RDBL passes
  assign alu_units = !run ? 16'd0 :
      (crt ? CRT_ALU_OPS + {9'd0, chunks_p_reg} + {9'd0, chunks_q_reg} + {9'd0, chunks_g_reg} +
       (r2p ? 16'd0 : 16'd130 + {9'd0, odd_p}) + (r2q ? 16'd0 : 16'd130 + {9'd0, odd_q}) :
       multi ? MULTIEXP_ALU_OPS : MODEXP_ALU_OPS) +
      (fold ? 16'd1 + {products_n_reg[14:0], 1'b0} + products_n_reg :
       r2n ? 16'd0 : 16'd129 + {9'd0, odd_n});

  assign chains = (run && fold) ? products_n_reg : !(run && crt) ? 16'd1 :
      16'd6 + {9'd0, chunks_p_reg} + {9'd0, chunks_q_reg} + {9'd0, chunks_g_reg} +
      {15'd0, ~r2p} + {15'd0, ~r2q} + {15'd0, ~r2n};

  assign io_words = !run ? 12'd0 :
      (crt ? {4'd0, len_p, 1'b0} + {5'd0, p_words} + {5'd0, len_q} +
       {5'd0, q_words} + {4'd0, len_n, 1'b0} + {5'd0, e_words} +
       (r2p ? {5'd0, len_p} : 12'd0) + (r2q ? {5'd0, len_q} : 12'd0) :
       modexp ? {4'd0, len_n, 1'b0} + {5'd0, x_words} :
       multi ? {4'd0, len_n, 1'b0} + {5'd0, len_n} + {5'd0, x_words} + {5'd0, y_words} :
       {4'd0, len_n, 1'b0} + {5'd0, len_n}) +
      (r2n ? {5'd0, len_n} : 12'd0) + {5'd0, words};

  // closing terms: 512 per chain, 4 per word moved, the plain product
  assign closing = FIXED + {7'd0, chains_reg, 9'd0} + {18'd0, io_words_reg, 2'd0} +
      ((run && crt) ? {18'd0, ll_b_reg} : {BOUND_W{1'b0}});

  // TERM REGISTERS
  // Every input of these sums settles at least 30 cycles before the step that
  // reads the sum, so the stages add no latency to the bound.
  always @(posedge clk) begin
    if (!rst_n) begin
      products_n_reg <= 16'd0;
      products_p_reg <= 16'd0;
      products_q_reg <= 16'd0;
      alu_units_reg  <= 16'd0;
      chains_reg     <= 16'd0;
      io_words_reg   <= 12'd0;
      closing_reg    <= {BOUND_W{1'b0}};
    end else begin
      products_n_reg <= products_n;
      products_p_reg <= products_p;
      products_q_reg <= products_q;
      alu_units_reg  <= alu_units;
      chains_reg     <= chains;
      io_words_reg   <= io_words;
      closing_reg    <= closing;
    end
  end

  // floor(y / w) = (y * recip) >> 14 for y below 4096
  always @(*) begin
    case (window)
      3'd1: recip = 15'd16384;
      3'd2: recip = 15'd8192;
      3'd3: recip = 15'd5462;
      3'd4: recip = 15'd4096;
      default: recip = 15'd3277;
    endcase
  end

  // DIVIDEND AND DIVISOR
  always @(*) begin
    div_num = {1'b0, words};
    div_den = {1'b0, len_p};
    case (step_reg)
      STEP_DIV_Q: div_den = {1'b0, len_q};
      STEP_DIV_G: div_num = {1'b0, q_words};
      default: div_num = {1'b0, words};
    endcase
  end

  // OPERANDS PER STEP
  always @(*) begin
    op_mcand  = {BOUND_W{1'b0}};
    op_mplier = {MPL_W{1'b0}};
    op_count  = {CNT_W{1'b0}};
    case (step_reg)
      STEP_TI_A: begin
        op_mcand  = {17'd0, recip};
        op_mplier = {4'd0, x_bits[POS_W-1:0] - 1'b1};
        op_count  = 5'd12;
      end
      STEP_TI_B: begin
        op_mcand  = {17'd0, recip};
        op_mplier = {3'd0, q_words, 6'd0} - 16'd1;
        op_count  = 5'd12;
      end
      STEP_TW_A: begin
        op_mcand  = {20'd0, ti_a_reg};
        op_mplier = {13'd0, window};
        op_count  = 5'd3;
      end
      STEP_TW_B: begin
        op_mcand  = {20'd0, ti_b_reg};
        op_mplier = {13'd0, window};
        op_count  = 5'd3;
      end
      STEP_LL_N: begin
        op_mcand  = {25'd0, len_n} + 32'd73;
        op_mplier = {9'd0, len_n};
        op_count  = 5'd8;
      end
      STEP_LL_P: begin
        op_mcand  = {25'd0, len_p} + 32'd73;
        op_mplier = {9'd0, len_p};
        op_count  = 5'd8;
      end
      STEP_LL_Q: begin
        op_mcand  = {25'd0, len_q} + 32'd73;
        op_mplier = {9'd0, len_q};
        op_count  = 5'd8;
      end
      STEP_LL_B: begin
        op_mcand  = {25'd0, len_b} + 32'd73;
        op_mplier = {9'd0, len_b};
        op_count  = 5'd8;
      end
      STEP_PN: begin
        op_mcand  = {18'd0, ll_n_reg};
        op_mplier = products_n_reg;
        op_count  = 5'd16;
      end
      STEP_PP: begin
        op_mcand  = {18'd0, ll_p_reg};
        op_mplier = products_p_reg;
        op_count  = 5'd16;
      end
      STEP_PQ: begin
        op_mcand  = {18'd0, ll_q_reg};
        op_mplier = products_q_reg;
        op_count  = 5'd16;
      end
      STEP_ALU: begin
        op_mcand  = {20'd0, len_n, 5'd0} + 32'd256;
        op_mplier = alu_units_reg;
        op_count  = 5'd16;
      end
      default: begin
        op_count = {CNT_W{1'b0}};
      end
    endcase
  end

  assign prod_next = prod_reg + (mplier_reg[0] ? mcand_reg : {BOUND_W{1'b0}});
  assign div_step  = (step_reg == STEP_DIV_P) | (step_reg == STEP_DIV_Q) | (step_reg == STEP_DIV_G);

  // SHIFT AND ADD, SUBTRACT AND COUNT
  always @(posedge clk) begin
    if (!rst_n) begin
      step_reg     <= STEP_IDLE;
      load_reg     <= 1'b0;
      sum_reg      <= 1'b0;
      mcand_reg    <= {BOUND_W{1'b0}};
      mplier_reg   <= {MPL_W{1'b0}};
      prod_reg     <= {BOUND_W{1'b0}};
      count_reg    <= {CNT_W{1'b0}};
      rem_reg      <= 8'd0;
      quot_reg     <= 7'd0;
      chunks_p_reg <= 7'd1;
      chunks_q_reg <= 7'd1;
      chunks_g_reg <= 7'd1;
      ti_a_reg     <= {POS_W{1'b0}};
      ti_b_reg     <= {POS_W{1'b0}};
      tw_a_reg     <= {(POS_W + 3) {1'b0}};
      tw_b_reg     <= {(POS_W + 3) {1'b0}};
      ll_n_reg     <= 14'd0;
      ll_p_reg     <= 14'd0;
      ll_q_reg     <= 14'd0;
      ll_b_reg     <= 14'd0;
      total_reg    <= {BOUND_W{1'b0}};
      done_reg     <= 1'b0;
    end else begin
      done_reg <= 1'b0;
      if (start) begin
        step_reg  <= STEP_DIV_P;
        load_reg  <= 1'b1;
        sum_reg   <= 1'b0;
        total_reg <= {BOUND_W{1'b0}};
      end else if (sum_reg) begin
        total_reg <= total_reg + closing_reg;
        sum_reg   <= 1'b0;
        done_reg  <= 1'b1;
      end else if (div_step) begin
        if (load_reg) begin
          rem_reg  <= div_num;
          quot_reg <= 7'd0;
          load_reg <= 1'b0;
        end else if (!rem_reg[7] && (rem_reg != 8'd0)) begin
          rem_reg  <= rem_reg - div_den;
          quot_reg <= quot_reg + 1'b1;
        end else begin
          load_reg <= 1'b1;
          step_reg <= step_reg + 1'b1;
          case (step_reg)
            STEP_DIV_P: chunks_p_reg <= quot_reg;
            STEP_DIV_Q: chunks_q_reg <= quot_reg;
            default:    chunks_g_reg <= quot_reg;
          endcase
        end
      end else if (step_reg != STEP_IDLE) begin
        if (load_reg) begin
          mcand_reg  <= op_mcand;
          mplier_reg <= op_mplier;
          prod_reg   <= {BOUND_W{1'b0}};
          count_reg  <= op_count;
          load_reg   <= 1'b0;
        end else begin
          prod_reg   <= prod_next;
          mcand_reg  <= {mcand_reg[BOUND_W-2:0], 1'b0};
          mplier_reg <= {1'b0, mplier_reg[MPL_W-1:1]};
          count_reg  <= count_reg - 1'b1;
          if (count_reg == 5'd1) begin
            load_reg <= 1'b1;
            step_reg <= step_reg + 1'b1;
            case (step_reg)
              STEP_TI_A: ti_a_reg <= prod_next[RECIP_SHIFT+POS_W-1:RECIP_SHIFT];
              STEP_TI_B: ti_b_reg <= prod_next[RECIP_SHIFT+POS_W-1:RECIP_SHIFT];
              STEP_TW_A: tw_a_reg <= prod_next[POS_W+2:0];
              STEP_TW_B: tw_b_reg <= prod_next[POS_W+2:0];
              STEP_LL_N: ll_n_reg <= prod_next[13:0];
              STEP_LL_P: ll_p_reg <= prod_next[13:0];
              STEP_LL_Q: ll_q_reg <= prod_next[13:0];
              STEP_LL_B: ll_b_reg <= prod_next[13:0];
              STEP_ALU: begin
                total_reg <= total_reg + prod_next;
                sum_reg   <= 1'b1;
                step_reg  <= STEP_IDLE;
              end
              default:   total_reg <= total_reg + prod_next;
            endcase
          end
        end
      end
    end
  end

  assign done        = done_reg;
  assign bound       = total_reg;
  assign top_index   = ti_a_reg;
  assign top_pos     = tw_a_reg[POS_W-1:0];
  assign top_index_q = ti_b_reg;
  assign top_pos_q   = tw_b_reg[POS_W-1:0];
  assign top_index_e = ti_e;
  assign top_pos_e   = {ti_e[POS_W-2:0], 1'b0};
  assign chunks_p    = chunks_p_reg;
  assign chunks_q    = chunks_q_reg;
  assign chunks_g    = chunks_g_reg;

endmodule
