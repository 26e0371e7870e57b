// Exponent window reader, shared by the chain engines on the sequencer's store port.
`include "ozp_defs.vh"

module ozp_exp_window #(
    parameter POS_W = 12,  // bit position of a window in X
    parameter NE    = 8,   // two chain engines per context
    parameter EW    = 3
) (
    input wire clk,
    input wire rst_n,

    // CONTEXT SIDE
    input  wire [               NE-1:0] win_req,
    input  wire [         NE*POS_W-1:0] win_req_pos,
    input  wire [NE*(`OZP_BANK_AW+1)-1:0] win_req_base,  // {bank, word} of the exponent
    output wire [               NE-1:0] win_taken,
    output wire [               NE-1:0] win_rsp,
    output wire [     `OZP_MAX_WIN-1:0] win_rsp_bits,
    output wire                          win_rsp_check,  // parity of the bits, odd on a fault

    // STORE PORT
    output wire                    sreq_valid,
    input  wire                    sreq_ready,
    output wire                    sreq_write,
    output wire [`OZP_SADDR_W-1:0] sreq_addr,
    output wire [ `OZP_WORD_W-1:0] sreq_wdata,
    input  wire                    srsp_valid,
    input  wire [ `OZP_WORD_W-1:0] srsp_data,
    input  wire                    srsp_ded
);

  localparam WW = `OZP_WORD_W;
  localparam BA = `OZP_BANK_AW + 1;

  localparam ST_IDLE = 3'd0;
  localparam ST_LOW = 3'd1;
  localparam ST_HIGH = 3'd2;
  localparam ST_WAIT = 3'd3;
  localparam ST_PICK = 3'd4;
  localparam WAIT_LIMIT = 3'd7;  // both words are back 3 cycles after their requests

  reg     [                2:0] state_reg;
  reg     [             EW-1:0] engine_reg;
  reg     [             BA-1:0] base_reg;
  reg     [          POS_W-1:0] pos_reg;
  reg                           got_low_reg;
  reg     [             WW-1:0] low_reg;
  reg     [   `OZP_MAX_WIN-2:0] high_reg;  // a window reaches at most four bits into the next word
  reg     [             NE-1:0] rsp_reg;
  reg     [   `OZP_MAX_WIN-1:0] bits_reg;
  reg                           check_reg;
  wire    [WW+`OZP_MAX_WIN-2:0] pair;
  reg     [   `OZP_MAX_WIN-1:0] bits_next;
  reg     [             WW-1:0] lane;
  integer                       i;
  wire    [             NE-1:0] grant;
  wire    [             EW-1:0] grant_id;
  wire                          take;
  wire    [                5:0] word_index;
  wire    [   `OZP_BANK_AW-1:0] word_addr;

  // Reader checks
  reg                           low_parity_reg;
  reg                           high_parity_reg;
  reg                           request_parity_reg;
  reg     [                1:0] rsp_count_reg;  // words returned since the take
  reg     [                2:0] wait_count_reg;
  wire                          reader_bad;
  wire                          request_parity;

  assign take         = (state_reg == ST_IDLE) & (|win_req);
  assign win_taken    = grant & {NE{take}};
  assign win_rsp      = rsp_reg;
  assign win_rsp_bits = bits_reg;
  assign win_rsp_check = check_reg;

  ozp_rr_arb #(
      .N (NE),
      .NW(EW)
  ) u_win_arb (
      .clk     (clk),
      .rst_n   (rst_n),
      .req     (win_req),
      .advance (take),
      .grant   (grant),
      .grant_id(grant_id)
  );

  // STORE READS
  // An exponent holds at most 64 words in a 128-word region, so the word above
  // the top one is still inside the region and reads as zero after the scrub.
  assign word_index = pos_reg[POS_W-1:6];
  assign word_addr = base_reg[BA-2:0] + {5'd0, word_index} + {10'd0, (state_reg == ST_HIGH)};
  assign sreq_valid = (state_reg == ST_LOW) | (state_reg == ST_HIGH);
  assign sreq_write = 1'b0;
  assign sreq_addr = {engine_reg[EW-1:1], base_reg[BA-1], word_addr};
  assign sreq_wdata = {WW{1'b0}};

  // READER CHECKS
  // The held words and the request keep a parity each, and a pick needs both
  // words back. A pick from any other state, or a wait past the read
  // latency, is a fault as well. The answer then carries odd parity, so the
  // chain that uses it marks its next command.
  assign request_parity =
      ^{grant_id, win_req_base[grant_id*BA+:BA], win_req_pos[grant_id*POS_W+:POS_W]};
  assign reader_bad = (^low_reg != low_parity_reg) | (^high_reg != high_parity_reg) |
      (^{engine_reg, base_reg, pos_reg} != request_parity_reg) | (rsp_count_reg != 2'd2) |
      (state_reg != ST_PICK);

  // WINDOW EXTRACT
  assign pair = {high_reg, low_reg};
  always @(*) begin
    for (i = 0; i < `OZP_MAX_WIN; i = i + 1) begin
      lane         = pair[i+:WW];
      bits_next[i] = lane[pos_reg[5:0]];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg   <= ST_IDLE;
      engine_reg  <= {EW{1'b0}};
      base_reg    <= {BA{1'b0}};
      pos_reg     <= {POS_W{1'b0}};
      got_low_reg <= 1'b0;
      low_reg     <= {WW{1'b0}};
      high_reg    <= {(`OZP_MAX_WIN - 1) {1'b0}};
      rsp_reg     <= {NE{1'b0}};
      bits_reg    <= {`OZP_MAX_WIN{1'b0}};
      check_reg   <= 1'b0;
      low_parity_reg     <= 1'b0;
      high_parity_reg    <= 1'b0;
      request_parity_reg <= 1'b0;
      rsp_count_reg      <= 2'd0;
      wait_count_reg     <= 3'd0;
    end else begin
      rsp_reg <= {NE{1'b0}};
      case (state_reg)
        ST_IDLE: begin
          if (take) begin
            engine_reg  <= grant_id;
            base_reg    <= win_req_base[grant_id*BA+:BA];
            pos_reg     <= win_req_pos[grant_id*POS_W+:POS_W];
            got_low_reg <= 1'b0;
            state_reg   <= ST_LOW;
          end
        end
        ST_LOW: begin
          if (sreq_ready) begin
            state_reg <= ST_HIGH;
          end
        end
        ST_HIGH: begin
          if (sreq_ready) begin
            state_reg <= ST_WAIT;
          end
        end
        ST_WAIT: begin
          wait_count_reg <= wait_count_reg + 1'b1;
          if ((srsp_valid && got_low_reg) || (wait_count_reg == WAIT_LIMIT)) begin
            state_reg <= ST_PICK;
          end
        end
        default: begin
          bits_reg            <= bits_next;
          check_reg           <= ^bits_next ^ reader_bad;
          rsp_reg[engine_reg] <= 1'b1;
          low_reg             <= {WW{1'b0}};
          high_reg            <= {(`OZP_MAX_WIN - 1) {1'b0}};
          low_parity_reg      <= 1'b0;
          high_parity_reg     <= 1'b0;
          state_reg           <= ST_IDLE;
        end
      endcase

      if (take) begin
        request_parity_reg <= request_parity;
        rsp_count_reg      <= 2'd0;
        wait_count_reg     <= 3'd0;
      end

      // read data, low word first
      if (srsp_valid) begin
        rsp_count_reg <= rsp_count_reg + 1'b1;
        if (got_low_reg) begin
          high_reg        <= srsp_data[`OZP_MAX_WIN-2:0];
          high_parity_reg <= ^srsp_data[`OZP_MAX_WIN-2:0];
        end else begin
          low_reg        <= srsp_data;
          low_parity_reg <= ^srsp_data;
          got_low_reg    <= 1'b1;
        end
      end
    end
  end

  // A double-bit error on these reads is reported to the fault manager by the
  // store itself, which stops the context before its result can be released.
  wire unused_ded = srsp_ded;

endmodule
