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
  reg     [N-1:0] masked;
  reg             found_hi;
  reg             found_lo;
  reg     [N-1:0] grant_hi;
  reg     [N-1:0] grant_lo;
  reg     [NW-1:0] id_hi;
  reg     [NW-1:0] id_lo;
  integer         k;

  // GRANT
  always @(*) begin
    masked   = req & above_reg;
    found_hi = 1'b0;
    found_lo = 1'b0;
    grant_hi = {N{1'b0}};
    grant_lo = {N{1'b0}};
    id_hi    = {NW{1'b0}};
    id_lo    = {NW{1'b0}};
    for (k = 0; k < N; k = k + 1) begin
      if (!found_hi && masked[k]) begin
        found_hi    = 1'b1;
        grant_hi[k] = 1'b1;
        id_hi       = k[NW-1:0];
      end
      if (!found_lo && req[k]) begin
        found_lo    = 1'b1;
        grant_lo[k] = 1'b1;
        id_lo       = k[NW-1:0];
      end
    end
    grant    = found_hi ? grant_hi : grant_lo;
    grant_id = found_hi ? id_hi : id_lo;
  end

  // PRIORITY
  always @(posedge clk) begin
    if (!rst_n) begin
      above_reg <= {N{1'b1}};
    end else if (advance && (req != {N{1'b0}})) begin
      for (k = 0; k < N; k = k + 1) begin
        above_reg[k] <= (k > grant_id);
      end
    end
  end

endmodule
