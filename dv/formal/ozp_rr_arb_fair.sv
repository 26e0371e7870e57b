// Fairness harness of the round-robin arbiter: a held request is granted within N grants.
module ozp_rr_arb_fair #(
    parameter N  = 4,
    parameter NW = 2
) (
    input wire         clk,
    input wire [N-1:0] req,
    input wire         advance,
    input wire         rst_n
);

  localparam CW = NW + 1;

  wire    [ N-1:0] grant;
  wire    [NW-1:0] grant_id;
  reg              init_reg = 1'b1;
  reg     [ N-1:0] req_prev_reg;
  reg     [ N-1:0] grant_prev_reg;
  reg              advance_prev_reg;
  reg     [CW-1:0] wait_reg         [0:N-1];
  integer          i;

  ozp_rr_arb #(
      .N (N),
      .NW(NW)
  ) u_dut (
      .clk     (clk),
      .rst_n   (rst_n),
      .req     (req),
      .advance (advance),
      .grant   (grant),
      .grant_id(grant_id)
  );

  // ENVIRONMENT
  // Reset in the first cycle only, and a request stays up until it is taken.
  always @(posedge clk) begin
    init_reg         <= 1'b0;
    req_prev_reg     <= req;
    grant_prev_reg   <= grant;
    advance_prev_reg <= advance;
  end

  always @(*) begin
    assume (rst_n == !init_reg);
    if (!init_reg) begin
      for (i = 0; i < N; i = i + 1) begin
        if (req_prev_reg[i] && !(grant_prev_reg[i] && advance_prev_reg)) begin
          assume (req[i]);
        end
      end
    end
  end

  // WAIT COUNTERS
  // Grants taken by others while request i waits.
  always @(posedge clk) begin
    for (i = 0; i < N; i = i + 1) begin
      if (!rst_n || !req[i] || (grant[i] && advance)) begin
        wait_reg[i] <= {CW{1'b0}};
      end else if (advance) begin
        wait_reg[i] <= wait_reg[i] + 1'b1;
      end
    end
  end

  // PROPERTIES
  always @(*) begin
    if (!init_reg) begin
      assert ((grant == {N{1'b0}}) == (req == {N{1'b0}}));
      assert ((grant & (grant - 1'b1)) == {N{1'b0}});
      assert ((grant & ~req) == {N{1'b0}});
      for (i = 0; i < N; i = i + 1) begin
        assert (wait_reg[i] < N);
      end
    end
  end

endmodule
