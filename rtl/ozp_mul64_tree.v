// Carry-save tree of a 64 x 64 product, its 64 partial-product rows reduced to a sum and a carry word.
module ozp_mul64_tree #(
    parameter PROD_W = 128  // 64 keeps only the low half
) (
    input  wire [      63:0] a,
    input  wire [      63:0] b,
    output wire [PROD_W-1:0] sum,   // sum + carry equals the product of the operands,
    output wire [PROD_W-1:0] carry  // modulo 2^PROD_W
);

  localparam WORD_W = 64;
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
  localparam HIGH = PROD_W > WORD_W;

  // Every vector of the tree is kept as a low and a high 64-bit word, and
  // the high words exist only for the full product. Shifts across the word
  // boundary are written out so that the simulator works on native words.

  // PARTIAL PRODUCTS
  // Row k is a shifted left by k where bit k of b is set
  wire [ROWS*WORD_W-1:0] rows_lo;

  genvar k;
  generate
    for (k = 0; k < ROWS; k = k + 1) begin : g_pp
      assign rows_lo[k*WORD_W+:WORD_W] = (a & {WORD_W{b[k]}}) << k;
    end

    if (HIGH) begin : g_pp_high
      wire [ROWS*WORD_W-1:0] rows_hi;
      assign rows_hi[0+:WORD_W] = {WORD_W{1'b0}};
      for (k = 1; k < ROWS; k = k + 1) begin : g_row
        assign rows_hi[k*WORD_W+:WORD_W] = (a & {WORD_W{b[k]}}) >> (WORD_W - k);
      end
    end
  endgenerate

  // CARRY-SAVE TREE
  // Every vector is a part of a product below 2^PROD_W, so the carries
  // shifted out of the top bit are always zero.
  genvar l;
  genvar g;
  generate
    for (l = 0; l < LEVELS; l = l + 1) begin : g_level
      localparam IN_ROWS = rows_after(ROWS, l);
      localparam GROUPS = IN_ROWS / 3;
      localparam OUT_ROWS = rows_after(ROWS, l + 1);
      wire [ IN_ROWS*WORD_W-1:0] in_lo;
      wire [OUT_ROWS*WORD_W-1:0] out_lo;

      if (l == 0) begin : g_first
        assign in_lo = rows_lo[IN_ROWS*WORD_W-1:0];
      end else begin : g_next
        assign in_lo = g_level[l-1].out_lo;
      end

      for (g = 0; g < GROUPS; g = g + 1) begin : g_add
        wire [WORD_W-1:0] x = in_lo[(3*g)*WORD_W+:WORD_W];
        wire [WORD_W-1:0] y = in_lo[(3*g+1)*WORD_W+:WORD_W];
        wire [WORD_W-1:0] z = in_lo[(3*g+2)*WORD_W+:WORD_W];
        wire [WORD_W-1:0] majority = (x & y) | (x & z) | (y & z);
        assign out_lo[(2*g)*WORD_W+:WORD_W]   = x ^ y ^ z;
        assign out_lo[(2*g+1)*WORD_W+:WORD_W] = majority << 1;
      end

      if (IN_ROWS > 3 * GROUPS) begin : g_pass
        assign out_lo[(2*GROUPS)*WORD_W+:(IN_ROWS-3*GROUPS)*WORD_W] =
            in_lo[(3*GROUPS)*WORD_W+:(IN_ROWS-3*GROUPS)*WORD_W];
      end

      if (HIGH) begin : g_high
        wire [ IN_ROWS*WORD_W-1:0] in_hi;
        wire [OUT_ROWS*WORD_W-1:0] out_hi;

        if (l == 0) begin : g_first
          assign in_hi = g_pp_high.rows_hi[IN_ROWS*WORD_W-1:0];
        end else begin : g_next
          assign in_hi = g_level[l-1].g_high.out_hi;
        end

        for (g = 0; g < GROUPS; g = g + 1) begin : g_add
          wire [WORD_W-1:0] x = in_hi[(3*g)*WORD_W+:WORD_W];
          wire [WORD_W-1:0] y = in_hi[(3*g+1)*WORD_W+:WORD_W];
          wire [WORD_W-1:0] z = in_hi[(3*g+2)*WORD_W+:WORD_W];
          wire [WORD_W-1:0] majority = (x & y) | (x & z) | (y & z);
          wire carry_in = g_level[l].g_add[g].majority[WORD_W-1];
          assign out_hi[(2*g)*WORD_W+:WORD_W] = x ^ y ^ z;
          assign out_hi[(2*g+1)*WORD_W+:WORD_W] =
              (majority << 1) | {{(WORD_W - 1) {1'b0}}, carry_in};
        end

        if (IN_ROWS > 3 * GROUPS) begin : g_pass
          assign out_hi[(2*GROUPS)*WORD_W+:(IN_ROWS-3*GROUPS)*WORD_W] =
              in_hi[(3*GROUPS)*WORD_W+:(IN_ROWS-3*GROUPS)*WORD_W];
        end
      end
    end
  endgenerate

  // OUTPUTS
  assign sum[0+:WORD_W]   = g_level[LEVELS-1].out_lo[0+:WORD_W];
  assign carry[0+:WORD_W] = g_level[LEVELS-1].out_lo[WORD_W+:WORD_W];

  generate
    if (HIGH) begin : g_full
      assign sum[WORD_W+:WORD_W]   = g_level[LEVELS-1].g_high.out_hi[0+:WORD_W];
      assign carry[WORD_W+:WORD_W] = g_level[LEVELS-1].g_high.out_hi[WORD_W+:WORD_W];
    end
  endgenerate

endmodule
