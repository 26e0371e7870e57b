// Result staging buffer, filled by index and drained two words at a time from the head.
`include "ozp_defs.vh"

module ozp_dma_stage #(
    parameter DEPTH = 64,
    parameter AW    = 6
) (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire                   clear,
    input  wire                   fill_valid,
    input  wire [         AW-1:0] fill_index,
    input  wire [`OZP_WORD_W-1:0] fill_data,
    input  wire                   shift,
    output wire [`OZP_WORD_W-1:0] head0,
    output wire [`OZP_WORD_W-1:0] head1
);

  localparam WW = `OZP_WORD_W;

  reg [WW-1:0] word_reg[0:DEPTH-1];

  // A shift moves every word down by two so that the drain side only ever
  // reads the two head entries, with no wide read mux.
  genvar i;
  generate
    for (i = 0; i < DEPTH; i = i + 1) begin : g_word
      localparam [AW-1:0] INDEX = i;
      wire [WW-1:0] next_word;

      if (i + 2 < DEPTH) begin : g_inner
        assign next_word = word_reg[i+2];
      end else begin : g_tail
        assign next_word = {WW{1'b0}};
      end

      always @(posedge clk) begin
        if (!rst_n || clear) begin
          word_reg[i] <= {WW{1'b0}};
        end else if (shift) begin
          word_reg[i] <= next_word;
        end else if (fill_valid && (fill_index == INDEX)) begin
          word_reg[i] <= fill_data;
        end
      end
    end
  endgenerate

  assign head0 = word_reg[0];
  assign head1 = word_reg[1];

endmodule
