// Ring-order and exactly-once harness of the ring manager, rings 0 and 1 in use.
`include "ozp_defs.vh"

module ozp_ring_order (
    input wire                                clk,
    input wire                                rst_n,
    input wire                                cfg_enable,
    input wire [           `OZP_NUM_RING-1:0] ring_prio,
    input wire [`OZP_NUM_RING*`OZP_PTR_W-1:0] ring_sq_tail,
    input wire [`OZP_NUM_RING*`OZP_PTR_W-1:0] ring_cq_head,
    input wire [            `OZP_NUM_CTX-1:0] ctx_clean_in,
    input wire                                desc_req_ready,
    input wire                                desc_rsp_valid,
    input wire [             `OZP_DESC_W-1:0] desc_rsp_data,
    input wire                                desc_rsp_err,
    input wire                                desc_issued,
    input wire                                job_ready,
    input wire                                done_valid,
    input wire [              `OZP_CTX_W-1:0] done_ctx,
    input wire [                         7:0] done_status,
    input wire                                done_retried,
    input wire                                cpl_req_ready,
    input wire                                cpl_rsp_valid,
    input wire                                cpl_rsp_err
);

  localparam NR = `OZP_NUM_RING;
  localparam NC = `OZP_NUM_CTX;
  localparam CW = `OZP_CTX_W;
  localparam PW = `OZP_PTR_W;
  localparam LW = `OZP_LOG2_W;
  localparam AW = `OZP_AXI_AW;
  localparam USED = 2;  // rings under proof
  localparam LOG2 = 2;  // four entries per ring
  localparam [PW-1:0] WRAP = (1 << LOG2) - 1;

  // RING SET-UP
  // Ring r has its submission ring at (r + 1) * 64 KB and its completion ring at
  // (r + 1) * 64 KB + 32 KB, so an address names its ring.
  wire [NR*AW-1:0] sq_base;
  wire [NR*AW-1:0] cq_base;
  wire [NR*LW-1:0] log2_all;
  wire [   NR-1:0] ring_enable;

  genvar g;
  generate
    for (g = 0; g < NR; g = g + 1) begin : g_cfg
      assign sq_base[g*AW+:AW]  = (g + 1) << 16;
      assign cq_base[g*AW+:AW]  = ((g + 1) << 16) | 64'h8000;
      assign log2_all[g*LW+:LW] = LOG2;
      assign ring_enable[g]     = (g < USED);
    end
  endgenerate

  wire [      NR*PW-1:0] sq_head;
  wire [      NR*PW-1:0] cq_tail;
  wire [         NR-1:0] busy;
  wire [         NR-1:0] halted;
  wire [         NR-1:0] reset_done;
  wire [         NR-1:0] disable_ring;
  wire [         NR-1:0] ev_comp;
  wire [         NR-1:0] ev_err;
  wire                   rings_idle;
  wire                   ctx_alloc;
  wire [         CW-1:0] ctx_alloc_id;
  wire                   ctx_release;
  wire [         CW-1:0] ctx_release_id;
  wire [         NC-1:0] ctx_abort;
  wire                   desc_req_valid;
  wire [         AW-1:0] desc_req_addr;
  wire                   job_valid;
  wire [         CW-1:0] job_ctx;
  wire [`OZP_DESC_W-1:0] job_desc;
  wire                   done_ready;
  wire                   cpl_req_valid;
  wire [         AW-1:0] cpl_req_addr;
  wire [`OZP_AXI_DW-1:0] cpl_req_data;
  wire [         NC-1:0] ctx_clean;

  ozp_ring_mgr u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .cfg_enable     (cfg_enable),
      .ring_sq_base   (sq_base),
      .ring_cq_base   (cq_base),
      .ring_sq_log2   (log2_all),
      .ring_cq_log2   (log2_all),
      .ring_enable    (ring_enable),
      .ring_prio      (ring_prio),
      .ring_sq_tail   (ring_sq_tail),
      .ring_cq_head   (ring_cq_head),
      .ring_abort     ({NR{1'b0}}),
      .ring_reset     ({NR{1'b0}}),
      .ring_sq_head   (sq_head),
      .ring_cq_tail   (cq_tail),
      .ring_busy      (busy),
      .ring_halted    (halted),
      .ring_reset_done(reset_done),
      .ring_disable   (disable_ring),
      .ev_comp        (ev_comp),
      .ev_err         (ev_err),
      .rings_idle     (rings_idle),
      .ctx_clean      (ctx_clean),
      .ctx_alloc      (ctx_alloc),
      .ctx_alloc_id   (ctx_alloc_id),
      .ctx_release    (ctx_release),
      .ctx_release_id (ctx_release_id),
      .ctx_abort      (ctx_abort),
      .desc_req_valid (desc_req_valid),
      .desc_req_ready (desc_req_ready),
      .desc_req_addr  (desc_req_addr),
      .desc_rsp_valid (desc_rsp_valid),
      .desc_rsp_data  (desc_rsp_data),
      .desc_rsp_err   (desc_rsp_err),
      .desc_issued    (desc_issued),
      .job_valid      (job_valid),
      .job_ready      (job_ready),
      .job_ctx        (job_ctx),
      .job_desc       (job_desc),
      .done_valid     (done_valid),
      .done_ready     (done_ready),
      .done_ctx       (done_ctx),
      .done_status    (done_status),
      .done_retried   (done_retried),
      .cpl_req_valid  (cpl_req_valid),
      .cpl_req_ready  (cpl_req_ready),
      .cpl_req_addr   (cpl_req_addr),
      .cpl_req_data   (cpl_req_data),
      .cpl_rsp_valid  (cpl_rsp_valid),
      .cpl_rsp_err    (cpl_rsp_err)
  );

  // ENVIRONMENT STATE
  reg           init_reg = 1'b1;
  reg  [NC-1:0] owned_reg;  // allocated, not released
  reg  [NC-1:0] running_reg;  // job handed over, done not yet returned
  reg           desc_out_reg;  // descriptor requested, response not yet given
  reg           issued_reg;  // its AR handshake seen
  reg           cpl_out_reg;  // completion requested, response not yet given
  reg           cpl_ok_reg;  // response of the outstanding completion is OKAY

  wire          desc_take = desc_req_valid && desc_req_ready;
  wire          cpl_take = cpl_req_valid && cpl_req_ready;
  wire          desc_ring = desc_req_addr[17];  // ring 0 at 64 KB, ring 1 at 128 KB
  wire          cpl_ring = cpl_req_addr[17];

  assign ctx_clean = ctx_clean_in & ~owned_reg;

  always @(posedge clk) begin
    init_reg <= 1'b0;
    if (!rst_n) begin
      owned_reg    <= {NC{1'b0}};
      running_reg  <= {NC{1'b0}};
      desc_out_reg <= 1'b0;
      issued_reg   <= 1'b0;
      cpl_out_reg  <= 1'b0;
    end else begin
      if (ctx_alloc) owned_reg[ctx_alloc_id] <= 1'b1;
      if (ctx_release) owned_reg[ctx_release_id] <= 1'b0;
      if (job_valid && job_ready) running_reg[job_ctx] <= 1'b1;
      if (done_valid && done_ready) running_reg[done_ctx] <= 1'b0;
      if (desc_take) desc_out_reg <= 1'b1;
      else if (desc_rsp_valid) desc_out_reg <= 1'b0;
      if (desc_take || desc_rsp_valid) issued_reg <= 1'b0;
      else if (desc_issued) issued_reg <= 1'b1;
      if (cpl_take) cpl_out_reg <= 1'b1;
      else if (cpl_rsp_valid) cpl_out_reg <= 1'b0;
    end
  end

  // Software moves SQ_TAIL and CQ_HEAD forward by at most one entry a cycle,
  // keeps at most three entries pending and reads only written completions.
  reg [NR*PW-1:0] sq_tail_reg;
  reg [NR*PW-1:0] cq_head_reg;

  always @(posedge clk) begin
    sq_tail_reg <= ring_sq_tail;
    cq_head_reg <= ring_cq_head;
  end

  integer q;

  always @(*) begin
    for (q = 0; q < NR; q = q + 1) begin
      if (q >= USED || init_reg || !rst_n) begin
        assume (ring_sq_tail[q*PW+:PW] == 0);
        assume (ring_cq_head[q*PW+:PW] == 0);
      end else begin
        assume ((ring_sq_tail[q*PW+:PW] == sq_tail_reg[q*PW+:PW]) ||
                ((ring_sq_tail[q*PW+:PW] == ((sq_tail_reg[q*PW+:PW] + 1'b1) & WRAP)) &&
                 (ring_sq_tail[q*PW+:PW] != sq_head[q*PW+:PW])));
        assume ((ring_cq_head[q*PW+:PW] == cq_head_reg[q*PW+:PW]) ||
                ((ring_cq_head[q*PW+:PW] == ((cq_head_reg[q*PW+:PW] + 1'b1) & WRAP)) &&
                 (cq_head_reg[q*PW+:PW] != cq_tail[q*PW+:PW])));
      end
    end
  end

  always @(*) begin
    assume (rst_n == !init_reg);
    assume (!desc_rsp_valid || (desc_out_reg && issued_reg));
    assume (!desc_issued || (desc_out_reg && !issued_reg));
    assume (!cpl_rsp_valid || cpl_out_reg);
    assume (!done_valid || running_reg[done_ctx]);
    // Completions in these harness rings never fail, so no ring halts.
    assume (!cpl_rsp_err);
  end

  // SCOREBOARD
  // Per ring: jobs fetched and not completed, and the index the next completion must carry.
  reg     [   1:0] open_reg                                [0:USED-1];
  reg     [PW-1:0] fetch_idx_reg                           [0:USED-1];
  reg     [PW-1:0] next_cpl_reg                            [0:USED-1];
  reg     [PW-1:0] cpl_idx_reg;
  reg              cpl_ring_reg;
  integer          r;

  wire    [PW-1:0] fetch_idx = desc_req_addr[7+:PW] & WRAP;
  wire    [PW-1:0] cpl_index = cpl_req_data[32+:PW];

  always @(posedge clk) begin
    if (!rst_n) begin
      for (r = 0; r < USED; r = r + 1) begin
        open_reg[r]      <= 2'd0;
        fetch_idx_reg[r] <= {PW{1'b0}};
        next_cpl_reg[r]  <= {PW{1'b0}};
      end
      cpl_idx_reg  <= {PW{1'b0}};
      cpl_ring_reg <= 1'b0;
    end else begin
      for (r = 0; r < USED; r = r + 1) begin
        if (desc_take && (desc_ring == r) && !(cpl_rsp_valid && (cpl_ring_reg == r))) begin
          open_reg[r] <= open_reg[r] + 2'd1;
        end else if (!(desc_take && (desc_ring == r)) && cpl_rsp_valid && (cpl_ring_reg == r)) begin
          open_reg[r] <= open_reg[r] - 2'd1;
        end
        if (desc_take && (desc_ring == r)) fetch_idx_reg[r] <= fetch_idx;
        if (cpl_rsp_valid && (cpl_ring_reg == r)) next_cpl_reg[r] <= (cpl_idx_reg + 1'b1) & WRAP;
      end
      if (cpl_take) begin
        cpl_idx_reg  <= cpl_index;
        cpl_ring_reg <= cpl_ring;
      end
    end
  end

  // PROPERTIES
  always @(*) begin
    if (!init_reg && rst_n) begin
      assert (!desc_req_valid || ((desc_req_addr[AW-1:18] == 0) && (desc_req_addr[17] != desc_req_addr[16])));
      assert (!cpl_req_valid || ((cpl_req_addr[AW-1:18] == 0) && (cpl_req_addr[17] != cpl_req_addr[16]) && cpl_req_addr[15]));
      for (r = 0; r < USED; r = r + 1) begin
        // One job per ring, fetched before it completes, completed once
        assert (open_reg[r] <= 2'd1);
        assert (!(desc_take && (desc_ring == r)) || (open_reg[r] == 2'd0));
        if (cpl_req_valid && (cpl_ring == r)) begin
          assert (open_reg[r] == 2'd1);
          // Completions in submission order, and for the descriptor fetched
          assert (cpl_index == next_cpl_reg[r]);
          assert (cpl_index == fetch_idx_reg[r]);
        end
        // Submission ring fetched in order
        if (desc_take && (desc_ring == r)) begin
          assert (fetch_idx == next_cpl_reg[r]);
        end
      end
    end
  end

endmodule
