// Low half of a 64 x 64 product from the ten tiles that reach it.
module ozp_mul64_lo (
    input  wire        clk,
    input  wire [63:0] a,
    input  wire [63:0] b,
    output wire [63:0] p     // product of the operands one cycle earlier
);

  localparam DIGITS = 4;

  reg     [63:0] total;
  integer        row;
  integer        col;

  wire    [31:0] tile  [0:DIGITS*DIGITS-1];

  // TILES
  genvar i;
  genvar j;
  generate
    for (i = 0; i < DIGITS; i = i + 1) begin : g_row
      for (j = 0; j < DIGITS; j = j + 1) begin : g_col
        if (i + j < DIGITS) begin : g_tile
          ozp_mul16 u_tile (
              .clk(clk),
              .a  (a[16*i+:16]),
              .b  (b[16*j+:16]),
              .p  (tile[DIGITS*i+j])
          );
        end else begin : g_none
          assign tile[DIGITS*i+j] = 32'd0;
        end
      end
    end
  endgenerate

  // SUM MOD 2^64
  always @(*) begin
    total = 64'd0;
    for (row = 0; row < DIGITS; row = row + 1) begin
      for (col = 0; col < DIGITS; col = col + 1) begin
        total = total + ({32'd0, tile[DIGITS*row+col]} << (16 * (row + col)));
      end
    end
  end

  assign p = total;

endmodule
