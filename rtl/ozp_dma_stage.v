// Result staging buffer with SECDED per word, filled by index and drained two words at a time from the head.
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
    output wire [`OZP_WORD_W-1:0] head1,
    output wire                   head_ded,
    output wire [              1:0] head_sec
);

  localparam WW = `OZP_WORD_W;
  localparam EW = `OZP_ECC_W;

  reg  [WW-1:0] word_reg  [0:DEPTH-1];
  reg  [EW-1:0] code_reg  [0:DEPTH-1];  // Hsiao check bits of word_reg
  wire [EW-1:0] fill_code;

  // ENCODE
  ozp_secded_enc u_enc (
      .data (fill_data),
      .check(fill_code)
  );

  // A shift moves every word down by two so that the drain side only ever
  // reads the two head entries, with no wide read mux. Zero words enter at
  // the tail, and zero is a valid code word.
  genvar i;
  generate
    for (i = 0; i < DEPTH; i = i + 1) begin : g_word
      localparam [AW-1:0] INDEX = i;
      wire [WW-1:0] next_word;
      wire [EW-1:0] next_code;

      if (i + 2 < DEPTH) begin : g_inner
        assign next_word = word_reg[i+2];
        assign next_code = code_reg[i+2];
      end else begin : g_tail
        assign next_word = {WW{1'b0}};
        assign next_code = {EW{1'b0}};
      end

      always @(posedge clk) begin
        if (!rst_n || clear) begin
          word_reg[i] <= {WW{1'b0}};
          code_reg[i] <= {EW{1'b0}};
        end else if (shift) begin
          word_reg[i] <= next_word;
          code_reg[i] <= next_code;
        end else if (fill_valid && (fill_index == INDEX)) begin
          word_reg[i] <= fill_data;
          code_reg[i] <= fill_code;
        end
      end
    end
  endgenerate

  // HEAD DECODE
  wire head0_sec;
  wire head1_sec;
  wire head0_ded;
  wire head1_ded;

  ozp_secded_dec u_dec0 (
      .data_in (word_reg[0]),
      .check_in(code_reg[0]),
      .data_out(head0),
      .sec     (head0_sec),
      .ded     (head0_ded)
  );

  ozp_secded_dec u_dec1 (
      .data_in (word_reg[1]),
      .check_in(code_reg[1]),
      .data_out(head1),
      .sec     (head1_sec),
      .ded     (head1_ded)
  );

  assign head_ded = head0_ded | head1_ded;
  assign head_sec = {head1_sec, head0_sec};

endmodule
