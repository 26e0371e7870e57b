// Loses one row parameter push at an element's queue, as the testbench asks through DPI.
`include "ozp_defs.vh"

module ozp_array_prm_drop #(
    parameter NUM_PE = 8,
    parameter NS     = `OZP_NUM_SLOT
) (
    input wire                 clk,
    input wire                 rst_n,
    input wire [NUM_PE*NS-1:0] pe_prm_valid,
    input wire [NUM_PE*NS-1:0] pe_prm_ready
);

  // The testbench names the queue as element * NS + slot, or -1 for none
  import "DPI-C" function int ozp_array_drop_target();
  import "DPI-C" function void ozp_array_drop_done();

  // The queue's push strobe is held low from a falling edge until a push has
  // been offered and accepted at the queue's ports, so the slot counts the row
  // as pushed and the element never stores it. The force is released at the
  // next falling edge.
  int target;
  bit armed;
  bit offered;

  always @(negedge clk) begin
    if (!rst_n) begin
      armed <= 1'b0;
    end else if (armed && offered) begin
      armed <= 1'b0;
      ozp_array_drop_done();
    end else if (!armed) begin
      target = ozp_array_drop_target();
      if (target >= 0 && target < NUM_PE * NS) begin
        armed <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (!armed) begin
      offered <= 1'b0;
    end else if (pe_prm_valid[target] && pe_prm_ready[target]) begin
      offered <= 1'b1;
    end
  end

  genvar p;
  genvar s;
  generate
    for (p = 0; p < NUM_PE; p = p + 1) begin : g_pe
      for (s = 0; s < NS; s = s + 1) begin : g_slot
        always @(negedge clk) begin
          if (armed && !offered && target == p * NS + s) begin
            force ozp_mont_array.g_pe[p].u_pe.g_prm[s].u_prm_fifo.push = 1'b0;
          end else begin
            release ozp_mont_array.g_pe[p].u_pe.g_prm[s].u_prm_fifo.push;
          end
        end
      end
    end
  endgenerate

endmodule
