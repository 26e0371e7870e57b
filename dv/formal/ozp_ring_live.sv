// Fetched-descriptor liveness harness of the ring manager, rings 0 and 1 in use.
`include "ozp_defs.vh"

module ozp_ring_live (
    input wire                                clk,
    input wire                                rst_n,
    input wire                                cfg_enable,
    input wire [           `OZP_NUM_RING-1:0] ring_prio,
    input wire [`OZP_NUM_RING*`OZP_PTR_W-1:0] ring_sq_tail,
    input wire [`OZP_NUM_RING*`OZP_PTR_W-1:0] ring_cq_head,
    input wire [           `OZP_NUM_RING-1:0] ring_abort,
    input wire [           `OZP_NUM_RING-1:0] ring_reset,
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
  localparam RW = `OZP_RING_W;
  localparam USED = 2;  // rings under proof
  localparam LOG2 = 2;  // four entries per ring
  localparam [PW-1:0] WRAP = (1 << LOG2) - 1;
  localparam HOLD_LIMIT = 7 + 5 * (USED - 1);  // own cycles of the manager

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
      .ring_abort     (ring_abort),
      .ring_reset     (ring_reset),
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
  reg  [NC-1:0] job_ring_reg;  // ring of each running job
  reg           desc_out_reg;  // descriptor requested, response not yet given
  reg           issued_reg;  // its AR handshake seen
  reg           desc_ring_reg;  // ring of the last descriptor requested
  reg           cpl_out_reg;  // completion requested, response not yet given

  wire          desc_take = desc_req_valid && desc_req_ready;
  wire          cpl_take = cpl_req_valid && cpl_req_ready;
  wire          job_take = job_valid && job_ready;
  wire          desc_ring = desc_req_addr[17];  // ring 0 at 64 KB, ring 1 at 128 KB
  wire          cpl_ring = cpl_req_addr[17];

  assign ctx_clean = ctx_clean_in & ~owned_reg;

  always @(posedge clk) begin
    init_reg <= 1'b0;
    if (!rst_n) begin
      owned_reg     <= {NC{1'b0}};
      running_reg   <= {NC{1'b0}};
      job_ring_reg  <= {NC{1'b0}};
      desc_out_reg  <= 1'b0;
      issued_reg    <= 1'b0;
      desc_ring_reg <= 1'b0;
      cpl_out_reg   <= 1'b0;
    end else begin
      if (ctx_alloc) owned_reg[ctx_alloc_id] <= 1'b1;
      if (ctx_release) owned_reg[ctx_release_id] <= 1'b0;
      if (job_take) begin
        running_reg[job_ctx]  <= 1'b1;
        job_ring_reg[job_ctx] <= desc_ring_reg;
      end
      if (done_valid && done_ready) running_reg[done_ctx] <= 1'b0;
      if (desc_take) begin
        desc_out_reg  <= 1'b1;
        desc_ring_reg <= desc_ring;
      end else if (desc_rsp_valid) begin
        desc_out_reg <= 1'b0;
      end
      if (desc_take || desc_rsp_valid) issued_reg <= 1'b0;
      else if (desc_issued) issued_reg <= 1'b1;
      if (cpl_take) cpl_out_reg <= 1'b1;
      else if (cpl_rsp_valid) cpl_out_reg <= 1'b0;
    end
  end

  // Rings other than 0 and 1 stay idle. Pointers, commands, priorities and
  // the sequencer's timing are free, so that they cover every software order.
  integer q;

  always @(*) begin
    assume (rst_n == !init_reg);
    for (q = USED; q < NR; q = q + 1) begin
      assume (!ring_abort[q] && !ring_reset[q]);
    end
    assume (!desc_rsp_valid || (desc_out_reg && issued_reg));
    assume (!desc_issued || (desc_out_reg && !issued_reg));
    assume (!cpl_rsp_valid || cpl_out_reg);
    assume (!done_valid || running_reg[done_ctx]);
  end

  // SCOREBOARD
  // Per ring: a descriptor fetched and not yet completed, whether a ring reset
  // may drop its record, and the cycles the manager alone has held it.
  reg  [USED-1:0] open_reg;
  reg  [USED-1:0] reset_seen_reg;
  reg  [USED-1:0] dropped_reg;
  reg  [     4:0] age_reg        [0:USED-1];
  wire [USED-1:0] waiting;
  integer         r;
  integer         k;

  // The manager waits on the outside while a descriptor read, a job handover,
  // a running job or a completion write is outstanding. A completion write of
  // another ring holds every ring, because the engine writes one at a time.
  genvar w;
  generate
    for (w = 0; w < USED; w = w + 1) begin : g_wait
      wire on_job;
      assign on_job = |(running_reg & (w ? job_ring_reg : ~job_ring_reg));
      assign waiting[w] = (desc_out_reg && (desc_ring_reg == w)) ||
                          (job_valid && !job_ready && (desc_ring_reg == w)) || on_job ||
                          (cpl_req_valid && !cpl_req_ready) || cpl_out_reg;
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      open_reg       <= {USED{1'b0}};
      reset_seen_reg <= {USED{1'b0}};
      dropped_reg    <= {USED{1'b0}};
      for (r = 0; r < USED; r = r + 1) begin
        age_reg[r] <= 5'd0;
      end
    end else begin
      for (r = 0; r < USED; r = r + 1) begin
        if (ring_reset[r]) reset_seen_reg[r] <= 1'b1;
        else if (!busy[r]) reset_seen_reg[r] <= 1'b0;

        if (desc_take && (desc_ring == r)) begin
          open_reg[r]    <= 1'b1;
          dropped_reg[r] <= reset_seen_reg[r] || ring_reset[r];
          age_reg[r]     <= 5'd0;
        end else begin
          if ((cpl_take && (cpl_ring == r)) || reset_done[r]) open_reg[r] <= 1'b0;
          if (ring_reset[r]) dropped_reg[r] <= 1'b1;
          if (open_reg[r] && !dropped_reg[r] && !waiting[r] && (age_reg[r] != 5'd31)) age_reg[r] <= age_reg[r] + 5'd1;
        end
      end
    end
  end

  // PROPERTIES
  always @(*) begin
    if (!init_reg && rst_n) begin
      for (k = 0; k < USED; k = k + 1) begin
        // One descriptor per ring, each completed once and only after its fetch
        assert (!(desc_take && (desc_ring == k)) || !open_reg[k]);
        assert (!(cpl_take && (cpl_ring == k)) || open_reg[k]);
        // A record is dropped only after a ring reset
        assert (!(reset_done[k] && open_reg[k]) || dropped_reg[k]);
        // The manager's own hold on a fetched descriptor is bounded
        assert (open_reg[k] && !dropped_reg[k] ? (age_reg[k] <= HOLD_LIMIT) : 1'b1);
      end
    end
  end

  // HELPER INVARIANTS
  // These tie the scoreboard to the manager's state, so that the induction
  // closes. Each cap is the hold limit less the own cycles that the ring can
  // still spend before its record request from that state.
  localparam [2:0] RS_IDLE = 3'd0;
  localparam [2:0] RS_FETCH = 3'd1;
  localparam [2:0] RS_RUN = 3'd2;
  localparam [2:0] RS_CPL = 3'd3;
  localparam [2:0] RS_CLEAR = 3'd4;
  localparam [2:0] FS_IDLE = 3'd0;
  localparam [2:0] FS_ALLOC = 3'd1;
  localparam [2:0] FS_ADDR = 3'd2;
  localparam [2:0] FS_REQ = 3'd3;
  localparam [2:0] FS_WAIT = 3'd4;
  localparam [2:0] FS_JOB = 3'd5;
  localparam [2:0] CS_IDLE = 3'd0;
  localparam [2:0] CS_LOAD = 3'd1;
  localparam [2:0] CS_ADDR = 3'd2;
  localparam [2:0] CS_REQ = 3'd3;
  localparam [2:0] CS_WAIT = 3'd4;
  localparam [2:0] CS_FIN = 3'd5;

  wire [2:0] fetch_state = u_dut.fetch_state_reg;
  wire       fetch_ring = u_dut.fetch_ring_reg[0];
  wire [2:0] cpl_state = u_dut.cpl_state_reg;
  wire       cpl_ring_now = u_dut.cpl_ring_reg[0];
  wire       done_pending = u_dut.done_valid_reg;
  wire [CW-1:0] done_ctx_held = u_dut.done_ctx_reg;
  wire [2:0] state[0:USED-1];
  wire [CW-1:0] ring_ctx[0:USED-1];

  wire [RW-1:0] owner[0:NC-1];

  assign owner[0]    = u_dut.owner_reg[0];
  assign owner[1]    = u_dut.owner_reg[1];
  assign owner[2]    = u_dut.owner_reg[2];
  assign owner[3]    = u_dut.owner_reg[3];
  assign state[0]    = u_dut.g_ring[0].state_reg;
  assign state[1]    = u_dut.g_ring[1].state_reg;
  assign ring_ctx[0] = u_dut.g_ring[0].ctx_reg;
  assign ring_ctx[1] = u_dut.g_ring[1].ctx_reg;

  function automatic [4:0] hold_cap;
    input [2:0] ring_state;
    input serving;  // the completion engine holds this ring's record
    input other;  // the other ring waits for the engine too
    input [2:0] engine;
    begin
      hold_cap = HOLD_LIMIT;
      if (ring_state == RS_FETCH) hold_cap = 5'd0;
      else if (ring_state == RS_RUN) hold_cap = 5'd1;
      else if (ring_state == RS_CPL) begin
        if (serving) begin
          case (engine)
            CS_LOAD: hold_cap = HOLD_LIMIT - 2;
            CS_ADDR: hold_cap = HOLD_LIMIT - 1;
            default: hold_cap = HOLD_LIMIT;
          endcase
        end else begin
          case (engine)
            CS_IDLE: hold_cap = other ? HOLD_LIMIT - 8 : HOLD_LIMIT - 3;
            CS_LOAD: hold_cap = HOLD_LIMIT - 7;
            CS_ADDR: hold_cap = HOLD_LIMIT - 6;
            CS_REQ:  hold_cap = HOLD_LIMIT - 5;
            default: hold_cap = HOLD_LIMIT - 4;
          endcase
        end
      end
    end
  endfunction

  integer h;

  wire [RW-1:0] fetch_ring_id = u_dut.fetch_ring_reg;
  wire [RW-1:0] cpl_ring_id = u_dut.cpl_ring_reg;
  wire [AW-1:0] fetch_base = u_dut.fetch_base_reg;
  wire [PW-1:0] fetch_head = u_dut.fetch_head_reg;
  wire [AW-1:0] cpl_base = u_dut.cpl_base_reg;
  wire [PW-1:0] cpl_tail = u_dut.cpl_tail_reg;
  wire [AW-1:0] desc_addr = u_dut.desc_addr_reg;
  wire [AW-1:0] cpl_addr = u_dut.cpl_addr_reg;
  wire [PW-1:0] head[0:USED-1];
  wire [PW-1:0] tail[0:USED-1];
  wire [PW-1:0] index[0:USED-1];
  wire [NR-1:0] unused_busy;

  assign head[0]  = u_dut.g_ring[0].sq_head_reg;
  assign head[1]  = u_dut.g_ring[1].sq_head_reg;
  assign tail[0]  = u_dut.g_ring[0].cq_tail_reg;
  assign tail[1]  = u_dut.g_ring[1].cq_tail_reg;
  assign index[0] = u_dut.g_ring[0].index_reg;
  assign index[1] = u_dut.g_ring[1].index_reg;

  wire [USED-1:0] drop_held = {u_dut.g_ring[1].drop_reg, u_dut.g_ring[0].drop_reg};
  assign unused_busy = busy & ~ring_enable;

  wire [CW-1:0] cpl_ctx = u_dut.cpl_ctx_reg;
  wire [USED-1:0] holds_ctx;

  genvar v;
  generate
    for (v = 0; v < USED; v = v + 1) begin : g_holds
      assign holds_ctx[v] = (state[v] == RS_RUN) || (state[v] == RS_CPL) ||
                            ((state[v] == RS_FETCH) && (fetch_state != FS_IDLE) && (fetch_state != FS_ALLOC));
    end
  endgenerate

  always @(*) begin
    if (!init_reg && rst_n) begin
      // Only rings 0 and 1 move, and every address stays in its ring's window
      assert (unused_busy == {NR{1'b0}});
      assert ((state[0] <= RS_CLEAR) && (state[1] <= RS_CLEAR) && (fetch_state <= FS_JOB) && (cpl_state <= CS_FIN));
      assert (fetch_ring_id < USED);
      assert (cpl_ring_id < USED);
      assert ((fetch_state != FS_ADDR) || ((fetch_base == sq_base[fetch_ring_id*AW+:AW]) && (fetch_head <= WRAP)));
      assert ((fetch_state != FS_REQ) && (fetch_state != FS_WAIT) && (fetch_state != FS_JOB) ||
              (desc_addr[AW-1:16] == fetch_ring_id + 1'b1));
      assert ((cpl_state != CS_ADDR) || ((cpl_base == cq_base[cpl_ring_id*AW+:AW]) && (cpl_tail <= WRAP)));
      assert ((cpl_state != CS_REQ) && (cpl_state != CS_WAIT) ||
              (cpl_addr[AW-1:15] == {cpl_ring_id + 1'b1, 1'b1}));
      // The engines, the done stage and the pool agree with the rings
      assert ((fetch_state == FS_IDLE) || (u_dut.fetch_ctx_reg == ring_ctx[fetch_ring]));
      assert ((fetch_state == FS_IDLE) || (state[fetch_ring] == RS_FETCH));
      assert (!((cpl_state == CS_ADDR) || (cpl_state == CS_REQ) || (cpl_state == CS_WAIT)) || u_dut.cpl_write_reg);
      assert ((cpl_state == CS_IDLE) || (state[cpl_ring_now] == RS_CPL));
      assert ((cpl_state == CS_IDLE) || (cpl_state == CS_LOAD) || (cpl_ctx == ring_ctx[cpl_ring_now]));
      assert (!done_pending || ((state[0] == RS_RUN) && (ring_ctx[0] == done_ctx_held)) ||
              ((state[1] == RS_RUN) && (ring_ctx[1] == done_ctx_held)));
      for (h = 0; h < NC; h = h + 1) begin
        assert (owned_reg[h] == ((holds_ctx[0] && (ring_ctx[0] == h)) || (holds_ctx[1] && (ring_ctx[1] == h))));
      end
      for (h = 0; h < USED; h = h + 1) begin
        assert (head[h] <= WRAP);
        assert (tail[h] <= WRAP);
        assert ((state[h] == RS_IDLE) || (state[h] == RS_CLEAR) || (index[h] <= WRAP));
      end
      assert (desc_out_reg == (fetch_state == FS_WAIT));
      assert (!desc_out_reg || (desc_ring_reg == fetch_ring));
      assert ((fetch_state != FS_JOB) || (desc_ring_reg == fetch_ring));
      assert (cpl_out_reg == (cpl_state == CS_WAIT));
      assert (u_dut.cpl_state_inv_reg == ~cpl_state);
      assert (u_dut.ring_bad[USED-1:0] == {USED{1'b0}});
      assert ((state[0] == RS_IDLE) || (state[1] == RS_IDLE) || (state[0] == RS_CLEAR) ||
              (state[1] == RS_CLEAR) || (ring_ctx[0] != ring_ctx[1]));
      for (h = 0; h < USED; h = h + 1) begin
        // Where an open descriptor is held
        assert (open_reg[h] == (((state[h] == RS_FETCH) && (fetch_ring == h) &&
                                 ((fetch_state == FS_WAIT) || (fetch_state == FS_JOB))) ||
                                (state[h] == RS_RUN) ||
                                ((state[h] == RS_CPL) &&
                                 !((cpl_ring_now == h) && ((cpl_state == CS_WAIT) ||
                                                           ((cpl_state == CS_FIN) && u_dut.cpl_write_reg)))) ||
                                ((state[h] == RS_CLEAR) && open_reg[h])));
        assert ((state[h] != RS_CLEAR) || !open_reg[h] || dropped_reg[h]);
        assert (!drop_held[h] || (reset_seen_reg[h] && (dropped_reg[h] || !open_reg[h])));
        assert ((state[h] != RS_FETCH) || ((fetch_ring == h) && (fetch_state != FS_IDLE)));
        // A running job is the ring's, until its done is held
        if (state[h] == RS_RUN) begin
          assert (running_reg[ring_ctx[h]] != (done_pending && (done_ctx_held == ring_ctx[h])));
          assert (!running_reg[ring_ctx[h]] || (job_ring_reg[ring_ctx[h]] == h));
          assert (owned_reg[ring_ctx[h]]);
          assert (owner[ring_ctx[h]] == h);
        end
        if ((state[h] == RS_FETCH) && (fetch_state != FS_IDLE) && (fetch_state != FS_ALLOC)) begin
          assert (owned_reg[ring_ctx[h]]);
          assert (owner[ring_ctx[h]] == h);
          assert (!running_reg[ring_ctx[h]]);
        end
        if (open_reg[h] && !dropped_reg[h]) begin
          assert (age_reg[h] <= hold_cap(state[h], (cpl_ring_now == h) && (cpl_state != CS_IDLE),
                                         state[1-h] == RS_CPL, cpl_state));
        end
      end
      for (h = 0; h < NC; h = h + 1) begin
        if (running_reg[h]) begin
          assert (state[job_ring_reg[h]] == RS_RUN);
          assert (ring_ctx[job_ring_reg[h]] == h);
          assert (owner[h] == job_ring_reg[h]);
        end
      end
    end
  end

endmodule
