// Hsiao (72,64) SECDED check-bit generator.
`include "ozp_defs.vh"

module ozp_secded_enc (
    input  wire [`OZP_WORD_W-1:0] data,
    output wire [ `OZP_ECC_W-1:0] check
);

  localparam DATA_W = `OZP_WORD_W;
  localparam ECC_W = `OZP_ECC_W;

  // CHECK-BIT MATRIX
  // Data bits 0 to 55 take the 56 weight-3 columns in lexicographic order and
  // bits 56 to 63 the eight rotations of 8'h1f, so every row holds 26 ones.
  // The decoder carries the same table and both must change together.
  localparam [ECC_W*DATA_W-1:0] H_ROWS = {
    64'hf8ed348d221a4420,  // row 7
    64'h7cdaaa4a91152210,  // row 6
    64'h3eb65926488c9108,  // row 5
    64'h1f71c711c4438884,  // row 4
    64'h8f0fc0f03c207842,  // row 3
    64'hc7003ff003e007c1,  // row 2
    64'he300000fffe0003f,  // row 1
    64'hf1000000001fffff  // row 0
  };

  genvar row;

  generate
    for (row = 0; row < ECC_W; row = row + 1) begin : gen_row
      assign check[row] = ^(data & H_ROWS[row*DATA_W+:DATA_W]);
    end
  endgenerate

endmodule
