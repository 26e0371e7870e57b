// Chain engine of a context: slot request, chain program, chain end and flush.
`include "ozp_defs.vh"

module ozp_exp_engine #(
    parameter POS_W = 12
) (
    input wire                  clk,
    input wire                  rst_n,
    input wire [`OZP_CTX_W-1:0] ctx,

    // CHAIN REQUEST
    input  wire go,
    input  wire stop,
    output wire busy,       // chain asked for and not ended
    output wire slot_wait,  // waiting for a slot grant
    output wire drained,    // nothing left in the array or the window reader

    // CHAIN SHAPE
    input wire [            2:0] kind,
    input wire                   r2n,
    input wire [ `OZP_WIN_W-1:0] window,
    input wire [ `OZP_LEN_W-1:0] len,
    input wire [            3:0] squares,
    input wire [`OZP_BITS_W-1:0] x_bits,
    input wire [`OZP_BITS_W-1:0] y_bits,
    input wire [      POS_W-1:0] top_index,
    input wire [      POS_W-1:0] top_pos,
    input wire [ `OZP_BANK_AW:0] mod_addr,
    input wire [ `OZP_BANK_AW:0] np_addr,
    input wire [ `OZP_BANK_AW:0] seed_addr,
    input wire [ `OZP_BANK_AW:0] rsq_addr,
    input wire [ `OZP_BANK_AW:0] base_addr,
    input wire [ `OZP_BANK_AW:0] base_b_addr,
    input wire [ `OZP_BANK_AW:0] conv_addr,
    input wire                   conv_base,
    input wire                   table_bank,
    input wire [ `OZP_BANK_AW:0] exp_addr,
    input wire [ `OZP_BANK_AW:0] exp_b_addr,
    input wire [ `OZP_BANK_AW:0] prod_a0,
    input wire [ `OZP_BANK_AW:0] prod_b0,
    input wire [ `OZP_BANK_AW:0] prod_d0,
    input wire [ `OZP_BANK_AW:0] prod_a1,
    input wire [ `OZP_BANK_AW:0] prod_b1,
    input wire [ `OZP_BANK_AW:0] prod_d1,
    input wire                   prod_two,
    input wire                   prod_mid,
    input wire [ `OZP_BANK_AW:0] prod_a_mid,
    input wire [ `OZP_BANK_AW:0] prod_d_mid,
    input wire                   prod_plain,
    input wire                   prod_a_one,
    input wire                   prod_b_one,
    input wire                   joint,
    input wire                   chain_bad,    // the job's program found its own fault

    // ARRAY SLOT
    output wire                     slot_req,
    input  wire                     slot_grant,
    input  wire                     slot_grant_id,
    input  wire [`OZP_NUM_SLOT-1:0] slot_idle,
    output wire                     cmd_req,
    output wire [  `OZP_ACMD_W-1:0] cmd_data,
    input  wire                     cmd_taken,
    input  wire                     chain_done,
    output wire                     flush_req,
    input  wire                     flush_taken,

    // EXPONENT WINDOWS
    output wire                    win_req,
    output wire [       POS_W-1:0] win_pos,
    output wire [  `OZP_BANK_AW:0] win_base,
    input  wire                    win_taken,
    input  wire                    win_rsp,
    input  wire [`OZP_MAX_WIN-1:0] win_bits,
    input  wire                    win_check
);

  // ENGINE STATES
  localparam E_IDLE = 2'd0;
  localparam E_SLOT = 2'd1;
  localparam E_RUN = 2'd2;
  localparam E_WAIT = 2'd3;

  reg  [1:0] state_reg;
  reg        slot_own_reg;
  reg        slot_id_reg;
  reg        flushed_reg;
  reg        slot_clear_reg;
  wire       program_end;
  wire       win_busy;

  assign slot_req = (state_reg == E_SLOT) & ~stop;
  assign slot_wait = (state_reg == E_SLOT);
  assign busy = (state_reg != E_IDLE);
  assign flush_req = stop & slot_own_reg;
  assign drained   = ~slot_own_reg & ~win_busy &
      (~flushed_reg | slot_clear_reg | slot_idle[slot_id_reg]);

  // CHAIN PROGRAM
  ozp_exp_prog #(
      .POS_W(POS_W)
  ) u_prog (
      .clk        (clk),
      .rst_n      (rst_n),
      .ctx        (ctx),
      .start      (slot_req & slot_grant),
      .active     (state_reg == E_RUN),
      .stop       (stop),
      .kind       (kind),
      .r2n        (r2n),
      .window     (window),
      .len        (len),
      .squares    (squares),
      .x_bits     (x_bits),
      .y_bits     (y_bits),
      .top_index  (top_index),
      .top_pos    (top_pos),
      .mod_addr   (mod_addr),
      .np_addr    (np_addr),
      .seed_addr  (seed_addr),
      .rsq_addr   (rsq_addr),
      .base_addr  (base_addr),
      .base_b_addr(base_b_addr),
      .conv_addr  (conv_addr),
      .conv_base  (conv_base),
      .table_bank (table_bank),
      .exp_addr   (exp_addr),
      .exp_b_addr (exp_b_addr),
      .prod_a0    (prod_a0),
      .prod_b0    (prod_b0),
      .prod_d0    (prod_d0),
      .prod_a1    (prod_a1),
      .prod_b1    (prod_b1),
      .prod_d1    (prod_d1),
      .prod_two   (prod_two),
      .prod_mid   (prod_mid),
      .prod_a_mid (prod_a_mid),
      .prod_d_mid (prod_d_mid),
      .prod_plain (prod_plain),
      .prod_a_one (prod_a_one),
      .prod_b_one (prod_b_one),
      .joint      (joint),
      .chain_bad  (chain_bad),
      .cmd_req    (cmd_req),
      .cmd_data   (cmd_data),
      .cmd_taken  (cmd_taken),
      .program_end(program_end),
      .win_req    (win_req),
      .win_pos    (win_pos),
      .win_base   (win_base),
      .win_taken  (win_taken),
      .win_rsp    (win_rsp),
      .win_bits   (win_bits),
      .win_check  (win_check),
      .win_busy   (win_busy)
  );

  // ENGINE STATE
  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= E_IDLE;
    end else if (stop) begin
      state_reg <= E_IDLE;
    end else begin
      case (state_reg)
        E_IDLE: begin
          if (go) begin
            state_reg <= E_SLOT;
          end
        end
        E_SLOT: begin
          if (slot_grant) begin
            state_reg <= E_RUN;
          end
        end
        E_RUN: begin
          if (chain_done) begin
            state_reg <= E_IDLE;
          end else if (program_end) begin
            state_reg <= E_WAIT;
          end
        end
        default: begin
          if (chain_done) begin
            state_reg <= E_IDLE;
          end
        end
      endcase
    end
  end

  // SLOT OWNERSHIP
  always @(posedge clk) begin
    if (!rst_n) begin
      slot_own_reg   <= 1'b0;
      slot_id_reg    <= 1'b0;
      flushed_reg    <= 1'b0;
      slot_clear_reg <= 1'b0;
    end else begin
      if (slot_req && slot_grant) begin
        slot_own_reg   <= 1'b1;
        slot_id_reg    <= slot_grant_id;
        flushed_reg    <= 1'b0;
        slot_clear_reg <= 1'b0;
      end else if (chain_done) begin
        slot_own_reg <= 1'b0;
      end else if (flush_req && flush_taken) begin
        slot_own_reg <= 1'b0;
        flushed_reg  <= 1'b1;
      end
      // the slot can be handed to another engine once clear, so remember it
      if (flushed_reg && !slot_own_reg && slot_idle[slot_id_reg]) begin
        slot_clear_reg <= 1'b1;
      end
      if (go && (state_reg == E_IDLE)) begin
        flushed_reg    <= 1'b0;
        slot_clear_reg <= 1'b0;
      end
    end
  end

endmodule
