// Staging buffer zeroization, bound into the DMA's result staging buffer.
module ozp_dma_stage_chk #(
    parameter DEPTH = 64
) (
    input logic        clk,
    input logic        rst_n,
    input logic        clear,
    input logic [63:0] word_reg[0:DEPTH-1],
    input logic [ 7:0] code_reg[0:DEPTH-1]
);

  logic any_word;

  always_comb begin
    any_word = 1'b0;
    for (int i = 0; i < DEPTH; i++) begin
      any_word = any_word | (word_reg[i] != 64'd0) | (code_reg[i] != 8'd0);
    end
  end

  // Key material must not survive a store
  a_cleared: assert property (@(posedge clk) disable iff (!rst_n) clear |=> !any_word)
  else $error("staging buffer holds data in the cycle after its clear");

endmodule

bind ozp_dma_stage ozp_dma_stage_chk #(
    .DEPTH(DEPTH)
) u_stage_chk (
    .clk     (clk),
    .rst_n   (rst_n),
    .clear   (clear),
    .word_reg(word_reg),
    .code_reg(code_reg)
);
