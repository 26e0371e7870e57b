// Two-port RAM wrapper with one write port and one registered read port.
module ozp_ram_2p #(
    parameter DEPTH = 128,
    parameter WIDTH = 64,
    parameter AW    = 7
) (
    input  wire             clk,
    input  wire             wr_en,
    input  wire [   AW-1:0] wr_addr,
    input  wire [WIDTH-1:0] wr_data,
    input  wire             rd_en,
    input  wire [   AW-1:0] rd_addr,
    output wire [WIDTH-1:0] rd_data
);

  // Read data is valid in the cycle after rd_en and holds until the next
  // read. A read of the word written in the same cycle returns the old word.

  localparam FLOP_LIMIT = 4096;  // largest memory left as flops, in bits
  localparam MACRO_DEPTH = 128;
  localparam MACRO_WIDTH = 64;
  localparam MACRO_AW = 7;
  localparam MIN_MACRO_WIDTH = MACRO_WIDTH / 2;
  localparam ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam TILE_W = COLS * MACRO_WIDTH;

  generate
    if (DEPTH * WIDTH > FLOP_LIMIT && WIDTH >= MIN_MACRO_WIDTH) begin : gen_macro

      // ADDRESS SPLIT
      wire [MACRO_AW-1:0] macro_wr_addr;
      wire [MACRO_AW-1:0] macro_rd_addr;
      wire [   ROW_W-1:0] wr_row;
      wire [   ROW_W-1:0] rd_row;

      if (ROWS > 1) begin : gen_rows
        assign macro_wr_addr = wr_addr[MACRO_AW-1:0];
        assign macro_rd_addr = rd_addr[MACRO_AW-1:0];
        assign wr_row        = wr_addr[MACRO_AW+:ROW_W];
        assign rd_row        = rd_addr[MACRO_AW+:ROW_W];
        if (AW > MACRO_AW + ROW_W) begin : gen_high
          // Bits above the last row are never set, by the range assertion.
          wire [AW-MACRO_AW-ROW_W-1:0] wr_high_unused;
          wire [AW-MACRO_AW-ROW_W-1:0] rd_high_unused;

          assign wr_high_unused = wr_addr[AW-1:MACRO_AW+ROW_W];
          assign rd_high_unused = rd_addr[AW-1:MACRO_AW+ROW_W];
        end
      end else if (AW >= MACRO_AW) begin : gen_one_row
        assign macro_wr_addr = wr_addr[MACRO_AW-1:0];
        assign macro_rd_addr = rd_addr[MACRO_AW-1:0];
        assign wr_row        = 1'b0;
        assign rd_row        = 1'b0;
        if (AW > MACRO_AW) begin : gen_high
          wire [AW-MACRO_AW-1:0] wr_high_unused;
          wire [AW-MACRO_AW-1:0] rd_high_unused;

          assign wr_high_unused = wr_addr[AW-1:MACRO_AW];
          assign rd_high_unused = rd_addr[AW-1:MACRO_AW];
        end
      end else begin : gen_short
        assign macro_wr_addr = {{(MACRO_AW - AW) {1'b0}}, wr_addr};
        assign macro_rd_addr = {{(MACRO_AW - AW) {1'b0}}, rd_addr};
        assign wr_row        = 1'b0;
        assign rd_row        = 1'b0;
      end

      // WRITE DATA
      wire [TILE_W-1:0] tile_wr_data;

      if (TILE_W > WIDTH) begin : gen_pad
        assign tile_wr_data = {{(TILE_W - WIDTH) {1'b0}}, wr_data};
      end else begin : gen_full
        assign tile_wr_data = wr_data;
      end

      // MACRO TILES
      // Rows split the depth and columns the width. Every macro of a row
      // shares its enables, and the read row is kept for the output select.
      wire [ROWS*TILE_W-1:0] row_rd_data;

      genvar row;
      genvar col;
      for (row = 0; row < ROWS; row = row + 1) begin : gen_row
        localparam [ROW_W-1:0] ROW_INDEX = row;
        wire row_wr_en = wr_en && (wr_row == ROW_INDEX);
        wire row_rd_en = rd_en && (rd_row == ROW_INDEX);

        for (col = 0; col < COLS; col = col + 1) begin : gen_col
          fakeregfile_128x64 u_macro (
              .rclk     (clk),
              .ren_in   (row_rd_en),
              .raddr_in (macro_rd_addr),
              .rdata_out(row_rd_data[row*TILE_W+col*MACRO_WIDTH+:MACRO_WIDTH]),
              .wclk     (clk),
              .wen_in   (row_wr_en),
              .waddr_in (macro_wr_addr),
              .wdata_in (tile_wr_data[col*MACRO_WIDTH+:MACRO_WIDTH]),
              .wmask_in ({MACRO_WIDTH{1'b1}})
          );
        end
      end

      // READ SELECT
      wire [TILE_W-1:0] tile_rd_data;

      if (ROWS > 1) begin : gen_select
        reg [ROW_W-1:0] rd_row_reg;

        always @(posedge clk) begin
          if (rd_en) begin
            rd_row_reg <= rd_row;
          end
        end

        assign tile_rd_data = row_rd_data[rd_row_reg*TILE_W+:TILE_W];
      end else begin : gen_direct
        assign tile_rd_data = row_rd_data;
      end

      assign rd_data = tile_rd_data[WIDTH-1:0];
      if (TILE_W > WIDTH) begin : gen_rd_pad
        wire [TILE_W-WIDTH-1:0] rd_pad_unused;

        assign rd_pad_unused = tile_rd_data[TILE_W-1:WIDTH];
      end

    end else begin : gen_flop

      // SIZE LIMIT
      // The layout flow refuses a flop memory above 4,096 bits, and a shape
      // narrower than half a macro has no macro mapping here. Both stop
      // elaboration in every tool, the undefined module in those that treat
      // $fatal as a warning.
      if (DEPTH * WIDTH > FLOP_LIMIT) begin : gen_too_large
        $fatal(
            1,
            "ozp_ram_2p: %0d x %0d is above the flop limit and narrower than a macro half",
            DEPTH,
            WIDTH
        );
        ozp_ram_2p_flop_limit_exceeded u_flop_limit ();
      end

      // FLOP ARRAY
      reg [WIDTH-1:0] mem_reg[0:DEPTH-1];
      reg [WIDTH-1:0] rd_data_reg;

      always @(posedge clk) begin
        if (wr_en) begin
          mem_reg[wr_addr] <= wr_data;
        end
      end

      always @(posedge clk) begin
        if (rd_en) begin
          rd_data_reg <= mem_reg[rd_addr];
        end
      end

      assign rd_data = rd_data_reg;

    end
  endgenerate

endmodule
