module m30_miter #(
    parameter N  = 4,
    parameter NW = 2
) (
    input wire         clk,
    input wire         rst_n,
    input wire [N-1:0] req,
    input wire         advance
);

  reg first_reg = 1'b1;

  wire [ N-1:0] gold_grant;
  wire [NW-1:0] gold_grant_id;
  wire [ N-1:0] gate_grant;
  wire [NW-1:0] gate_grant_id;

  always @(posedge clk) begin
    first_reg <= 1'b0;
  end

  always @(*) begin
    if (first_reg) begin
      assume (!rst_n);
    end
  end

  ozp_rr_arb #(
      .N (N),
      .NW(NW)
  ) u_gold (
      .clk     (clk),
      .rst_n   (rst_n),
      .req     (req),
      .advance (advance),
      .grant   (gold_grant),
      .grant_id(gold_grant_id)
  );

  ozp_rr_arb_mutant #(
      .N (N),
      .NW(NW)
  ) u_gate (
      .clk     (clk),
      .rst_n   (rst_n),
      .req     (req),
      .advance (advance),
      .grant   (gate_grant),
      .grant_id(gate_grant_id)
  );

  // OUTPUTS AFTER THE FIRST RESET
  always @(*) begin
    if (!first_reg) begin
      assert (gold_grant == gate_grant);
      assert (gold_grant_id == gate_grant_id);
    end
  end

endmodule
