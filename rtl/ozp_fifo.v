// Synchronous FIFO with registered flags, storage in flops.
module ozp_fifo #(
    parameter WIDTH = 8,
    parameter DEPTH = 4,
    parameter AW    = 2
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             clear,
    input  wire             in_valid,
    output wire             in_ready,
    input  wire [WIDTH-1:0] in_data,
    output wire             out_valid,
    input  wire             out_ready,
    output wire [WIDTH-1:0] out_data,
    output wire [AW:0]      count
);

  reg  [WIDTH-1:0] mem_reg[0:DEPTH-1];
  reg  [AW-1:0]    wr_ptr_reg;
  reg  [AW-1:0]    rd_ptr_reg;
  reg  [AW:0]      count_reg;
  wire             push;
  wire             pop;
  wire [AW:0]      count_up;
  wire [AW:0]      count_down;
  integer          i;

  assign in_ready  = (count_reg != DEPTH[AW:0]);
  assign out_valid = (count_reg != {(AW + 1) {1'b0}});
  assign out_data  = mem_reg[rd_ptr_reg];
  assign count     = count_reg;
  assign push      = in_valid & in_ready;
  assign pop       = out_valid & out_ready;

  // Both counts are formed ahead of the handshakes, which only select one.
  assign count_up   = count_reg + 1'b1;
  assign count_down = count_reg - 1'b1;

  // POINTERS
  always @(posedge clk) begin
    if (!rst_n || clear) begin
      wr_ptr_reg <= {AW{1'b0}};
      rd_ptr_reg <= {AW{1'b0}};
      count_reg  <= {(AW + 1) {1'b0}};
    end else begin
      if (push) begin
        wr_ptr_reg <= (wr_ptr_reg == DEPTH[AW-1:0] - 1'b1) ? {AW{1'b0}} : wr_ptr_reg + 1'b1;
      end
      if (pop) begin
        rd_ptr_reg <= (rd_ptr_reg == DEPTH[AW-1:0] - 1'b1) ? {AW{1'b0}} : rd_ptr_reg + 1'b1;
      end
      if (push && !pop) begin
        count_reg <= count_up;
      end else if (pop && !push) begin
        count_reg <= count_down;
      end
    end
  end

  // STORAGE
  // Entries are cleared with the pointers so that no stale payload, which can
  // be key material, survives a clear.
  always @(posedge clk) begin
    if (!rst_n || clear) begin
      for (i = 0; i < DEPTH; i = i + 1) begin
        mem_reg[i] <= {WIDTH{1'b0}};
      end
    end else if (push) begin
      mem_reg[wr_ptr_reg] <= in_data;
    end
  end

endmodule
