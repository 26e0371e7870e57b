// Round-robin arbiter, one grant per cycle, priority moves past each winner.
module ozp_rr_arb #(
    parameter N  = 4,
    parameter NW = 2
) (
    input  wire          clk,
    input  wire          rst_n,
    input  wire [N-1:0]  req,
    input  wire          advance,  // the granted request was taken
    output reg  [N-1:0]  grant,
    output reg  [NW-1:0] grant_id
);

  reg     [N-1:0] above_reg;  // requesters after the last winner
  reg     [N-1:0] ahead       [0:N-1];  // requesters that win over each one
  reg     [N-1:0] below_grant;  // requesters above the granted one
  integer         k;
  integer         j;

  // PRIORITY MASKS
  // The masks depend on above_reg alone, so a request passes one AND-OR level
  // to its grant. Requester j wins over k if it is after the last winner and k
  // is not, or if both are on the same side and j has the lower index.
  always @(*) begin
    for (k = 0; k < N; k = k + 1) begin
      for (j = 0; j < N; j = j + 1) begin
        ahead[k][j] = (j != k) && ((above_reg[j] && !above_reg[k]) ||
            ((above_reg[j] == above_reg[k]) && (j < k)));
      end
    end
  end

  // GRANT
  always @(*) begin
    grant    = {N{1'b0}};
    grant_id = {NW{1'b0}};
    for (k = 0; k < N; k = k + 1) begin
      grant[k] = req[k] && ((req & ahead[k]) == {N{1'b0}});
    end
    for (k = 0; k < N; k = k + 1) begin
      grant_id = grant_id | ({NW{grant[k]}} & k[NW-1:0]);
    end
  end

  // PRIORITY
  always @(*) begin
    below_grant = {N{1'b0}};
    for (k = 1; k < N; k = k + 1) begin
      below_grant[k] = below_grant[k-1] | grant[k-1];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      above_reg <= {N{1'b1}};
    end else if (advance && (req != {N{1'b0}})) begin
      above_reg <= below_grant;
    end
  end

endmodule
