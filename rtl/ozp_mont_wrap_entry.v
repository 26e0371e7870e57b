// Entry occupancy of element 0 and the hold after a round that shifts at a product boundary.
`include "ozp_defs.vh"

module ozp_mont_wrap_entry #(
    parameter NUM_PE = 8
) (
    input wire                                clk,
    input wire                                rst_n,
    input wire [`OZP_NUM_SLOT*`OZP_LEN_W-1:0] len,

    // ROWS ENTERING
    input wire       cut_start,
    input wire       in_slot,
    input wire       pick,
    input wire [1:0] grant_id,
    input wire       grant_wrap,  // the wrap FIFO's row holds the grant
    input wire       desc_slot,
    input wire       issue,

    // ENTRY STATE
    output wire [`OZP_NUM_SLOT-1:0] slot_cut_ok,
    output wire [`OZP_NUM_SLOT-1:0] slot_straight,
    output wire [              1:0] cut_wait,       // delay-line wait of a cut-through row
    output wire                     pick_ok,
    output wire                     pick_slot
);

  localparam NS = `OZP_NUM_SLOT;
  localparam LW = `OZP_LEN_W;
  localparam SRC_WRAP = 2'd0;
  localparam integer PE_COUNT = NUM_PE;
  localparam [LW:0] CHAIN_GAP = 1;  // shift of a chained first row
  localparam [LW:0] MAX_DELAY = 2;  // longest wait of a row that is not queued
  localparam [LW:0] PICK_DELAY = 2;  // from a pick to its first beat at element 0

  // OCCUPANCY
  reg  [    LW:0] occ_reg;  // cycles from now with a beat or a required idle cycle
  reg  [    LW:0] block_reg;  // the same, plus the hold after a shifted round
  wire [    LW:0] occ_step;
  wire [    LW:0] block_step;
  reg  [    LW:0] slot_offset  [0:NS-1];
  reg  [  NS-1:0] cut_ok;
  reg  [  NS-1:0] straight;
  reg  [    LW:0] row_span     [0:NS-1];  // beats plus the idle cycle of a two-word row
  reg  [    LW:0] cut_end      [0:NS-1];
  reg  [    LW:0] cut_block    [0:NS-1];
  reg  [    LW:0] pick_end     [0:NS-1];
  reg  [    LW:0] queued_block [0:NS-1];
  reg  [    LW:0] first_block  [0:NS-1];
  wire [    LW:0] pick_occ;
  wire [    LW:0] pick_block;
  wire            occ_near;
  wire            block_near;
  wire            queued_ok;
  integer         k;

  // CHAIN GAPS
  reg  [  LW-1:0] next_row_reg [0:NS-1];
  reg  [    LW:0] bound_reg    [0:NS-1];
  reg  [  NS-1:0] shared_reg;
  reg  [    LW:0] bound_after  [0:NS-1];
  reg  [  NS-1:0] shared_next;
  wire            entry_valid;
  wire            entry_slot;
  wire            entry_queued;
  reg  [  LW-1:0] entry_next;
  reg  [  LW-1:0] next_queued  [0:NS-1];
  reg  [  LW-1:0] next_first   [0:NS-1];
  reg  [    LW:0] bound_queued [0:NS-1];
  reg  [    LW:0] bound_first  [0:NS-1];
  reg  [    LW:0] after_bound;
  reg  [NS*NS-1:0] shared_if;
  integer         e;

  // ENTRY OCCUPANCY
  // A row may start its beats at element 0 only once every beat committed
  // before it has gone out. A row of two words is followed by one idle cycle,
  // because an element uses its quotient multiplier twice per row, two cycles
  // apart. After a round that shifts at a product boundary, the next row waits
  // CHAIN_GAP more cycles unless its own round shifts at the same element or
  // an earlier one.
  assign occ_step   = (occ_reg == {(LW + 1) {1'b0}}) ? occ_reg : occ_reg - 1'b1;
  assign block_step = (block_reg == {(LW + 1) {1'b0}}) ? block_reg : block_reg - 1'b1;

  // CUT-THROUGH OFFSETS
  // The offsets are compared per slot before the slot of the arriving beat
  // picks one, to keep the path from the last element to element 0 short.
  always @(*) begin
    for (k = 0; k < NS; k = k + 1) begin
      slot_offset[k] = shared_reg[k] ? occ_reg : block_reg;
      cut_ok[k]      = (slot_offset[k] <= MAX_DELAY);
      straight[k]    = (slot_offset[k] == {(LW + 1) {1'b0}});
    end
  end

  assign slot_cut_ok   = cut_ok;
  assign slot_straight = straight;
  assign cut_wait      = slot_offset[in_slot][1:0];

  // PICK
  // The occupancy test is formed from registers for either kind of grant, and
  // the grant only selects one, because it settles late in the cycle.
  assign pick_slot  = (grant_id == SRC_WRAP) ? desc_slot : (grant_id == 2'd2);
  assign occ_near   = (occ_reg <= PICK_DELAY);
  assign block_near = (block_reg <= PICK_DELAY);
  assign queued_ok  = shared_reg[desc_slot] ? occ_near : block_near;
  assign pick_ok    = grant_wrap ? queued_ok : block_near;

  // ENTRY ROW INDEX
  // Each slot's rows enter element 0 in order, so the row index within the
  // product follows from the last entry. When a product ends in a round
  // before the last element, the next product's first row starts exactly
  // CHAIN_GAP cycles late in the element after it, and so does the rest of
  // the round.
  function automatic [LW:0] boundary;  // {ends in this round, element}
    input [LW-1:0] row;
    input [LW-1:0] length;
    reg [LW:0] sum;
    begin
      sum      = {1'b0, row} + PE_COUNT[LW:0];
      boundary = {(length >= PE_COUNT[LW-1:0]) && (sum > {1'b0, length}), length - row - 1'b1};
    end
  endfunction

  function automatic [LW-1:0] row_after;  // row of the slot's next entry
    input [LW-1:0] row;
    input [LW-1:0] length;
    reg [LW:0] sum;
    begin
      sum       = {1'b0, row} + PE_COUNT[LW:0];
      row_after = (sum >= {1'b0, length}) ? sum[LW-1:0] - length : sum[LW-1:0];
    end
  endfunction

  assign entry_valid  = cut_start || pick;
  assign entry_slot   = cut_start ? in_slot : pick_slot;
  assign entry_queued = cut_start || (grant_id == SRC_WRAP);

  // Every outcome is worked out per entering slot from registers and lengths,
  // and the entering slot only selects among them.
  always @(*) begin
    for (e = 0; e < NS; e = e + 1) begin
      next_queued[e]  = row_after(next_row_reg[e], len[e*LW+:LW]);
      next_first[e]   = row_after({LW{1'b0}}, len[e*LW+:LW]);
      bound_queued[e] = boundary(next_queued[e], len[e*LW+:LW]);
      bound_first[e]  = boundary(next_first[e], len[e*LW+:LW]);
      for (k = 0; k < NS; k = k + 1) begin
        after_bound       = (k == e) ? bound_queued[e] : bound_reg[k];
        shared_if[k*NS+e] = after_bound[LW] && bound_reg[e][LW] &&
                            (after_bound[LW-1:0] <= bound_reg[e][LW-1:0]);
      end
    end
    entry_next = entry_queued ? next_queued[entry_slot] : next_first[entry_slot];
    for (k = 0; k < NS; k = k + 1) begin
      bound_after[k] = bound_reg[k];
      shared_next[k] = entry_queued && shared_if[k*NS+entry_slot];
    end
    bound_after[entry_slot] = entry_queued ? bound_queued[entry_slot] : bound_first[entry_slot];
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      for (k = 0; k < NS; k = k + 1) begin
        next_row_reg[k] <= {LW{1'b0}};
        bound_reg[k]    <= {(LW + 1) {1'b0}};
        shared_reg[k]   <= 1'b0;
      end
    end else if (entry_valid) begin
      next_row_reg[entry_slot] <= entry_next;
      for (k = 0; k < NS; k = k + 1) begin
        bound_reg[k]  <= bound_after[k];
        shared_reg[k] <= shared_next[k];
      end
    end
  end

  // OCCUPANCY UPDATE
  // A new row's beats go out from its offset on, and the cycle after its last
  // beat (and its idle cycle) is counted from the next cycle. The outcomes
  // are formed per slot and per source from registers and lengths, so the
  // beat flags from the last element only select among them.
  always @(*) begin
    for (k = 0; k < NS; k = k + 1) begin
      row_span[k]     = {1'b0, len[k*LW+:LW]} - 1'b1 +
                        {{LW{1'b0}}, (len[k*LW+:LW] == {{(LW - 2) {1'b0}}, 2'd2})};
      cut_end[k]      = slot_offset[k] + row_span[k];
      pick_end[k]     = PICK_DELAY + row_span[k];
      cut_block[k]    = bound_reg[k][LW] ? cut_end[k] + CHAIN_GAP :
                        (block_step > cut_end[k]) ? block_step : cut_end[k];
      queued_block[k] = bound_reg[k][LW] ? pick_end[k] + CHAIN_GAP :
                        (block_step > pick_end[k]) ? block_step : pick_end[k];
      first_block[k]  = (block_step > pick_end[k]) ? block_step : pick_end[k];
    end
  end

  assign pick_occ   = pick_end[pick_slot];
  assign pick_block = (grant_id == SRC_WRAP) ? queued_block[desc_slot] : first_block[pick_slot];

  always @(posedge clk) begin
    if (!rst_n) begin
      occ_reg   <= {(LW + 1) {1'b0}};
      block_reg <= {(LW + 1) {1'b0}};
    end else if (cut_start) begin
      occ_reg   <= cut_end[in_slot];
      block_reg <= cut_block[in_slot];
    end else if (pick) begin
      occ_reg   <= pick_occ;
      block_reg <= pick_block;
    end else if (issue) begin
      // A queued row that runs longer than its length keeps the entry busy
      occ_reg   <= (occ_step < PICK_DELAY) ? PICK_DELAY : occ_step;
      block_reg <= (block_step < PICK_DELAY) ? PICK_DELAY : block_step;
    end else begin
      occ_reg   <= occ_step;
      block_reg <= block_step;
    end
  end

endmodule
