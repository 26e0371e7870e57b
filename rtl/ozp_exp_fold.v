// FOLD program of a context: every product a one-product plain chain, folded on the ALU.
`include "ozp_defs.vh"

module ozp_exp_fold #(
    parameter POS_W = 12
) (
    input wire clk,
    input wire rst_n,

    // JOB
    input  wire                  go,
    input  wire                  stop,
    output wire                  done,
    input  wire                  modmul,
    input  wire                  multi,
    input  wire [`OZP_WIN_W-1:0] window,      // w, or v for MULTIEXP
    input  wire [`OZP_LEN_W-1:0] len,
    input  wire                  table_bank,
    input  wire [     POS_W-1:0] top_index,
    input  wire [     POS_W-1:0] top_pos,

    // ALU
    output wire                      alu_req,
    output wire [ `OZP_ALU_OP_W-1:0] alu_op,
    output wire [    `OZP_LEN_W-1:0] alu_len,
    output wire [`OZP_ALU_ARG_W-1:0] alu_arg,
    output wire [    `OZP_BANK_AW:0] alu_x,
    output wire [    `OZP_BANK_AW:0] alu_y,
    output wire [    `OZP_BANK_AW:0] alu_m,
    output reg  [    `OZP_BANK_AW:0] alu_dst,
    input  wire                      alu_taken,
    input  wire                      alu_rsp,

    // FIRST CHAIN ENGINE
    output wire                  eng_go,
    input  wire                  eng_busy,
    output wire [           2:0] kind,
    output wire [     POS_W-1:0] win_index,
    output wire [     POS_W-1:0] win_pos,
    output wire [`OZP_BANK_AW:0] prod_a0,
    output wire [`OZP_BANK_AW:0] prod_b0,
    output wire [`OZP_BANK_AW:0] prod_d0,
    output wire                  prod_a_one,
    output wire                  prod_b_one,
    output wire                  count_bad    // squaring count upset, marks the next chain
);

  localparam BW = `OZP_BANK_AW;
  localparam AW = `OZP_BANK_AW + 1;

  // CHAIN KINDS
  localparam [2:0] K_PROD = 3'd4;
  localparam [2:0] K_FOLDW = 3'd6;

  // PROGRAM STEPS
  localparam F_IDLE = 3'd0;
  localparam F_TABLE = 3'd1;  // table entry t
  localparam F_WINDOW = 3'd2;  // multiply by the entry of one window
  localparam F_SQUARE = 3'd3;
  localparam F_MODMUL = 3'd4;
  localparam F_END = 3'd5;

  // STEP PHASES
  localparam PH_CHAIN = 2'd0;
  localparam PH_CHAIN_WAIT = 2'd1;
  localparam PH_FOLD = 2'd2;
  localparam PH_FOLD_WAIT = 2'd3;

  // REGION ADDRESSES ({bank, word})
  localparam [AW-1:0] A_VAL = {1'b0, `OZP_RG_BASE};
  localparam [AW-1:0] B_VAL = {1'b1, `OZP_RG_BASE};
  localparam [AW-1:0] N_MOD = {1'b0, `OZP_RG_MOD};
  localparam [AW-1:0] FOLD_CK = {1'b0, 11'h422};  // c and k from FPREP
  localparam [AW-1:0] ACC = {1'b0, 11'h430};
  localparam [AW-1:0] PLAIN = {1'b0, `OZP_RG_TMP0};  // 2 L words

  reg  [      2:0] step_reg;
  reg  [      1:0] phase_reg;
  reg  [      5:0] entry_reg;  // t
  reg  [   AW-1:0] entry_addr_reg;  // place of T[t]
  reg  [   AW-1:0] prev_addr_reg;  // place of T[t - 1]
  reg  [POS_W-1:0] left_reg;  // windows after the current one
  reg  [POS_W-1:0] pos_reg;
  reg  [      2:0] square_left_reg;
  reg  [      2:0] square_count_reg;  // squarings since the last window
  reg              count_bad_reg;
  reg              first_reg;
  reg              done_reg;
  reg  [   AW-1:0] prod_a0_reg;
  reg  [   AW-1:0] prod_b0_reg;
  reg              prod_a_one_reg;
  reg              prod_b_one_reg;
  reg  [   AW-1:0] prod_a0_next;
  reg  [   AW-1:0] prod_b0_next;
  reg              prod_a_one_next;
  reg              prod_b_one_next;

  wire [      5:0] table_size;
  wire [      3:0] row_size;  // 2^v, the B powers start each row
  wire [      3:0] column;
  wire [   BW-1:0] row_words;  // 2^v L
  wire [   AW-1:0] entry1_addr;
  wire             chain_phase;

  assign table_size = multi ? (6'd1 << {window, 1'b0}) : (6'd1 << window);
  assign row_size = (window == 3'd2) ? 4'd4 : 4'd2;
  assign column = entry_reg[3:0] & (row_size - 1'b1);
  assign row_words = (window == 3'd2) ? {2'd0, len, 2'd0} : {3'd0, len, 1'b0};
  assign entry1_addr = {table_bank, 4'd0, len};

  // TABLE OPERANDS
  // T0 = 1, T1 = A, T[2^v] = B, the first of every later row T[2^v] T[t - 2^v],
  // and every other entry T1 T[t - 1].
  always @(*) begin
    prod_a_one_next = 1'b0;
    prod_b_one_next = 1'b0;
    prod_a0_next    = entry1_addr;
    prod_b0_next    = prev_addr_reg;
    case (step_reg)
      F_TABLE: begin
        if (entry_reg == 6'd0) begin
          prod_a_one_next = 1'b1;
          prod_b_one_next = 1'b1;
        end else if (entry_reg == 6'd1) begin
          prod_a0_next    = A_VAL;
          prod_b_one_next = 1'b1;
        end else if (multi && (column == 4'd0) && (entry_reg == {2'd0, row_size})) begin
          prod_a0_next    = B_VAL;
          prod_b_one_next = 1'b1;
        end else if (multi && (column == 4'd0)) begin
          prod_a0_next = {table_bank, row_words};
          prod_b0_next = {table_bank, entry_addr_reg[BW-1:0] - row_words};
        end
      end
      F_WINDOW: begin
        prod_b0_next    = ACC;
        prod_b_one_next = first_reg;
      end
      F_SQUARE: begin
        prod_a0_next = ACC;
        prod_b0_next = ACC;
      end
      default: begin
        prod_a0_next = A_VAL;
        prod_b0_next = B_VAL;
      end
    endcase
  end

  // The operands are registered to keep the table arithmetic off the command
  // path. They follow the program state one cycle late, and the commands that
  // read them come at least three cycles after the state moves.
  always @(posedge clk) begin
    if (!rst_n) begin
      prod_a0_reg    <= A_VAL;
      prod_b0_reg    <= B_VAL;
      prod_a_one_reg <= 1'b0;
      prod_b_one_reg <= 1'b0;
    end else begin
      prod_a0_reg    <= prod_a0_next;
      prod_b0_reg    <= prod_b0_next;
      prod_a_one_reg <= prod_a_one_next;
      prod_b_one_reg <= prod_b_one_next;
    end
  end

  assign prod_a0    = prod_a0_reg;
  assign prod_b0    = prod_b0_reg;
  assign prod_a_one = prod_a_one_reg;
  assign prod_b_one = prod_b_one_reg;

  // FOLD TARGET
  always @(*) begin
    alu_dst = ACC;
    if (step_reg == F_TABLE) begin
      alu_dst = entry_addr_reg;
    end
  end

  assign chain_phase = (step_reg != F_IDLE) & (step_reg != F_END);
  assign eng_go = chain_phase & (phase_reg == PH_CHAIN) & ~stop;
  assign kind = (step_reg == F_WINDOW) ? K_FOLDW : K_PROD;
  assign win_index = {POS_W{1'b0}};
  assign win_pos = pos_reg;
  assign prod_d0 = PLAIN;

  assign alu_req = chain_phase & (phase_reg == PH_FOLD) & ~stop;
  assign alu_op = `OZP_ALU_FOLD;
  assign alu_len = len;
  assign alu_arg = {`OZP_ALU_ARG_W{1'b0}};
  assign alu_x = PLAIN;
  assign alu_y = FOLD_CK;
  assign alu_m = N_MOD;
  assign done = done_reg;
  assign count_bad = count_bad_reg;

  // SQUARING COUNT CHECK
  // The squarings left and the squarings done add up to the window while
  // the program squares. The flag clears at a stop as well, so that it never
  // reaches the next job of the context.
  always @(posedge clk) begin
    if (!rst_n || stop || (go && (step_reg == F_IDLE))) begin
      count_bad_reg <= 1'b0;
    end else if ((step_reg == F_SQUARE) &&
                 ({1'b0, square_left_reg} + {1'b0, square_count_reg} != {1'b0, window})) begin
      count_bad_reg <= 1'b1;
    end
  end

  // PROGRAM
  always @(posedge clk) begin
    if (!rst_n) begin
      step_reg         <= F_IDLE;
      phase_reg        <= PH_CHAIN;
      entry_reg        <= 6'd0;
      entry_addr_reg   <= {AW{1'b0}};
      prev_addr_reg    <= {AW{1'b0}};
      left_reg         <= {POS_W{1'b0}};
      pos_reg          <= {POS_W{1'b0}};
      square_left_reg  <= 3'd0;
      square_count_reg <= 3'd0;
      first_reg        <= 1'b0;
      done_reg         <= 1'b0;
    end else if (stop) begin
      step_reg  <= F_IDLE;
      phase_reg <= PH_CHAIN;
      done_reg  <= 1'b0;
    end else begin
      done_reg <= 1'b0;
      case (phase_reg)
        PH_CHAIN: begin
          if (step_reg == F_IDLE) begin
            if (go) begin
              step_reg       <= modmul ? F_MODMUL : F_TABLE;
              entry_reg      <= 6'd0;
              entry_addr_reg <= {table_bank, {BW{1'b0}}};
              left_reg       <= top_index;
              pos_reg        <= top_pos;
              first_reg      <= 1'b1;
            end
          end else if (step_reg == F_END) begin
            done_reg <= 1'b1;
            step_reg <= F_IDLE;
          end else begin
            phase_reg <= PH_CHAIN_WAIT;
          end
        end
        PH_CHAIN_WAIT: begin
          if (!eng_busy) begin
            phase_reg <= PH_FOLD;
          end
        end
        PH_FOLD: begin
          if (alu_taken) begin
            phase_reg <= PH_FOLD_WAIT;
          end
        end
        default: begin
          if (alu_rsp) begin
            phase_reg <= PH_CHAIN;
            case (step_reg)
              F_TABLE: begin
                entry_reg      <= entry_reg + 1'b1;
                prev_addr_reg  <= entry_addr_reg;
                entry_addr_reg <= entry_addr_reg + {5'd0, len};
                if (entry_reg == table_size - 1'b1) begin
                  step_reg <= F_WINDOW;
                end
              end
              F_WINDOW: begin
                first_reg        <= 1'b0;
                square_left_reg  <= window;
                square_count_reg <= 3'd0;
                if (left_reg == {POS_W{1'b0}}) begin
                  step_reg <= F_END;
                end else begin
                  left_reg <= left_reg - 1'b1;
                  pos_reg  <= pos_reg - {{(POS_W - `OZP_WIN_W) {1'b0}}, window};
                  step_reg <= F_SQUARE;
                end
              end
              F_SQUARE: begin
                square_left_reg  <= square_left_reg - 1'b1;
                square_count_reg <= square_count_reg + 1'b1;
                if (square_left_reg == 3'd1) begin
                  step_reg <= F_WINDOW;
                end
              end
              default: begin
                step_reg <= F_END;
              end
            endcase
          end
        end
      endcase
    end
  end

endmodule
