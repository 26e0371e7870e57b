// Round-robin merge of per-context requests into one registered valid/ready channel.
module ozp_exp_chan #(
    parameter N     = 4,
    parameter NW    = 2,
    parameter WIDTH = 8
) (
    input  wire               clk,
    input  wire               rst_n,
    input  wire [      N-1:0] req,
    input  wire [N*WIDTH-1:0] req_data,
    output wire [      N-1:0] taken,      // request moved into the output register
    output wire               out_valid,
    input  wire               out_ready,
    output wire [     NW-1:0] out_id,
    output wire [  WIDTH-1:0] out_data
);

  reg              out_valid_reg;
  reg  [   NW-1:0] out_id_reg;
  reg  [WIDTH-1:0] out_data_reg;
  wire [    N-1:0] grant;
  wire [   NW-1:0] grant_id;
  wire             take;

  assign take      = (|req) & (~out_valid_reg | out_ready);
  assign taken     = grant & {N{take}};
  assign out_valid = out_valid_reg;
  assign out_id    = out_id_reg;
  assign out_data  = out_data_reg;

  ozp_rr_arb #(
      .N (N),
      .NW(NW)
  ) u_arb (
      .clk     (clk),
      .rst_n   (rst_n),
      .req     (req),
      .advance (take),
      .grant   (grant),
      .grant_id(grant_id)
  );

  // OUTPUT REGISTER
  always @(posedge clk) begin
    if (!rst_n) begin
      out_valid_reg <= 1'b0;
      out_id_reg    <= {NW{1'b0}};
      out_data_reg  <= {WIDTH{1'b0}};
    end else if (take) begin
      out_valid_reg <= 1'b1;
      out_id_reg    <= grant_id;
      out_data_reg  <= req_data[grant_id*WIDTH+:WIDTH];
    end else if (out_ready) begin
      out_valid_reg <= 1'b0;
    end
  end

endmodule
