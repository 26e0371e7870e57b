// Bound checker for the DMA's watchdog pause and its quiet limit.
`include "ozp_defs.vh"

module ozp_dma_pause_chk (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    m_axi_arvalid,
    input logic                    m_axi_arready,
    input logic                    m_axi_rvalid,
    input logic                    m_axi_rready,
    input logic                    m_axi_awvalid,
    input logic                    m_axi_awready,
    input logic                    m_axi_wvalid,
    input logic                    m_axi_wready,
    input logic                    m_axi_bvalid,
    input logic                    m_axi_bready,
    input logic [            31:0] wd_allow,
    input logic [`OZP_NUM_CTX-1:0] ld_other,
    input logic [`OZP_NUM_CTX-1:0] st_other,
    input logic                    desc_busy,      // descriptor read in the DMA
    input logic                    oldest_valid,   // the DMA holds a load
    input logic [  `OZP_CTX_W-1:0] oldest_ctx,     // context of the oldest load
    input logic                    cpl_busy,       // completion write in the DMA
    input logic                    store_busy,     // store in progress
    input logic [  `OZP_CTX_W-1:0] store_ctx       // context of the store in progress
);

  localparam int NC = `OZP_NUM_CTX;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // ADDRESS CHANNELS HELD AT THE LAST EDGE
  logic ar_held_reg;
  logic aw_held_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ar_held_reg <= 1'b0;
      aw_held_reg <= 1'b0;
    end else begin
      ar_held_reg <= m_axi_arvalid && !m_axi_arready;
      aw_held_reg <= m_axi_awvalid && !m_axi_awready;
    end
  end

  // BUS PROGRESS PER SIDE
  wire ar_new = m_axi_arvalid && !ar_held_reg;
  wire aw_new = m_axi_awvalid && !aw_held_reg;
  wire read_moved = ar_new || (m_axi_arvalid && m_axi_arready) || (m_axi_rvalid && m_axi_rready);
  wire write_moved = aw_new || (m_axi_awvalid && m_axi_awready) || (m_axi_wvalid && m_axi_wready) ||
      (m_axi_bvalid && m_axi_bready);
  wire read_held = desc_busy || oldest_valid;
  wire write_held = cpl_busy || store_busy;

  // QUIET LIMIT
  // WD_ALLOW or OZP_QUIET_MIN, whichever is more, from the cycle after a write
  logic [31:0] limit_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) limit_reg <= `OZP_QUIET_MIN;
    else limit_reg <= (wd_allow > `OZP_QUIET_MIN) ? wd_allow : `OZP_QUIET_MIN;
  end

  // QUIET CYCLES
  // Cycles since the side last moved, counting only a run of cycles in which
  // it held a transfer. The value in a cycle covers the cycles before it, so a
  // handshake raises the pause from the next cycle on.
  logic [31:0] read_quiet_reg;
  logic [31:0] write_quiet_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_quiet_reg  <= '0;
      write_quiet_reg <= '0;
    end else begin
      if (read_moved || !read_held) read_quiet_reg <= '0;
      else if (read_quiet_reg != '1) read_quiet_reg <= read_quiet_reg + 1'b1;

      if (write_moved || !write_held) write_quiet_reg <= '0;
      else if (write_quiet_reg != '1) write_quiet_reg <= write_quiet_reg + 1'b1;
    end
  end

  // A count of exactly the limit is left free, so either value of the pause
  // passes in that one cycle.
  wire read_over = read_quiet_reg > limit_reg;
  wire write_over = write_quiet_reg > limit_reg;
  wire read_live = read_quiet_reg < limit_reg;
  wire write_live = write_quiet_reg < limit_reg;

  // PAUSE PER CONTEXT
  genvar c;
  for (c = 0; c < NC; c++) begin : g_ctx
    wire load_behind = desc_busy || (oldest_valid && (oldest_ctx != c));
    wire store_behind = cpl_busy || (store_busy && (store_ctx != c));

    a_pause_limit_ld :
    assert property (read_over |-> !ld_other[c])
    else
      $error(
          "ld_other[%0d] high after %0d quiet read cycles, limit %0d",
          c,
          read_quiet_reg,
          limit_reg
      );

    a_pause_limit_st :
    assert property (write_over |-> !st_other[c])
    else
      $error(
          "st_other[%0d] high after %0d quiet write cycles, limit %0d",
          c,
          write_quiet_reg,
          limit_reg
      );

    a_pause_kept_ld :
    assert property (load_behind && read_live |-> ld_other[c])
    else
      $error(
          "ld_other[%0d] low behind another transfer after %0d quiet read cycles", c, read_quiet_reg
      );

    a_pause_kept_st :
    assert property (store_behind && write_live |-> st_other[c])
    else
      $error(
          "st_other[%0d] low behind another transfer after %0d quiet write cycles",
          c,
          write_quiet_reg
      );
  end

endmodule
