// Reports through DPI each cycle in which a slot's last product counts as written.
`include "ozp_defs.vh"

module ozp_array_written_probe #(
    parameter NS = `OZP_NUM_SLOT
) (
    input wire          clk,
    input wire          rst_n,
    input wire [NS-1:0] written,  // the writer's product counts as written at the next edge
    input wire [NS-1:0] last      // the writer's product is marked last
);

  import "DPI-C" function void ozp_array_last_written(input int slot);

  // Sampled in the low half of the clock, so the testbench can still drive
  // flush in the same cycle.
  always @(negedge clk) begin
    if (rst_n) begin
      for (int s = 0; s < NS; s++) begin
        if (written[s] && last[s]) begin
          ozp_array_last_written(s);
        end
      end
    end
  end

endmodule
