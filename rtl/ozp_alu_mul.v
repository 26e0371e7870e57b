// Pipelined 64 x 32 multiplier built from eight registered 16 x 16 tiles.
module ozp_alu_mul (
    input  wire        clk,
    input  wire        rst_n,
    input  wire [63:0] a,
    input  wire [31:0] b,
    output wire [95:0] product,  // a * b four cycles after a and b
    output wire [63:0] a_held    // a one cycle after it, as the tiles use it
);

  localparam TILE_W = 16;
  localparam A_TILES = 4;
  localparam B_TILES = 2;

  reg  [63:0] a_reg;
  reg  [31:0] b_reg;
  wire [31:0] tile         [0:A_TILES*B_TILES-1];
  reg  [79:0] row_reg      [        0:B_TILES-1];
  reg  [95:0] product_reg;
  wire [63:0] row_even     [        0:B_TILES-1];
  wire [63:0] row_odd      [        0:B_TILES-1];
  wire [63:0] row_high     [        0:B_TILES-1];
  wire [79:0] product_high;

  // OPERANDS
  always @(posedge clk) begin
    if (!rst_n) begin
      a_reg <= 64'd0;
      b_reg <= 32'd0;
    end else begin
      a_reg <= a;
      b_reg <= b;
    end
  end

  // TILES
  genvar i;
  genvar j;
  generate
    for (j = 0; j < B_TILES; j = j + 1) begin : g_row
      for (i = 0; i < A_TILES; i = i + 1) begin : g_tile
        ozp_mul16 u_tile (
            .clk(clk),
            .a  (a_reg[i*TILE_W+:TILE_W]),
            .b  (b_reg[j*TILE_W+:TILE_W]),
            .p  (tile[j*A_TILES+i])
        );
      end

      // Tiles 0 and 2 (1 and 3) do not overlap, so each row is one 64-bit add.
      assign row_even[j] = {tile[j*A_TILES+2], tile[j*A_TILES+0]};
      assign row_odd[j]  = {tile[j*A_TILES+3], tile[j*A_TILES+1]};
      assign row_high[j] = {16'd0, row_even[j][63:16]} + row_odd[j];

      // ROWS
      always @(posedge clk) begin
        if (!rst_n) begin
          row_reg[j] <= 80'd0;
        end else begin
          row_reg[j] <= {row_high[j], row_even[j][15:0]};
        end
      end
    end
  endgenerate

  // SUM OF ROWS
  assign product_high = {16'd0, row_reg[0][79:16]} + row_reg[1];

  always @(posedge clk) begin
    if (!rst_n) begin
      product_reg <= 96'd0;
    end else begin
      product_reg <= {product_high, row_reg[0][15:0]};
    end
  end

  assign product = product_reg;
  assign a_held  = a_reg;

endmodule
