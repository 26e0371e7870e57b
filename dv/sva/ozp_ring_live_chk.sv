// Bound checker that every descriptor fetched by ozp_ring_mgr ends in one completion record.
`include "ozp_defs.vh"

module ozp_ring_live_chk (
    input logic                                 clk,
    input logic                                 rst_n,
    input logic                                 desc_req_valid,
    input logic                                 desc_req_ready,
    input logic                                 desc_rsp_valid,
    input logic                                 job_valid,
    input logic                                 job_ready,
    input logic [               `OZP_CTX_W-1:0] job_ctx,
    input logic                                 done_valid,
    input logic                                 done_ready,
    input logic [               `OZP_CTX_W-1:0] done_ctx,
    input logic                                 cpl_req_valid,
    input logic                                 cpl_req_ready,
    input logic                                 cpl_rsp_valid,
    input logic [            `OZP_NUM_RING-1:0] ring_reset,
    input logic [            `OZP_NUM_RING-1:0] ring_busy,
    input logic [            `OZP_NUM_RING-1:0] ring_reset_done,
    input logic [            `OZP_NUM_RING-1:0] ring_halted,
    input logic [               `OZP_RING_W-1:0] fetch_ring,  // ring of the fetch engine
    input logic [               `OZP_RING_W-1:0] cpl_ring      // ring of the completion engine
);

  localparam NR = `OZP_NUM_RING;
  localparam NC = `OZP_NUM_CTX;
  localparam RW = `OZP_RING_W;

  // The manager alone holds a fetched descriptor for at most 7 cycles of its
  // own (the job hand-off, the done stage and its own record up to the AW
  // request) plus 5 for each record of another ring ahead of it. The
  // completion engine serves rings by round robin, so at most NR - 1 are.
  localparam HOLD_LIMIT = 7 + 5 * (NR - 1);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  wire desc_take = desc_req_valid && desc_req_ready;
  wire cpl_take = cpl_req_valid && cpl_req_ready;
  wire job_take = job_valid && job_ready;

  // ENVIRONMENT WAITS
  logic          desc_out_reg;
  logic          cpl_out_reg;
  logic [NC-1:0] running_reg;
  logic [RW-1:0] job_ring_reg[NC];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      desc_out_reg <= 1'b0;
      cpl_out_reg  <= 1'b0;
      running_reg  <= '0;
    end else begin
      if (desc_take) desc_out_reg <= 1'b1;
      else if (desc_rsp_valid) desc_out_reg <= 1'b0;
      if (cpl_take) cpl_out_reg <= 1'b1;
      else if (cpl_rsp_valid) cpl_out_reg <= 1'b0;
      if (job_take) begin
        running_reg[job_ctx]  <= 1'b1;
        job_ring_reg[job_ctx] <= fetch_ring;
      end
      if (done_valid && done_ready) running_reg[done_ctx] <= 1'b0;
    end
  end

  genvar r;
  for (r = 0; r < NR; r++) begin : g_ring
    logic       on_job;
    logic       waiting;
    logic       open_reg;
    logic       reset_seen_reg;
    logic       dropped_reg;
    logic [7:0] age_reg;
    wire        fetched = desc_take && (fetch_ring == r);
    wire        recorded = cpl_take && (cpl_ring == r);

    always_comb begin
      on_job = 1'b0;
      for (int c = 0; c < NC; c++) begin
        if (running_reg[c] && (job_ring_reg[c] == r)) on_job = 1'b1;
      end
    end

    // A completion write of another ring holds this one too, because the
    // engine writes one record at a time.
    assign waiting = (desc_out_reg && (fetch_ring == r)) || (job_valid && !job_ready && (fetch_ring == r)) ||
                     on_job || (cpl_req_valid && !cpl_req_ready) || cpl_out_reg;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        open_reg       <= 1'b0;
        reset_seen_reg <= 1'b0;
        dropped_reg    <= 1'b0;
        age_reg        <= '0;
      end else begin
        if (ring_reset[r]) reset_seen_reg <= 1'b1;
        else if (!ring_busy[r]) reset_seen_reg <= 1'b0;

        if (fetched) begin
          open_reg    <= 1'b1;
          dropped_reg <= reset_seen_reg || ring_reset[r];
          age_reg     <= '0;
        end else begin
          if (recorded || ring_reset_done[r] || ring_halted[r]) open_reg <= 1'b0;
          if (ring_reset[r]) dropped_reg <= 1'b1;
          if (open_reg && !dropped_reg && !waiting && !(&age_reg)) age_reg <= age_reg + 1'b1;
        end
      end
    end

    a_one_per_ring: assert property (fetched |-> !open_reg);
    a_record_once: assert property (recorded |-> open_reg);
    a_drop_after_reset: assert property (ring_reset_done[r] && open_reg |-> dropped_reg);
    a_hold_bound: assert property (open_reg && !dropped_reg |-> age_reg <= HOLD_LIMIT);
  end

endmodule
