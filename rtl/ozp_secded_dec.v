// Hsiao (72,64) SECDED decoder with single-bit correction.
`include "ozp_defs.vh"

module ozp_secded_dec (
    input  wire [`OZP_WORD_W-1:0] data_in,
    input  wire [ `OZP_ECC_W-1:0] check_in,
    output wire [`OZP_WORD_W-1:0] data_out,
    output wire                   sec,       // one bit corrected, data or check
    output wire                   ded        // uncorrectable, data_out not usable
);

  localparam DATA_W = `OZP_WORD_W;
  localparam ECC_W = `OZP_ECC_W;

  // CHECK-BIT MATRIX
  // Same table as ozp_secded_enc.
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

  wire [ ECC_W-1:0] syndrome;
  wire [DATA_W-1:0] data_flip;
  wire [ ECC_W-1:0] check_flip;

  genvar row;
  genvar bit_index;

  // SYNDROME
  generate
    for (row = 0; row < ECC_W; row = row + 1) begin : gen_syndrome
      assign syndrome[row]   = (^(data_in & H_ROWS[row*DATA_W+:DATA_W])) ^ check_in[row];
      assign check_flip[row] = (syndrome == ({{(ECC_W - 1) {1'b0}}, 1'b1} << row));
    end
  endgenerate

  // DATA CORRECTION
  generate
    for (bit_index = 0; bit_index < DATA_W; bit_index = bit_index + 1) begin : gen_bit
      wire [ECC_W-1:0] column;
      for (row = 0; row < ECC_W; row = row + 1) begin : gen_column
        assign column[row] = H_ROWS[row*DATA_W+bit_index];
      end
      assign data_flip[bit_index] = (syndrome == column);
    end
  endgenerate

  assign data_out = data_in ^ data_flip;

  // CLASSIFICATION
  // An odd syndrome that matches no column comes from three or more flips and
  // is reported as uncorrectable rather than miscorrected.
  assign sec = (|data_flip) | (|check_flip);
  assign ded = (|syndrome) & ~sec;

endmodule
