// Window count and watchdog bound of a job, by shift-and-add over a few dozen cycles.
`include "ozp_defs.vh"

module ozp_exp_bound #(
    parameter BOUND_W = 32,
    parameter POS_W   = 12
) (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire                   start,
    input  wire                   run,        // job runs a program
    input  wire                   modexp,     // MODEXP, else MODMUL
    input  wire                   r2n,
    input  wire [ `OZP_WIN_W-1:0] window,
    input  wire [`OZP_BITS_W-1:0] x_bits,
    input  wire [ `OZP_LEN_W-1:0] words,      // s
    input  wire [            3:0] squares,    // m = 6 + v
    input  wire [ `OZP_LEN_W-1:0] odd_part,   // t
    output wire                   done,
    output wire [    BOUND_W-1:0] bound,
    output wire [      POS_W-1:0] top_index,  // W_X - 1
    output wire [      POS_W-1:0] top_pos     // (W_X - 1) w
);

  localparam MPL_W = 16;
  localparam CNT_W = 4;
  localparam RECIP_SHIFT = 14;
  localparam ALU_OPS = 8'd5;  // CHECK, CHECK or CMP, CMP, NPRIME, FINSUB
  localparam FIXED = 32'd4608;  // 512 + 4096

  localparam STEP_IDLE = 3'd0;
  localparam STEP_RECIP = 3'd1;
  localparam STEP_QW = 3'd2;
  localparam STEP_LL = 3'd3;
  localparam STEP_PL = 3'd4;
  localparam STEP_ALU = 3'd5;
  localparam STEP_SUM = 3'd6;

  reg  [           2:0] step_reg;
  reg                   load_reg;
  reg  [   BOUND_W-1:0] mcand_reg;
  reg  [     MPL_W-1:0] mplier_reg;
  reg  [   BOUND_W-1:0] prod_reg;
  reg  [     CNT_W-1:0] count_reg;
  reg  [     POS_W-1:0] q_reg;
  reg  [     POS_W+2:0] qw1_reg;
  reg  [          13:0] ll_reg;
  reg  [   BOUND_W-1:0] total_reg;
  reg                   done_reg;

  reg  [   BOUND_W-1:0] op_mcand;
  reg  [     MPL_W-1:0] op_mplier;
  reg  [     CNT_W-1:0] op_count;
  reg  [          14:0] recip;
  wire [   BOUND_W-1:0] prod_next;
  wire [`OZP_LEN_W-1:0] len;
  wire [`OZP_LEN_W-1:0] x_words;
  wire [          14:0] products;
  wire [           7:0] alu_units;
  wire [           9:0] io_words;

  // JOB TERMS
  assign len = words + 1'b1;
  assign x_words = x_bits[`OZP_BITS_W-1:6] + {6'd0, (x_bits[5:0] != 6'd0)};

  assign products = !run ? 15'd0 :
      (modexp ? ({10'd0, 5'd1} << window) + qw1_reg + 15'd1 : 15'd2) +
      (r2n ? 15'd0 : {11'd0, squares});

  assign alu_units = !run ? 8'd0 : ALU_OPS + (r2n ? 8'd0 : 8'd129 + {1'b0, odd_part});

  assign io_words = !run ? 10'd0 :
      (modexp ? {2'd0, len, 1'b0} + {3'd0, x_words} : {2'd0, len, 1'b0} + {3'd0, len}) +
      (r2n ? {3'd0, len} : 10'd0) + {3'd0, words};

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

  // OPERANDS PER STEP
  always @(*) begin
    op_mcand  = {BOUND_W{1'b0}};
    op_mplier = {MPL_W{1'b0}};
    op_count  = {CNT_W{1'b0}};
    case (step_reg)
      STEP_RECIP: begin
        op_mcand  = {17'd0, recip};
        op_mplier = {4'd0, x_bits[POS_W-1:0] - 1'b1};
        op_count  = 4'd12;
      end
      STEP_QW: begin
        op_mcand  = {20'd0, q_reg};
        op_mplier = {13'd0, window} + 1'b1;
        op_count  = 4'd3;
      end
      STEP_LL: begin
        op_mcand  = {25'd0, len} + 32'd73;
        op_mplier = {9'd0, len};
        op_count  = 4'd8;
      end
      STEP_PL: begin
        op_mcand  = {18'd0, ll_reg};
        op_mplier = {1'b0, products};
        op_count  = 4'd15;
      end
      STEP_ALU: begin
        op_mcand  = {22'd0, len, 3'd0} + 32'd64;
        op_mplier = {8'd0, alu_units};
        op_count  = 4'd8;
      end
      default: begin
        op_count = {CNT_W{1'b0}};
      end
    endcase
  end

  assign prod_next = prod_reg + (mplier_reg[0] ? mcand_reg : {BOUND_W{1'b0}});

  // SHIFT AND ADD
  always @(posedge clk) begin
    if (!rst_n) begin
      step_reg   <= STEP_IDLE;
      load_reg   <= 1'b0;
      mcand_reg  <= {BOUND_W{1'b0}};
      mplier_reg <= {MPL_W{1'b0}};
      prod_reg   <= {BOUND_W{1'b0}};
      count_reg  <= {CNT_W{1'b0}};
      q_reg      <= {POS_W{1'b0}};
      qw1_reg    <= {(POS_W + 3) {1'b0}};
      ll_reg     <= 14'd0;
      total_reg  <= {BOUND_W{1'b0}};
      done_reg   <= 1'b0;
    end else begin
      done_reg <= 1'b0;
      if (start) begin
        step_reg <= STEP_RECIP;
        load_reg <= 1'b1;
      end else if (step_reg == STEP_SUM) begin
        total_reg <= total_reg + FIXED + {20'd0, io_words, 2'd0};
        done_reg  <= 1'b1;
        step_reg  <= STEP_IDLE;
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
          if (count_reg == 4'd1) begin
            load_reg <= 1'b1;
            step_reg <= step_reg + 1'b1;
            case (step_reg)
              STEP_RECIP: q_reg <= prod_next[RECIP_SHIFT+POS_W-1:RECIP_SHIFT];
              STEP_QW: qw1_reg <= prod_next[POS_W+2:0];
              STEP_LL: ll_reg <= prod_next[13:0];
              STEP_PL: total_reg <= prod_next;
              default: total_reg <= total_reg + prod_next;
            endcase
          end
        end
      end
    end
  end

  assign done      = done_reg;
  assign bound     = total_reg;
  assign top_index = q_reg;
  assign top_pos   = qw1_reg[POS_W-1:0] - q_reg;

endmodule
