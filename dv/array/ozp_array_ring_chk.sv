// Ring rules inside the Montgomery array: chained first rows and the entry to element 0.
module ozp_array_ring_chk #(
    parameter NUM_PE = 8
) (
    input wire              clk,
    input wire              rst_n,
    input wire [NUM_PE-1:0] link_chain,
    input wire [NUM_PE-1:0] pe_out_valid,
    input wire [NUM_PE-1:0] pe_out_result,
    input wire              wrap_cut_valid,
    input wire              wrap_reg_valid,
    input wire              wrap_push,
    input wire              wrap_pop,
    input wire              wrap_empty,
    input wire              wrap_desc_push,
    input wire              wrap_desc_ready,
    input wire [       1:0] issue_queue_push,
    input wire [       1:0] issue_queue_ready
);

  // A chained row replaces only result beats on its link, which leave the
  // ring there anyway. Anything else would be a row lost to the shift.
  genvar p;
  generate
    for (p = 1; p < NUM_PE; p = p + 1) begin : g_link
      a_chain_no_clash :
      assert property (@(posedge clk) disable iff (!rst_n)
          link_chain[p] |-> !pe_out_valid[p-1] || pe_out_result[p-1])
      else $error("chained row into element %0d meets a working beat of element %0d", p, p - 1);
    end
  endgenerate

  // The entry occupancy keeps the straight, delayed and queued paths apart
  a_entry_one_source :
  assert property (@(posedge clk) disable iff (!rst_n) !(wrap_cut_valid && wrap_reg_valid))
  else $error("element 0 offered a cut-through beat and a queued beat in one cycle");

  // WRAP FIFO
  a_wrap_pop_held :
  assert property (@(posedge clk) disable iff (!rst_n) wrap_pop |-> !wrap_empty)
  else $error("wrap FIFO read while empty");

  a_wrap_desc_room :
  assert property (@(posedge clk) disable iff (!rst_n) wrap_desc_push |-> wrap_desc_ready)
  else $error("wrap row descriptor pushed into a full queue");

  a_wrap_desc_with_beat :
  assert property (@(posedge clk) disable iff (!rst_n) wrap_desc_push |-> wrap_push)
  else $error("wrap row descriptor without a beat");

  // ROW PARAMETER QUEUES OF THE SLOTS
  genvar s;
  generate
    for (s = 0; s < 2; s = s + 1) begin : g_slot
      a_issue_queue_room :
      assert property (@(posedge clk) disable iff (!rst_n)
          issue_queue_push[s] |-> issue_queue_ready[s])
      else $error("slot %0d row parameter queue pushed while full", s);
    end
  endgenerate

endmodule
