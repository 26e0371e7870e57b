// 64 x 64 multiplier, sixteen 16 x 16 tiles reduced in one carry-save tree and registered.
module ozp_mul64 (
    input  wire         clk,
    input  wire [ 63:0] a,
    input  wire [ 63:0] b,
    output wire [127:0] sum,   // sum + carry equals the product of the
    output wire [127:0] carry  // operands presented one cycle earlier
);

  localparam PROD_W = 128;
  localparam ROWS = 64;

  // Rows left after each level of 3:2 compression
  function integer rows_after;
    input integer rows;
    input integer levels;
    integer l;
    begin
      rows_after = rows;
      for (l = 0; l < levels; l = l + 1) begin
        if (rows_after > 2) begin
          rows_after = 2 * (rows_after / 3) + rows_after % 3;
        end
      end
    end
  endfunction

  function integer level_count;
    input integer rows;
    integer n;
    begin
      level_count = 0;
      n = rows;
      while (n > 2) begin
        n = 2 * (n / 3) + n % 3;
        level_count = level_count + 1;
      end
    end
  endfunction

  localparam LEVELS = level_count(ROWS);

  reg [PROD_W-1:0] sum_reg;
  reg [PROD_W-1:0] carry_reg;

  // PARTIAL PRODUCTS
  // Row k holds the k-th partial product of the four tiles that share b
  // digit k / 16. Those tiles do not overlap, so each row is one vector.
  wire [ROWS*PROD_W-1:0] rows;

  genvar k;
  generate
    for (k = 0; k < ROWS; k = k + 1) begin : g_pp
      assign rows[k*PROD_W+:PROD_W] = {{(PROD_W - 64) {1'b0}}, a & {64{b[k]}}} << k;
    end
  endgenerate

  // CARRY-SAVE TREE
  // Every vector is a part of a product below 2^128, so the carries shifted
  // out of bit 127 are always zero.
  genvar l;
  genvar g;
  generate
    for (l = 0; l < LEVELS; l = l + 1) begin : g_level
      localparam IN_ROWS = rows_after(ROWS, l);
      localparam GROUPS = IN_ROWS / 3;
      localparam OUT_ROWS = rows_after(ROWS, l + 1);
      wire [ IN_ROWS*PROD_W-1:0] in_rows;
      wire [OUT_ROWS*PROD_W-1:0] out_rows;

      if (l == 0) begin : g_first
        assign in_rows = rows;
      end else begin : g_next
        assign in_rows = g_level[l-1].out_rows;
      end

      for (g = 0; g < GROUPS; g = g + 1) begin : g_add
        wire [PROD_W-1:0] x = in_rows[(3*g)*PROD_W+:PROD_W];
        wire [PROD_W-1:0] y = in_rows[(3*g+1)*PROD_W+:PROD_W];
        wire [PROD_W-1:0] z = in_rows[(3*g+2)*PROD_W+:PROD_W];
        assign out_rows[(2*g)*PROD_W+:PROD_W]   = x ^ y ^ z;
        assign out_rows[(2*g+1)*PROD_W+:PROD_W] = ((x & y) | (x & z) | (y & z)) << 1;
      end

      if (IN_ROWS > 3 * GROUPS) begin : g_pass
        assign out_rows[(2*GROUPS)*PROD_W+:(IN_ROWS-3*GROUPS)*PROD_W] =
            in_rows[(3*GROUPS)*PROD_W+:(IN_ROWS-3*GROUPS)*PROD_W];
      end
    end
  endgenerate

  always @(posedge clk) begin
    sum_reg   <= g_level[LEVELS-1].out_rows[0+:PROD_W];
    carry_reg <= g_level[LEVELS-1].out_rows[PROD_W+:PROD_W];
  end

  assign sum   = sum_reg;
  assign carry = carry_reg;

endmodule
