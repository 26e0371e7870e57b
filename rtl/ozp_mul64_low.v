// 64 x 64 multiplier keeping the low 64 bits of the product, registered once in carry-save form.
module ozp_mul64_low (
    input  wire        clk,
    input  wire [63:0] a,
    input  wire [63:0] b,
    output wire [63:0] sum,   // sum + carry equals the product of the operands
    output wire [63:0] carry  // presented one cycle earlier, modulo 2^64
);

  wire [63:0] tree_sum;
  wire [63:0] tree_carry;

  reg  [63:0] sum_lo_reg;
  reg  [63:0] carry_lo_reg;

  ozp_mul64_tree #(
      .PROD_W(64)
  ) u_tree (
      .a    (a),
      .b    (b),
      .sum  (tree_sum),
      .carry(tree_carry)
  );

  always @(posedge clk) begin
    sum_lo_reg   <= tree_sum;
    carry_lo_reg <= tree_carry;
  end

  assign sum   = sum_lo_reg;
  assign carry = carry_lo_reg;

endmodule
