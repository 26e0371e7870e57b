// Operand unpacker: big-endian read beats to little-endian store words at any byte alignment.
`include "ozp_defs.vh"

module ozp_dma_unpack (
    input wire clk,
    input wire rst_n,

    // LOADS
    input  wire                    load_valid,
    output wire                    load_ready,
    input  wire [  `OZP_CTX_W-1:0] load_ctx,
    input  wire [`OZP_SADDR_W-1:0] load_dst,
    input  wire [  `OZP_LEN_W-1:0] load_words,
    input  wire [             6:0] load_beats,
    input  wire [             3:0] load_head,
    input  wire [             3:0] load_shift,
    input  wire [             7:0] load_data_words,
    input  wire [             1:0] load_lead,
    input  wire [             3:0] load_tail,

    // READ BEATS
    input  wire                   beat_valid,
    output wire                   beat_ready,
    input  wire [`OZP_AXI_DW-1:0] beat_data,
    input  wire                   beat_err,

    input wire [`OZP_NUM_CTX-1:0] ctx_drop,

    // STORE WRITES
    output wire                    wr_valid,
    input  wire                    wr_taken,
    output wire [`OZP_SADDR_W-1:0] wr_addr,
    output wire [ `OZP_WORD_W-1:0] wr_data,
    input  wire                    wr_idle,   // no write of ours waits at the port
    input  wire [     `OZP_RES_W-1:0] port_residue,  // folded residue of the words the store took
    input  wire [              20:0] port_addr_sum,

    // RESPONSES
    output wire                  ld_done,
    output wire [`OZP_CTX_W-1:0] ld_done_ctx,
    output wire                  ld_rsp_valid,
    output wire [`OZP_CTX_W-1:0] ld_rsp_ctx,
    output wire                  ld_rsp_err,
    output wire                  ld_rsp_det
);

  localparam CW = `OZP_CTX_W;
  localparam SA = `OZP_SADDR_W;
  localparam WW = `OZP_WORD_W;
  localparam DW = `OZP_AXI_DW;
  localparam LW = `OZP_LEN_W;

  localparam RES_W = `OZP_RES_W;
  localparam ACC_W = 27;  // 65 beats of up to 2^19 each

  localparam [2:0] U_IDLE = 3'd0;
  localparam [2:0] U_DATA = 3'd1;
  localparam [2:0] U_ZERO = 3'd2;
  localparam [2:0] U_DONE = 3'd3;
  localparam [2:0] U_CHECK = 3'd4;

  reg  [   2:0] state_reg;
  reg  [CW-1:0] ctx_reg;
  reg  [   6:0] beats_left_reg;
  reg  [   7:0] data_left_reg;
  reg  [LW-1:0] zero_left_reg;
  reg  [SA-1:0] data_addr_reg;  // next data word, counting down
  reg  [SA-1:0] zero_addr_reg;  // next zero word, counting up
  reg  [   1:0] lead_left_reg;
  reg  [   3:0] head_reg;
  reg  [   3:0] shift_reg;
  reg           first_reg;
  reg           err_reg;
  reg           beat_valid_reg;
  reg  [DW-1:0] beat_reg;
  reg           half_reg;  // 1 while the upper chunk is current
  reg  [WW-1:0] prev_reg;  // chunk below the current one
  reg           rsp_valid_reg;
  reg  [CW-1:0] rsp_ctx_reg;
  reg           rsp_err_reg;
  reg           rsp_det_reg;
  reg  [   1:0] check_count_reg;

  // LOAD START
  wire [LW-1:0] zero_words;
  wire          start;

  assign load_ready = (state_reg == U_IDLE);
  assign start = load_valid && load_ready;
  assign zero_words = ({1'b0, load_words} > load_data_words) ?
      (load_words - load_data_words[LW-1:0]) : {LW{1'b0}};

  // CHUNK TO WORD
  // The window holds the chunk below and the current chunk in address order.
  // The word that ends shift bytes into the current chunk is taken from it and
  // byte reversed.
  wire [  WW-1:0] chunk;
  wire [2*WW-1:0] window;
  wire [2*WW-1:0] window_shifted;
  wire [  WW-1:0] word;
  wire            drop;
  reg             drop_reg;
  wire            emit;
  wire            step;
  wire            beat_load;
  wire [    15:0] head_lanes;
  wire [  DW-1:0] head_mask;
  genvar b;

  assign chunk          = half_reg ? beat_reg[DW-1:WW] : beat_reg[WW-1:0];
  assign window         = {chunk, prev_reg};
  assign window_shifted = window >> {shift_reg, 3'b000};

  generate
    for (b = 0; b < 8; b = b + 1) begin : g_swap
      assign word[8*b+:8] = window_shifted[8*(7-b)+:8];
    end
    for (b = 0; b < 16; b = b + 1) begin : g_mask
      assign head_mask[8*b+:8] = {8{head_lanes[b]}};
    end
  endgenerate

  assign head_lanes = 16'hffff << head_reg;
  assign drop = ctx_drop[ctx_reg];
  assign emit = beat_valid_reg && (lead_left_reg == 2'd0) && (data_left_reg != 8'd0);
  assign step = (state_reg == U_DATA) && beat_valid_reg && (!emit || drop || wr_taken);
  assign beat_load  = (state_reg == U_DATA) && (beats_left_reg != 7'd0) && beat_valid &&
      (!beat_valid_reg || (step && half_reg));
  assign beat_ready = beat_load;

  wire unused_window = &{1'b0, window_shifted[2*WW-1:WW]};

  // STORE WRITE REQUEST
  // The request takes the drop a cycle late, off the store port arbitration
  // path. A stopped context can get one more word, which its scrub clears
  // after the drain, and a live one can wait a cycle after a stopped one.
  always @(posedge clk) begin
    if (!rst_n) begin
      drop_reg <= 1'b0;
    end else begin
      drop_reg <= drop;
    end
  end

  assign wr_valid = !drop_reg && (((state_reg == U_DATA) && emit) || (state_reg == U_ZERO));
  assign wr_addr  = (state_reg == U_ZERO) ? zero_addr_reg : data_addr_reg;
  assign wr_data  = (state_reg == U_ZERO) ? {WW{1'b0}} : word;

  // END OF BEATS
  wire beats_over;
  wire zero_step;

  assign beats_over = (beats_left_reg == 7'd0) && (!beat_valid_reg || (step && half_reg));
  assign zero_step  = (state_reg == U_ZERO) && (drop || wr_taken);
  assign ld_done    = (state_reg == U_CHECK) && (check_count_reg == 2'd2);
  assign ld_done_ctx = ctx_reg;

  // ARRIVAL RESIDUE
  // The string bytes of every beat are summed mod 2^16 - 1 as the beat leaves
  // the queue, before any realignment register. A byte is the low half of its
  // 16-bit digit when its address has the parity of the last byte. The masks
  // come from registers of their own, so a flip in the realignment state
  // cannot move the arrival sum along with the written words.
  reg  [        3:0] arrive_head_reg;
  reg  [        3:0] arrive_tail_reg;
  reg                arrive_first_reg;
  reg  [        6:0] arrive_left_reg;
  reg                arrive_valid_reg;
  reg  [       10:0] arrive_low_reg;
  reg  [       10:0] arrive_high_reg;
  reg  [  ACC_W-1:0] arrive_acc_reg;
  reg  [  RES_W-1:0] arrive_fold_reg;
  wire [       15:0] arrive_lanes;
  wire [     DW-1:0] arrive_bytes;
  wire [       10:0] even_sum;
  wire [       10:0] odd_sum;
  genvar             lane;

  assign arrive_lanes = (arrive_first_reg ? (16'hffff << arrive_head_reg) : 16'hffff) &
      ((arrive_left_reg == 7'd1) ? (16'hffff >> (4'd15 - arrive_tail_reg)) : 16'hffff);

  generate
    for (lane = 0; lane < 16; lane = lane + 1) begin : g_arrive
      assign arrive_bytes[8*lane+:8] = beat_data[8*lane+:8] & {8{arrive_lanes[lane]}};
    end
  endgenerate

  assign even_sum = sum_lanes(
      {
        arrive_bytes[119:112],
        arrive_bytes[103:96],
        arrive_bytes[87:80],
        arrive_bytes[71:64],
        arrive_bytes[55:48],
        arrive_bytes[39:32],
        arrive_bytes[23:16],
        arrive_bytes[7:0]
      }
  );
  assign odd_sum = sum_lanes(
      {
        arrive_bytes[127:120],
        arrive_bytes[111:104],
        arrive_bytes[95:88],
        arrive_bytes[79:72],
        arrive_bytes[63:56],
        arrive_bytes[47:40],
        arrive_bytes[31:24],
        arrive_bytes[15:8]
      }
  );

  function [10:0] sum_lanes;
    input [63:0] bytes;
    reg [8:0] pair0;
    reg [8:0] pair1;
    reg [8:0] pair2;
    reg [8:0] pair3;
    begin
      pair0 = {1'b0, bytes[7:0]} + {1'b0, bytes[15:8]};
      pair1 = {1'b0, bytes[23:16]} + {1'b0, bytes[31:24]};
      pair2 = {1'b0, bytes[39:32]} + {1'b0, bytes[47:40]};
      pair3 = {1'b0, bytes[55:48]} + {1'b0, bytes[63:56]};
      sum_lanes = ({2'd0, pair0} + {2'd0, pair1}) + ({2'd0, pair2} + {2'd0, pair3});
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      arrive_head_reg  <= 4'd0;
      arrive_tail_reg  <= 4'd0;
      arrive_first_reg <= 1'b0;
      arrive_left_reg  <= 7'd0;
    end else if (start) begin
      arrive_head_reg  <= load_head;
      arrive_tail_reg  <= load_tail;
      arrive_first_reg <= 1'b1;
      arrive_left_reg  <= load_beats;
    end else if (arrive_valid_reg) begin
      arrive_first_reg <= 1'b0;
      arrive_left_reg  <= arrive_left_reg - 7'd1;
    end
  end

  // The sums are cleared with the beat registers once the load has answered.
  // The lane sums are taken in every cycle and the masks move a cycle after
  // each beat, so beat_load only sets the valid. Beats are at least two
  // cycles apart, so the masks are ready for the next one.
  always @(posedge clk) begin
    if (!rst_n || rsp_valid_reg || start) begin
      arrive_valid_reg <= 1'b0;
      arrive_low_reg   <= 11'd0;
      arrive_high_reg  <= 11'd0;
      arrive_acc_reg   <= {ACC_W{1'b0}};
      arrive_fold_reg  <= {RES_W{1'b0}};
    end else begin
      arrive_valid_reg <= beat_load;
      arrive_low_reg   <= arrive_tail_reg[0] ? odd_sum : even_sum;
      arrive_high_reg  <= arrive_tail_reg[0] ? even_sum : odd_sum;
      if (arrive_valid_reg) begin
        arrive_acc_reg <= arrive_acc_reg + {{(ACC_W - 11) {1'b0}}, arrive_low_reg} +
            {{(ACC_W - 19) {1'b0}}, arrive_high_reg, 8'd0};
      end
      arrive_fold_reg <= fold(arrive_acc_reg);
    end
  end

  function [RES_W-1:0] fold;
    input [ACC_W-1:0] value;
    reg [RES_W:0] once;
    begin
      once = {1'b0, value[RES_W-1:0]} + {{(2 * RES_W + 1 - ACC_W) {1'b0}}, value[ACC_W-1:RES_W]};
      fold = once[RES_W-1:0] + {{(RES_W - 1) {1'b0}}, once[RES_W]};
    end
  endfunction

  // WRITE CHECKS
  // The addresses handed to the port are summed here and compared with the
  // sum of the addresses the store took. Both address counters must end
  // where the load started them to end. The address is registered before it
  // is summed, because wr_taken comes late from the port arbiter.
  reg                 taken_reg;
  reg  [      SA-1:0] taken_addr_reg;
  reg  [        20:0] addr_sum_reg;
  reg  [      SA-1:0] data_end_reg;
  reg  [      SA-1:0] zero_end_reg;
  wire                residue_match;
  wire                load_bad;

  always @(posedge clk) begin
    if (!rst_n) begin
      taken_reg      <= 1'b0;
      taken_addr_reg <= {SA{1'b0}};
    end else begin
      taken_reg      <= wr_taken;
      taken_addr_reg <= wr_addr;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      addr_sum_reg <= 21'd0;
      data_end_reg <= {SA{1'b0}};
      zero_end_reg <= {SA{1'b0}};
    end else if (start) begin
      addr_sum_reg <= 21'd0;
      data_end_reg <= load_dst - {{(SA - 1) {1'b0}}, 1'b1};
      zero_end_reg <= load_dst + {{(SA - 8) {1'b0}}, load_data_words} + {{(SA - LW) {1'b0}}, zero_words};
    end else if (taken_reg) begin
      addr_sum_reg <= addr_sum_reg + {{(21 - SA) {1'b0}}, taken_addr_reg};
    end
  end

  // 0 and 2^16 - 1 are the same residue
  assign residue_match = (arrive_fold_reg == port_residue) ||
      (((&arrive_fold_reg) || (~|arrive_fold_reg)) && ((&port_residue) || (~|port_residue)));
  assign load_bad = !residue_match || (addr_sum_reg != port_addr_sum) ||
      (data_addr_reg != data_end_reg) || (zero_addr_reg != zero_end_reg);

  // CONTROL
  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg      <= U_IDLE;
      ctx_reg        <= {CW{1'b0}};
      beats_left_reg <= 7'd0;
      data_left_reg  <= 8'd0;
      zero_left_reg  <= {LW{1'b0}};
      data_addr_reg  <= {SA{1'b0}};
      zero_addr_reg  <= {SA{1'b0}};
      lead_left_reg  <= 2'd0;
      head_reg       <= 4'd0;
      shift_reg      <= 4'd8;
      first_reg      <= 1'b0;
      err_reg        <= 1'b0;
      beat_valid_reg <= 1'b0;
      half_reg       <= 1'b0;
      check_count_reg <= 2'd0;
    end else begin
      case (state_reg)
        U_IDLE: begin
          if (start) begin
            ctx_reg <= load_ctx;
            beats_left_reg <= load_beats;
            data_left_reg <= load_data_words;
            zero_left_reg <= zero_words;
            data_addr_reg  <= load_dst + {{(SA - 8) {1'b0}}, load_data_words} - {{(SA - 1) {1'b0}}, 1'b1};
            zero_addr_reg <= load_dst + {{(SA - 8) {1'b0}}, load_data_words};
            lead_left_reg <= load_lead;
            head_reg <= load_head;
            shift_reg <= load_shift;
            first_reg <= 1'b1;
            err_reg <= 1'b0;
            beat_valid_reg <= 1'b0;
            half_reg <= 1'b0;
            if (load_beats != 7'd0) begin
              state_reg <= U_DATA;
            end else if (zero_words != {LW{1'b0}}) begin
              state_reg <= U_ZERO;
            end else begin
              state_reg <= U_DONE;
            end
          end
        end

        U_DATA: begin
          if (step) begin
            half_reg <= !half_reg;
            if (lead_left_reg != 2'd0) begin
              lead_left_reg <= lead_left_reg - 2'd1;
            end
            if (emit) begin
              data_left_reg <= data_left_reg - 8'd1;
              data_addr_reg <= data_addr_reg - {{(SA - 1) {1'b0}}, 1'b1};
            end
          end
          if (beat_load) begin
            beats_left_reg <= beats_left_reg - 7'd1;
            beat_valid_reg <= 1'b1;
            first_reg      <= 1'b0;
            half_reg       <= 1'b0;
            if (beat_err) begin
              err_reg <= 1'b1;
            end
          end else if (step && half_reg) begin
            beat_valid_reg <= 1'b0;
          end
          if (beats_over) begin
            state_reg <= (zero_left_reg != {LW{1'b0}}) ? U_ZERO : U_DONE;
          end
        end

        U_ZERO: begin
          if (zero_step) begin
            zero_left_reg <= zero_left_reg - {{(LW - 1) {1'b0}}, 1'b1};
            zero_addr_reg <= zero_addr_reg + {{(SA - 1) {1'b0}}, 1'b1};
            if (zero_left_reg == {{(LW - 1) {1'b0}}, 1'b1}) begin
              state_reg <= U_DONE;
            end
          end
        end

        U_DONE: begin
          check_count_reg <= 2'd0;
          if (wr_idle) begin
            state_reg <= U_CHECK;
          end
        end

        // The last word the store took needs three cycles to reach the port
        // residue, so the response waits for it.
        default: begin
          check_count_reg <= check_count_reg + 2'd1;
          if (ld_done) begin
            state_reg <= U_IDLE;
          end
        end
      endcase
    end
  end

  // BEAT AND CHUNK DATA
  // Both are cleared in the cycle after a load ends so that no operand bytes
  // remain. The clear follows the registered response, after the load check
  // has read its sums.
  always @(posedge clk) begin
    if (!rst_n || rsp_valid_reg) begin
      beat_reg <= {DW{1'b0}};
      prev_reg <= {WW{1'b0}};
    end else begin
      if (beat_load) begin
        beat_reg <= first_reg ? (beat_data & head_mask) : beat_data;
      end
      if (start) begin
        prev_reg <= {WW{1'b0}};
      end else if (step) begin
        prev_reg <= chunk;
      end
    end
  end

  // RESPONSE
  always @(posedge clk) begin
    if (!rst_n) begin
      rsp_valid_reg <= 1'b0;
      rsp_ctx_reg   <= {CW{1'b0}};
      rsp_err_reg   <= 1'b0;
      rsp_det_reg   <= 1'b0;
    end else begin
      rsp_valid_reg <= ld_done;
      rsp_det_reg   <= ld_done && load_bad && !drop;
      if (ld_done) begin
        rsp_ctx_reg <= ctx_reg;
        rsp_err_reg <= err_reg || (load_bad && !drop);
      end
    end
  end

  assign ld_rsp_valid = rsp_valid_reg;
  assign ld_rsp_ctx   = rsp_ctx_reg;
  // A detection also marks the response as failed, so the context never
  // counts this load as done and the retry loads it again.
  assign ld_rsp_err   = rsp_err_reg;
  assign ld_rsp_det   = rsp_det_reg;

endmodule
