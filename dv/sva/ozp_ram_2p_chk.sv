// Two-port RAM wrapper read data against a shadow copy, bound into every ozp_ram_2p.
module ozp_ram_2p_chk #(
    parameter DEPTH = 128,
    parameter WIDTH = 64,
    parameter AW    = 7
) (
    input logic             clk,
    input logic             wr_en,
    input logic [   AW-1:0] wr_addr,
    input logic [WIDTH-1:0] wr_data,
    input logic             rd_en,
    input logic [   AW-1:0] rd_addr,
    input logic [WIDTH-1:0] rd_data
);

  // SHADOW COPY
  logic [WIDTH-1:0] shadow         [0:DEPTH-1];
  logic [DEPTH-1:0] written;
  logic [WIDTH-1:0] expected;
  logic             expected_known;
  logic             armed;

  initial begin
    written        = '0;
    expected_known = 1'b0;
    armed          = 1'b0;
  end

  // Reads sample the shadow before this cycle's write lands, so a read of
  // the word being written expects the old word. The expectation holds
  // between reads, as the read data must.
  always @(posedge clk) begin
    armed <= 1'b1;
    if (rd_en) begin
      expected_known <= (32'(rd_addr) < DEPTH) && written[rd_addr];
      expected       <= shadow[rd_addr];
    end
    if (wr_en && (32'(wr_addr) < DEPTH)) begin
      shadow[wr_addr]  <= wr_data;
      written[wr_addr] <= 1'b1;
    end
  end

  // READ DATA
  a_read_data :
  assert property (@(posedge clk) expected_known |-> rd_data == expected)
  else $error("ozp_ram_2p %0d x %0d: read data differs from the last word written", DEPTH, WIDTH);

  // ADDRESS RANGE
  // The users' enables come from control that is reset synchronously, so the
  // first edge is skipped.
  a_write_range :
  assert property (@(posedge clk) disable iff (!armed) wr_en |-> 32'(wr_addr) < DEPTH)
  else $error("ozp_ram_2p %0d x %0d: write address %0d out of range", DEPTH, WIDTH, wr_addr);

  a_read_range :
  assert property (@(posedge clk) disable iff (!armed) rd_en |-> 32'(rd_addr) < DEPTH)
  else $error("ozp_ram_2p %0d x %0d: read address %0d out of range", DEPTH, WIDTH, rd_addr);

  // READ DURING WRITE
  c_same_word :
  cover property (@(posedge clk) rd_en && wr_en && rd_addr == wr_addr);

endmodule
