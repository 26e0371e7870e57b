// ALU working buffer with its write register, written range and wipe.
`include "ozp_defs.vh"

module ozp_alu_buffer (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire                   wipe,        // ZERO state
    input  wire                   accept,
    input  wire                   abort,
    output wire                   wipe_done,
    // operation writes and reads
    input  wire                   wr_en,
    input  wire [            7:0] wr_addr,
    input  wire [`OZP_WORD_W-1:0] wr_data,
    input  wire                   rd_en,
    input  wire [            7:0] rd_addr,
    output wire [`OZP_WORD_W-1:0] rd_data
);

  localparam WW = `OZP_WORD_W;
  localparam BUF_DEPTH = `OZP_PLAIN_WORDS;
  localparam BUF_AW = 8;
  localparam [BUF_AW-1:0] BUF_LAST = BUF_DEPTH - 1;
  localparam [BUF_AW-1:0] BUF_DONE = BUF_DEPTH;

  reg                 buf_wr_en;
  reg  [  BUF_AW-1:0] buf_wr_addr;
  reg  [      WW-1:0] buf_wr_data;
  reg                 buf_wr_en_reg;
  reg  [  BUF_AW-1:0] buf_wr_addr_reg;
  reg  [      WW-1:0] buf_wr_data_reg;

  reg  [  BUF_AW-1:0] zero_reg;
  reg                 dirty_reg;  // a buffer word may be nonzero
  reg  [  BUF_AW-1:0] dirty_top_reg;  // highest word written since the request
  reg                 dirty_copy_reg;  // second copies of the wipe state
  reg  [  BUF_AW-1:0] dirty_top_copy_reg;
  reg  [  BUF_AW-1:0] zero_copy_reg;
  wire                wipe_dirty;
  wire [  BUF_AW-1:0] wipe_top;
  wire                wipe_slip;

  // WRITE SELECT
  always @(*) begin
    if (wipe) begin
      buf_wr_en   = wipe_dirty && (zero_reg <= wipe_top) && (zero_reg <= BUF_LAST);
      buf_wr_addr = zero_reg;
      buf_wr_data = {WW{1'b0}};
    end else begin
      buf_wr_en   = wr_en;
      buf_wr_addr = wr_addr;
      buf_wr_data = wr_data;
    end
  end

  // The write port is registered to take the buffer's write fan-out off the
  // paths that produce the data. Every read of a word follows its write by at
  // least two cycles.
  always @(posedge clk) begin
    if (!rst_n) begin
      buf_wr_en_reg   <= 1'b0;
      buf_wr_addr_reg <= {BUF_AW{1'b0}};
      buf_wr_data_reg <= {WW{1'b0}};
    end else begin
      buf_wr_en_reg   <= buf_wr_en;
      buf_wr_addr_reg <= buf_wr_addr;
      buf_wr_data_reg <= buf_wr_data;
    end
  end

  // WRITTEN WORDS
  // The wipe covers words 0 to the highest one written, taken from the
  // address that reaches the RAM. Reset and a stuck operation mark the whole
  // buffer, because the RAM keeps its words through a reset. The range and
  // the wipe counter are kept twice. Copies of the range that disagree wipe
  // the whole buffer, and counters that disagree restart the wipe over the
  // whole buffer, so no single flip leaves a word unwiped.
  assign wipe_dirty = dirty_reg || dirty_copy_reg;
  assign wipe_top = (dirty_top_reg == dirty_top_copy_reg) ? dirty_top_reg : BUF_LAST;
  assign wipe_slip = wipe && (zero_reg != zero_copy_reg);

  // one cycle past the last word written, for the write register
  assign wipe_done = !wipe_slip && (!wipe_dirty || (zero_reg > wipe_top) || (zero_reg == BUF_DONE));

  always @(posedge clk) begin
    if (!rst_n || abort || wipe_slip) begin
      dirty_reg     <= 1'b1;
      dirty_top_reg <= BUF_LAST;
    end else if (accept) begin
      dirty_reg     <= 1'b0;
      dirty_top_reg <= {BUF_AW{1'b0}};
    end else if (buf_wr_en_reg) begin
      dirty_reg <= 1'b1;
      if (!dirty_reg || (buf_wr_addr_reg > dirty_top_reg)) dirty_top_reg <= buf_wr_addr_reg;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || abort || wipe_slip) begin
      dirty_copy_reg     <= 1'b1;
      dirty_top_copy_reg <= BUF_LAST;
    end else if (accept) begin
      dirty_copy_reg     <= 1'b0;
      dirty_top_copy_reg <= {BUF_AW{1'b0}};
    end else if (buf_wr_en_reg) begin
      dirty_copy_reg <= 1'b1;
      if (!dirty_copy_reg || (buf_wr_addr_reg > dirty_top_copy_reg)) begin
        dirty_top_copy_reg <= buf_wr_addr_reg;
      end
    end
  end

  // WIPE COUNTERS
  always @(posedge clk) begin
    if (!rst_n) begin
      zero_reg      <= {BUF_AW{1'b0}};
      zero_copy_reg <= {BUF_AW{1'b0}};
    end else begin
      zero_reg      <= (wipe && !wipe_slip) ? zero_reg + 1'b1 : {BUF_AW{1'b0}};
      zero_copy_reg <= (wipe && !wipe_slip) ? zero_copy_reg + 1'b1 : {BUF_AW{1'b0}};
    end
  end

  // RAM
  ozp_ram_2p #(
      .DEPTH(BUF_DEPTH),
      .WIDTH(WW),
      .AW   (BUF_AW)
  ) u_ram (
      .clk    (clk),
      .wr_en  (buf_wr_en_reg),
      .wr_addr(buf_wr_addr_reg),
      .wr_data(buf_wr_data_reg),
      .rd_en  (rd_en),
      .rd_addr(rd_addr),
      .rd_data(rd_data)
  );

endmodule
