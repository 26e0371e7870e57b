// Low half of a 64 x 64 product from the ten tiles that reach it, registered in carry-save form.
module ozp_mul64_lo (
    input  wire        clk,
    input  wire [63:0] a,
    input  wire [63:0] b,
    output wire [63:0] sum,   // sum + carry equals the product of the operands
    output wire [63:0] carry  // one cycle earlier, modulo 2^64
);

  localparam WORD_W = 64;
  localparam ROWS = 64;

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

  reg [WORD_W-1:0] sum_reg;
  reg [WORD_W-1:0] carry_reg;

  // PARTIAL PRODUCTS
  // Row k is cut at bit 63, which leaves only the tiles below the diagonal.
  wire [ROWS*WORD_W-1:0] rows;

  genvar k;
  generate
    for (k = 0; k < ROWS; k = k + 1) begin : g_pp
      assign rows[k*WORD_W+:WORD_W] = (a & {WORD_W{b[k]}}) << k;
    end
  endgenerate

  // CARRY-SAVE TREE, MODULO 2^64
  genvar l;
  genvar g;
  generate
    for (l = 0; l < LEVELS; l = l + 1) begin : g_level
      localparam IN_ROWS = rows_after(ROWS, l);
      localparam GROUPS = IN_ROWS / 3;
      localparam OUT_ROWS = rows_after(ROWS, l + 1);
      wire [ IN_ROWS*WORD_W-1:0] in_rows;
      wire [OUT_ROWS*WORD_W-1:0] out_rows;

      if (l == 0) begin : g_first
        assign in_rows = rows;
      end else begin : g_next
        assign in_rows = g_level[l-1].out_rows;
      end

      for (g = 0; g < GROUPS; g = g + 1) begin : g_add
        wire [WORD_W-1:0] x = in_rows[(3*g)*WORD_W+:WORD_W];
        wire [WORD_W-1:0] y = in_rows[(3*g+1)*WORD_W+:WORD_W];
        wire [WORD_W-1:0] z = in_rows[(3*g+2)*WORD_W+:WORD_W];
        assign out_rows[(2*g)*WORD_W+:WORD_W]   = x ^ y ^ z;
        assign out_rows[(2*g+1)*WORD_W+:WORD_W] = ((x & y) | (x & z) | (y & z)) << 1;
      end

      if (IN_ROWS > 3 * GROUPS) begin : g_pass
        assign out_rows[(2*GROUPS)*WORD_W+:(IN_ROWS-3*GROUPS)*WORD_W] =
            in_rows[(3*GROUPS)*WORD_W+:(IN_ROWS-3*GROUPS)*WORD_W];
      end
    end
  endgenerate

  always @(posedge clk) begin
    sum_reg   <= g_level[LEVELS-1].out_rows[0+:WORD_W];
    carry_reg <= g_level[LEVELS-1].out_rows[WORD_W+:WORD_W];
  end

  assign sum   = sum_reg;
  assign carry = carry_reg;

endmodule
