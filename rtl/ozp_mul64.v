// 64 x 64 multiplier from sixteen registered tiles, product left in carry-save form.
module ozp_mul64 (
    input  wire         clk,
    input  wire [ 63:0] a,
    input  wire [ 63:0] b,
    output wire [127:0] sum,   // sum + carry equals the product of the
    output wire [127:0] carry  // operands presented one cycle earlier
);

  localparam DIGITS = 4;
  localparam PROD_W = 128;

  wire [      31:0] tile    [0:DIGITS*DIGITS-1];
  wire [PROD_W-1:0] even_row[       0:DIGITS-1];
  wire [PROD_W-1:0] odd_row [       0:DIGITS-1];
  wire [PROD_W-1:0] s1;
  wire [PROD_W-1:0] c1;
  wire [PROD_W-1:0] s2;
  wire [PROD_W-1:0] c2;
  wire [PROD_W-1:0] s3;
  wire [PROD_W-1:0] c3;
  wire [PROD_W-1:0] s4;
  wire [PROD_W-1:0] c4;
  wire [PROD_W-1:0] s5;
  wire [PROD_W-1:0] c5;

  // TILES
  genvar i;
  genvar j;
  generate
    for (i = 0; i < DIGITS; i = i + 1) begin : g_row
      for (j = 0; j < DIGITS; j = j + 1) begin : g_col
        ozp_mul16 u_tile (
            .clk(clk),
            .a  (a[16*i+:16]),
            .b  (b[16*j+:16]),
            .p  (tile[DIGITS*i+j])
        );
      end

      // Tiles 0 and 2 of a row do not overlap, nor do 1 and 3, so each pair
      // is one vector.
      assign even_row[i] = {{(PROD_W - 64) {1'b0}}, tile[DIGITS*i+2], tile[DIGITS*i]} << (16 * i);
      assign odd_row[i]  = {{(PROD_W - 64) {1'b0}}, tile[DIGITS*i+3], tile[DIGITS*i+1]} << (16 * i + 16);
    end
  endgenerate

  // CARRY-SAVE TREE
  // Every vector is a part of a product below 2^128, so the carries shifted
  // out of bit 127 are always zero.
  assign s1 = even_row[0] ^ odd_row[0] ^ even_row[1];
  assign c1 = ((even_row[0] & odd_row[0]) | (even_row[0] & even_row[1]) |
               (odd_row[0] & even_row[1])) << 1;
  assign s2 = odd_row[1] ^ even_row[2] ^ odd_row[2];
  assign c2 = ((odd_row[1] & even_row[2]) | (odd_row[1] & odd_row[2]) |
               (even_row[2] & odd_row[2])) << 1;
  assign s3 = s1 ^ c1 ^ s2;
  assign c3 = ((s1 & c1) | (s1 & s2) | (c1 & s2)) << 1;
  assign s4 = c2 ^ even_row[3] ^ odd_row[3];
  assign c4 = ((c2 & even_row[3]) | (c2 & odd_row[3]) | (even_row[3] & odd_row[3])) << 1;
  assign s5 = s3 ^ c3 ^ s4;
  assign c5 = ((s3 & c3) | (s3 & s4) | (c3 & s4)) << 1;

  assign sum = s5 ^ c5 ^ c4;
  assign carry = ((s5 & c5) | (s5 & c4) | (c5 & c4)) << 1;

endmodule
