// Sorts every idle element-cycle of the ring by the cause of its hole and reports it through DPI.
`include "ozp_defs.vh"

module ozp_array_idle_probe #(
    parameter NUM_PE = 8,
    parameter NS     = `OZP_NUM_SLOT
) (
    input wire              clk,
    input wire              rst_n,
    input wire [NUM_PE-1:0] pe_in_valid,
    input wire [NUM_PE-1:0] pe_in_result,
    input wire [NUM_PE-1:0] link_chain,
    input wire [NUM_PE-1:0] pe_out_valid,
    input wire [NUM_PE-1:0] pe_out_result,

    // ENTRY TO ELEMENT 0
    input wire [NS:0] wrap_req,
    input wire        wrap_pick,
    input wire        wrap_push,
    input wire        wrap_run_active,
    input wire        wrap_occ_free,    // occupancy alone would allow a pick
    input wire        wrap_pick_free,   // occupancy and chain-gap hold allow a pick

    // SLOT STATE
    input wire [NS-1:0] slot_active,
    input wire [NS-1:0] slot_issuing,
    input wire [NS-1:0] slot_row0_open,  // row 0 neither started nor chained
    input wire [NS-1:0] slot_prev_begun,
    input wire [NS-1:0] slot_written_ok,
    input wire [NS-1:0] slot_holds
);

  // CAUSES
  // Keep in step with kIdleCauseNames in the testbench
  localparam C_NONE = 4'd0;
  localparam C_RESULT_EXIT = 4'd1;  // result row leaves, no chained row in its place
  localparam C_CHAIN_SHIFT = 4'd2;  // chained row 0 starts two cycles after its result
  localparam C_GAP_HOLD = 4'd3;  // row waits at element 0 for the hold after a shifted round
  localparam C_ENTRY_WAIT = 4'd4;  // row waits at element 0 for any other reason
  localparam C_PREV_RESULT = 4'd5;  // row 0 waits for the previous result to begin
  localparam C_WRITTEN = 4'd6;  // row 0 waits for a product to count as written
  localparam C_ROW0_PRM = 4'd7;  // row 0 waits for its first parameters
  localparam C_RING_SHORT = 4'd8;  // rows of running chains are all in the ring
  localparam C_NO_CHAIN = 4'd9;  // no chain runs
  localparam C_FIFO_PATH = 4'd10;  // row queued at the wrap, not yet read out
  localparam NUM_CAUSE = 11;

  import "DPI-C" function void ozp_array_idle(
    input int cause,
    input int count
  );

  // Cause of the hole at each element input, with one bit marking a cause
  // carried over the wrap once. A carried cause is not carried again, so a
  // hole that circles the ring is sorted by the slots' state from then on.
  reg   [3:0] hist_reg    [0:NUM_PE-1][0:3];
  reg         carry_reg   [0:NUM_PE-1][0:3];
  reg   [3:0] cause_now   [0:NUM_PE-1];
  reg         carry_now   [0:NUM_PE-1];
  reg   [NS:0] req_reg    [0:1];
  reg   [1:0] pick_reg;
  reg         push_reg;
  reg   [1:0] run_reg;
  reg   [1:0] occ_free_reg;
  reg   [1:0] pick_free_reg;
  reg   [3:0] wrap_cause;
  reg         wrap_carry;
  reg   [3:0] slot_cause;
  reg   [NUM_PE-1:0] link_chain_prev;
  int         count       [0:NUM_CAUSE-1];
  integer     p;
  integer     s;
  integer     k;

  function automatic boundary_cause(input [3:0] cause);
    boundary_cause = (cause == C_RESULT_EXIT) || (cause == C_CHAIN_SHIFT) ||
                     (cause == C_GAP_HOLD) || (cause == C_ENTRY_WAIT) ||
                     (cause == C_PREV_RESULT) || (cause == C_WRITTEN) || (cause == C_ROW0_PRM) ||
                     (cause == C_FIFO_PATH);
  endfunction

  // ENTRY STATE AT THE PICK
  // A pick reaches element 0 two cycles later, so a hole there is judged by
  // the entry's state two cycles before.
  always @(posedge clk) begin
    req_reg[0]    <= wrap_req;
    req_reg[1]    <= req_reg[0];
    pick_reg      <= {pick_reg[0], wrap_pick};
    push_reg      <= wrap_push;
    run_reg       <= {run_reg[0], wrap_run_active};
    occ_free_reg  <= {occ_free_reg[0], wrap_occ_free};
    pick_free_reg <= {pick_free_reg[0], wrap_pick_free};
  end

  always @(*) begin
    slot_cause = C_NO_CHAIN;
    if (slot_active != {NS{1'b0}}) begin
      slot_cause = C_RING_SHORT;
    end
    for (s = NS - 1; s >= 0; s = s - 1) begin
      if (slot_active[s] && slot_issuing[s] && slot_row0_open[s] && !wrap_req[s+1]) begin
        slot_cause = !slot_prev_begun[s] ? C_PREV_RESULT : !slot_written_ok[s] ? C_WRITTEN :
                     C_ROW0_PRM;
      end
    end
  end

  // Holes arriving from the last element keep their cause across the wrap
  always @(*) begin
    wrap_cause = C_NONE;
    wrap_carry = 1'b0;
    if (req_reg[1] != {(NS + 1) {1'b0}} && !pick_reg[1] && !run_reg[1]) begin
      wrap_cause = (occ_free_reg[1] && !pick_free_reg[1]) ? C_GAP_HOLD : C_ENTRY_WAIT;
    end else if (wrap_req != {(NS + 1) {1'b0}} || req_reg[0] != {(NS + 1) {1'b0}} || push_reg) begin
      wrap_cause = C_FIFO_PATH;
    end else if (pe_out_valid[NUM_PE-1] && pe_out_result[NUM_PE-1]) begin
      wrap_cause = (slot_cause == C_RING_SHORT) ? C_RESULT_EXIT : slot_cause;
    end else if (!pe_out_valid[NUM_PE-1] && boundary_cause(hist_reg[NUM_PE-1][3]) &&
                 !carry_reg[NUM_PE-1][3] && (slot_cause == C_RING_SHORT)) begin
      wrap_cause = hist_reg[NUM_PE-1][3];
      wrap_carry = 1'b1;
    end else begin
      wrap_cause = slot_cause;
    end
  end

  always @(*) begin
    for (p = 0; p < NUM_PE; p = p + 1) begin
      cause_now[p] = C_NONE;
      carry_now[p] = 1'b0;
      if (pe_in_valid[p] && !pe_in_result[p]) begin
        cause_now[p] = C_NONE;
      end else if (p == 0) begin
        cause_now[p] = wrap_cause;
        carry_now[p] = wrap_carry;
      end else if (pe_in_valid[p]) begin
        cause_now[p] = C_RESULT_EXIT;
      end else begin
        cause_now[p] = hist_reg[p-1][3];
        carry_now[p] = carry_reg[p-1][3];
      end
    end
  end

  // A chained row shows its shift only when it starts, so the two result
  // beats before it are sorted again then.
  always @(posedge clk) begin
    link_chain_prev <= link_chain;
    for (p = 0; p < NUM_PE; p = p + 1) begin
      hist_reg[p][0]  <= cause_now[p];
      carry_reg[p][0] <= carry_now[p];
      for (k = 1; k < 4; k = k + 1) begin
        hist_reg[p][k]  <= hist_reg[p][k-1];
        carry_reg[p][k] <= carry_reg[p][k-1];
      end
      if (p > 0 && link_chain[p] && hist_reg[p][0] == C_RESULT_EXIT && !link_chain_prev[p]) begin
        hist_reg[p][1] <= C_CHAIN_SHIFT;
      end
      if (p > 0 && link_chain[p] && hist_reg[p][1] == C_RESULT_EXIT && !link_chain_prev[p]) begin
        hist_reg[p][2] <= C_CHAIN_SHIFT;
      end
    end
  end

  // COUNTS
  // A cycle is counted once it can no longer be sorted again
  always @(posedge clk) begin
    if (rst_n) begin
      for (k = 0; k < NUM_CAUSE; k = k + 1) begin
        count[k] = 0;
      end
      for (p = 0; p < NUM_PE; p = p + 1) begin
        if (hist_reg[p][2] != C_NONE) begin
          count[hist_reg[p][2]] = count[hist_reg[p][2]] + 1;
        end
      end
      for (k = 1; k < NUM_CAUSE; k = k + 1) begin
        if (count[k] != 0) begin
          ozp_array_idle(k, count[k]);
        end
      end
    end
  end

endmodule
