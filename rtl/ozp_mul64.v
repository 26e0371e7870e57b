// 64 x 64 multiplier with the full 128-bit product, registered once in carry-save form.
module ozp_mul64 (
    input  wire         clk,
    input  wire [ 63:0] a,
    input  wire [ 63:0] b,
    output wire [127:0] sum,   // sum + carry equals the product of the operands
    output wire [127:0] carry  // presented one cycle earlier
);

  wire [127:0] tree_sum;
  wire [127:0] tree_carry;

  reg  [ 63:0] sum_lo_reg;
  reg  [ 63:0] carry_lo_reg;
  reg  [ 63:0] sum_hi_reg;
  reg  [ 63:0] carry_hi_reg;

  ozp_mul64_tree #(
      .PROD_W(128)
  ) u_tree (
      .a    (a),
      .b    (b),
      .sum  (tree_sum),
      .carry(tree_carry)
  );

  always @(posedge clk) begin
    sum_lo_reg   <= tree_sum[63:0];
    carry_lo_reg <= tree_carry[63:0];
    sum_hi_reg   <= tree_sum[127:64];
    carry_hi_reg <= tree_carry[127:64];
  end

  assign sum   = {sum_hi_reg, sum_lo_reg};
  assign carry = {carry_hi_reg, carry_lo_reg};

endmodule
