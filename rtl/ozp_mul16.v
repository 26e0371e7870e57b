// Pipelined 16 x 16 multiply tile with a registered product.
module ozp_mul16 (
    input  wire        clk,
    input  wire [15:0] a,
    input  wire [15:0] b,
    output wire [31:0] p
);

  reg [31:0] p_reg;

  always @(posedge clk) begin
    p_reg <= a * b;
  end

  assign p = p_reg;

endmodule
