// Single-port RAM wrapper over the platform macros, or flops for small arrays.
module ozp_ram_sp #(
    parameter DEPTH = 2048,
    parameter WIDTH = 72,
    parameter AW    = 11
) (
    input  wire             clk,
    input  wire             en,
    input  wire             we,
    input  wire [   AW-1:0] addr,
    input  wire [WIDTH-1:0] wdata,
    output wire [WIDTH-1:0] rdata
);

  localparam FLOP_LIMIT = 4096;  // largest memory left as flops, in bits
  localparam MACRO_DEPTH = 2048;
  localparam MACRO_W = 39;
  localparam PAIR_W = 2 * MACRO_W;

  generate
    if (DEPTH == MACRO_DEPTH && WIDTH <= PAIR_W) begin : gen_macro

      // MACRO PAIR
      wire [PAIR_W-1:0] wdata_pair;
      wire [PAIR_W-1:0] rdata_pair;

      assign wdata_pair[WIDTH-1:0] = wdata;
      if (WIDTH < PAIR_W) begin : gen_pad
        wire [PAIR_W-WIDTH-1:0] rdata_unused;

        assign wdata_pair[PAIR_W-1:WIDTH] = {(PAIR_W - WIDTH) {1'b0}};
        assign rdata_unused = rdata_pair[PAIR_W-1:WIDTH];
      end

      fakeram7_2048x39 u_macro_lo (
          .rd_out (rdata_pair[MACRO_W-1:0]),
          .addr_in(addr),
          .we_in  (we),
          .wd_in  (wdata_pair[MACRO_W-1:0]),
          .clk    (clk),
          .ce_in  (en)
      );

      fakeram7_2048x39 u_macro_hi (
          .rd_out (rdata_pair[PAIR_W-1:MACRO_W]),
          .addr_in(addr),
          .we_in  (we),
          .wd_in  (wdata_pair[PAIR_W-1:MACRO_W]),
          .clk    (clk),
          .ce_in  (en)
      );

      assign rdata = rdata_pair[WIDTH-1:0];

    end else begin : gen_flop

      // SIZE LIMIT
      // Every other shape is built from flops, and the layout flow refuses a
      // flop memory above 4,096 bits. Such a shape stops elaboration in every
      // tool, the undefined module in those that treat $fatal as a warning.
      if (DEPTH * WIDTH > FLOP_LIMIT) begin : gen_too_large
        $fatal(
            1,
            "ozp_ram_sp: %0d x %0d is above the flop limit and has no macro mapping",
            DEPTH,
            WIDTH
        );
        ozp_ram_sp_flop_limit_exceeded u_flop_limit ();
      end

      // FLOP ARRAY
      reg [WIDTH-1:0] mem_reg[0:DEPTH-1];
      reg [WIDTH-1:0] rdata_reg;

      always @(posedge clk) begin
        if (en) begin
          if (we) begin
            mem_reg[addr] <= wdata;
          end else begin
            rdata_reg <= mem_reg[addr];
          end
        end
      end

      assign rdata = rdata_reg;

    end
  endgenerate

endmodule
