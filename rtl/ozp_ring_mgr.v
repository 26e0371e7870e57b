// Ring manager: ring selection, context allocation, descriptor fetch, completion records, abort and reset.
`include "ozp_defs.vh"

module ozp_ring_mgr (
    input wire clk,
    input wire rst_n,

    // RING CONTROL
    input wire                                 cfg_enable,
    input wire [`OZP_NUM_RING*`OZP_AXI_AW-1:0] ring_sq_base,
    input wire [`OZP_NUM_RING*`OZP_AXI_AW-1:0] ring_cq_base,
    input wire [`OZP_NUM_RING*`OZP_LOG2_W-1:0] ring_sq_log2,
    input wire [`OZP_NUM_RING*`OZP_LOG2_W-1:0] ring_cq_log2,
    input wire [            `OZP_NUM_RING-1:0] ring_enable,
    input wire [            `OZP_NUM_RING-1:0] ring_prio,
    input wire [ `OZP_NUM_RING*`OZP_PTR_W-1:0] ring_sq_tail,
    input wire [ `OZP_NUM_RING*`OZP_PTR_W-1:0] ring_cq_head,
    input wire [            `OZP_NUM_RING-1:0] ring_abort,
    input wire [            `OZP_NUM_RING-1:0] ring_reset,

    // RING STATUS
    output wire [`OZP_NUM_RING*`OZP_PTR_W-1:0] ring_sq_head,
    output wire [`OZP_NUM_RING*`OZP_PTR_W-1:0] ring_cq_tail,
    output wire [           `OZP_NUM_RING-1:0] ring_busy,
    output wire [           `OZP_NUM_RING-1:0] ring_halted,
    output wire [           `OZP_NUM_RING-1:0] ring_reset_done,
    output wire [           `OZP_NUM_RING-1:0] ring_disable,
    output wire [           `OZP_NUM_RING-1:0] ev_comp,
    output wire [           `OZP_NUM_RING-1:0] ev_err,
    output wire                                rings_idle,

    // CONTEXT POOL
    input  wire [`OZP_NUM_CTX-1:0] ctx_clean,
    output wire                    ctx_alloc,
    output wire [  `OZP_CTX_W-1:0] ctx_alloc_id,
    output wire                    ctx_release,
    output wire [  `OZP_CTX_W-1:0] ctx_release_id,
    output wire [`OZP_NUM_CTX-1:0] ctx_abort,

    // DESCRIPTOR FETCH
    output wire                   desc_req_valid,
    input  wire                   desc_req_ready,
    output wire [`OZP_AXI_AW-1:0] desc_req_addr,
    input  wire                   desc_rsp_valid,
    input  wire [`OZP_DESC_W-1:0] desc_rsp_data,
    input  wire                   desc_rsp_err,
    input  wire                   desc_issued,

    // JOBS
    output wire                   job_valid,
    input  wire                   job_ready,
    output wire [ `OZP_CTX_W-1:0] job_ctx,
    output wire [`OZP_DESC_W-1:0] job_desc,
    input  wire                   done_valid,
    output wire                   done_ready,
    input  wire [ `OZP_CTX_W-1:0] done_ctx,
    input  wire [            7:0] done_status,
    input  wire                   done_retried,

    // COMPLETION WRITE
    output wire                   cpl_req_valid,
    input  wire                   cpl_req_ready,
    output wire [`OZP_AXI_AW-1:0] cpl_req_addr,
    output wire [`OZP_AXI_DW-1:0] cpl_req_data,
    input  wire                   cpl_rsp_valid,
    input  wire                   cpl_rsp_err
);

  localparam NR = `OZP_NUM_RING;
  localparam RW = `OZP_RING_W;
  localparam NC = `OZP_NUM_CTX;
  localparam CW = `OZP_CTX_W;
  localparam PW = `OZP_PTR_W;
  localparam LW = `OZP_LOG2_W;
  localparam AW = `OZP_AXI_AW;
  localparam YW = `OZP_CYC_W;
  localparam TW = 32;  // tag

  // Ring states
  localparam [2:0] RS_IDLE = 3'd0;
  localparam [2:0] RS_FETCH = 3'd1;  // held by the fetch engine
  localparam [2:0] RS_RUN = 3'd2;  // held by the sequencer
  localparam [2:0] RS_CPL = 3'd3;  // waiting for the completion engine
  localparam [2:0] RS_CLEAR = 3'd4;  // ring reset, pointers return to zero

  // Fetch engine states
  localparam [2:0] FS_IDLE = 3'd0;
  localparam [2:0] FS_ALLOC = 3'd1;
  localparam [2:0] FS_ADDR = 3'd2;
  localparam [2:0] FS_REQ = 3'd3;
  localparam [2:0] FS_WAIT = 3'd4;
  localparam [2:0] FS_JOB = 3'd5;

  // Completion engine states
  localparam [2:0] CS_IDLE = 3'd0;
  localparam [2:0] CS_LOAD = 3'd1;
  localparam [2:0] CS_ADDR = 3'd2;
  localparam [2:0] CS_REQ = 3'd3;
  localparam [2:0] CS_WAIT = 3'd4;
  localparam [2:0] CS_FIN = 3'd5;

  function automatic [PW-1:0] ptr_mask;
    input [LW-1:0] log2;
    integer k;
    begin
      for (k = 0; k < PW; k = k + 1) begin
        ptr_mask[k] = (k < log2);
      end
    end
  endfunction

  // Per-ring state, gathered from the ring blocks
  wire [NR*CW-1:0] ring_ctx;
  wire [NR*TW-1:0] ring_tag;
  wire [NR*PW-1:0] ring_index;
  wire [NR*8-1:0]  ring_status;
  wire [NR-1:0]    ring_retried;
  wire [NR*YW-1:0] ring_cycles;
  wire [NR-1:0]    ring_drop;
  wire [NR-1:0]    ring_stop;
  wire [NR-1:0]    ring_eligible;
  wire [NR-1:0]    ring_abort_need;
  wire [NR-1:0]    ring_cpl_pending;
  wire [NR-1:0]    ring_bad;
  wire [NR-1:0]    ring_command;

  assign ring_command = ring_abort | ring_reset;
  assign ring_disable = ring_command;

  // SELECTION
  reg     [            2:0] fetch_state_reg;
  reg     [         RW-1:0] fetch_ring_reg;
  reg     [         CW-1:0] fetch_ctx_reg;
  reg     [         AW-1:0] fetch_base_reg;
  reg     [         PW-1:0] fetch_head_reg;
  reg     [         AW-1:0] desc_addr_reg;
  reg     [`OZP_DESC_W-1:0] job_desc_reg;
  reg     [         CW-1:0] clean_id;
  wire    [         NR-1:0] high_req;
  wire    [         NR-1:0] low_req;
  wire    [         NR-1:0] high_grant;
  wire    [         NR-1:0] low_grant;
  wire    [         RW-1:0] high_id;
  wire    [         RW-1:0] low_id;
  wire                      high_any;
  wire                      low_any;
  wire                      clean_any;
  wire                      select;
  wire    [         RW-1:0] select_id;
  wire    [         NR-1:0] select_ring;
  integer                   c;

  assign high_req  = ring_eligible & ring_prio;
  assign low_req   = ring_eligible & ~ring_prio;
  assign high_any  = |high_req;
  assign low_any   = |low_req;
  assign clean_any = |ctx_clean;
  assign select    = (fetch_state_reg == FS_IDLE) & clean_any & (high_any | low_any);
  assign select_id = high_any ? high_id : low_id;
  assign select_ring = select ? (high_any ? high_grant : low_grant) : {NR{1'b0}};

  always @(*) begin
    clean_id = {CW{1'b0}};
    for (c = NC - 1; c >= 0; c = c - 1) begin
      if (ctx_clean[c]) begin
        clean_id = c[CW-1:0];
      end
    end
  end

  // High class first, round robin within each class
  ozp_rr_arb #(
      .N (NR),
      .NW(RW)
  ) u_arb_high (
      .clk     (clk),
      .rst_n   (rst_n),
      .req     (high_req),
      .advance (select & high_any),
      .grant   (high_grant),
      .grant_id(high_id)
  );

  ozp_rr_arb #(
      .N (NR),
      .NW(RW)
  ) u_arb_low (
      .clk     (clk),
      .rst_n   (rst_n),
      .req     (low_req),
      .advance (select & ~high_any),
      .grant   (low_grant),
      .grant_id(low_id)
  );

  // DESCRIPTOR FETCH
  wire          desc_done;
  wire          job_take;
  wire [NR-1:0] fetch_ring;
  wire [NR-1:0] fetch_start;
  wire [NR-1:0] fetch_done;
  wire [NR-1:0] job_started;

  assign desc_done      = (fetch_state_reg == FS_WAIT) & desc_rsp_valid;
  assign job_take       = (fetch_state_reg == FS_JOB) & job_ready;
  assign fetch_ring     = {{(NR - 1) {1'b0}}, 1'b1} << fetch_ring_reg;
  assign fetch_start    = ((fetch_state_reg == FS_WAIT) & desc_issued) ? fetch_ring : {NR{1'b0}};
  assign fetch_done     = desc_done ? fetch_ring : {NR{1'b0}};
  assign job_started    = job_take ? fetch_ring : {NR{1'b0}};

  assign ctx_alloc      = (fetch_state_reg == FS_ALLOC);
  assign ctx_alloc_id   = fetch_ctx_reg;
  assign desc_req_valid = (fetch_state_reg == FS_REQ);
  assign desc_req_addr  = desc_addr_reg;
  assign job_valid      = (fetch_state_reg == FS_JOB);
  assign job_ctx        = fetch_ctx_reg;
  assign job_desc       = job_desc_reg;

  // A descriptor that fails, or whose ring was aborted while it was read, is
  // not handed to the sequencer and completes from the ring block.
  always @(posedge clk) begin
    if (!rst_n) begin
      fetch_state_reg <= FS_IDLE;
      fetch_ring_reg  <= {RW{1'b0}};
      fetch_ctx_reg   <= {CW{1'b0}};
    end else begin
      case (fetch_state_reg)
        FS_IDLE: begin
          if (select) begin
            fetch_ring_reg  <= select_id;
            fetch_ctx_reg   <= clean_id;
            fetch_state_reg <= FS_ALLOC;
          end
        end
        FS_ALLOC: fetch_state_reg <= FS_ADDR;
        FS_ADDR:  fetch_state_reg <= FS_REQ;
        FS_REQ: begin
          if (desc_req_ready) begin
            fetch_state_reg <= FS_WAIT;
          end
        end
        FS_WAIT: begin
          if (desc_rsp_valid) begin
            if (desc_rsp_err || ring_stop[fetch_ring_reg]) begin
              fetch_state_reg <= FS_IDLE;
            end else begin
              fetch_state_reg <= FS_JOB;
            end
          end
        end
        FS_JOB: begin
          if (job_ready) begin
            fetch_state_reg <= FS_IDLE;
          end
        end
        default:  fetch_state_reg <= FS_IDLE;
      endcase
    end
  end

  // Address stages: select the ring, then add
  always @(posedge clk) begin
    if (fetch_state_reg == FS_ALLOC) begin
      fetch_base_reg <= ring_sq_base[fetch_ring_reg*AW+:AW];
      fetch_head_reg <= ring_index[fetch_ring_reg*PW+:PW];
    end
    if (fetch_state_reg == FS_ADDR) begin
      desc_addr_reg <= fetch_base_reg + {{(AW - PW - 7) {1'b0}}, fetch_head_reg, 7'd0};
    end
    if (desc_done) begin
      job_desc_reg <= desc_rsp_data;
    end
  end

  // DONE STAGE
  reg           done_valid_reg;
  reg  [CW-1:0] done_ctx_reg;
  reg  [   7:0] done_status_reg;
  reg           done_retried_reg;
  reg  [RW-1:0] owner_reg        [0:NC-1];  // ring of each allocated context
  wire [NR-1:0] done_ring;

  assign done_ready = 1'b1;
  assign done_ring  = done_valid_reg ? ({{(NR - 1) {1'b0}}, 1'b1} << owner_reg[done_ctx_reg]) : {NR{1'b0}};

  always @(posedge clk) begin
    if (!rst_n) begin
      done_valid_reg <= 1'b0;
    end else begin
      done_valid_reg <= done_valid;
    end
  end

  always @(posedge clk) begin
    if (done_valid) begin
      done_ctx_reg     <= done_ctx;
      done_status_reg  <= done_status;
      done_retried_reg <= done_retried;
    end
    if (fetch_state_reg == FS_ALLOC) begin
      owner_reg[fetch_ctx_reg] <= fetch_ring_reg;
    end
  end

  // COMPLETION ENGINE
  reg  [            2:0] cpl_state_reg;
  reg  [            2:0] cpl_state_inv_reg;  // inverted copy of cpl_state_reg
  reg  [            2:0] cpl_state_next;
  reg  [         RW-1:0] cpl_ring_reg;
  reg                    cpl_write_reg;
  reg                    cpl_err_reg;
  reg  [         CW-1:0] cpl_ctx_reg;
  reg  [         AW-1:0] cpl_base_reg;
  reg  [         PW-1:0] cpl_tail_reg;
  reg  [         AW-1:0] cpl_addr_reg;
  reg  [`OZP_AXI_DW-1:0] cpl_data_reg;
  wire [         NR-1:0] unused_cpl_grant;
  wire [         RW-1:0] cpl_grant_id;
  wire                   cpl_pick;
  wire [         NR-1:0] cpl_ring;
  wire [         NR-1:0] cpl_finish;
  wire                   cpl_state_bad;
  wire                   cpl_ring_bad;
  wire                   cpl_held;

  assign cpl_state_bad  = |(cpl_state_reg ^ ~cpl_state_inv_reg);
  assign cpl_ring_bad   = ring_bad[cpl_ring_reg];
  assign cpl_held       = ring_cpl_pending[cpl_ring_reg];
  assign cpl_pick       = (cpl_state_reg == CS_IDLE) & ~cpl_state_bad & (|ring_cpl_pending);
  assign cpl_ring       = {{(NR - 1) {1'b0}}, 1'b1} << cpl_ring_reg;
  assign cpl_finish     = ((cpl_state_reg == CS_FIN) & ~cpl_state_bad) ? cpl_ring : {NR{1'b0}};

  assign cpl_req_valid  = (cpl_state_reg == CS_REQ) & ~cpl_state_bad;
  assign cpl_req_addr   = cpl_addr_reg;
  assign cpl_req_data   = cpl_data_reg;
  assign ev_comp        = (cpl_write_reg & ~cpl_err_reg) ? cpl_finish : {NR{1'b0}};
  assign ev_err         = (cpl_write_reg & cpl_err_reg) ? cpl_finish : {NR{1'b0}};
  assign ctx_release    = (cpl_state_reg == CS_FIN) & ~cpl_state_bad;
  assign ctx_release_id = cpl_ctx_reg;

  ozp_rr_arb #(
      .N (NR),
      .NW(RW)
  ) u_arb_cpl (
      .clk     (clk),
      .rst_n   (rst_n),
      .req     (ring_cpl_pending),
      .advance (cpl_pick),
      .grant   (unused_cpl_grant),
      .grant_id(cpl_grant_id)
  );

  // A record is dropped only when the ring reset came before the engine took
  // it. Once taken, the record is written and the reset waits for it.
  always @(*) begin
    cpl_state_next = cpl_state_reg;
    case (cpl_state_reg)
      CS_IDLE: begin
        if (cpl_pick) begin
          cpl_state_next = CS_LOAD;
        end
      end
      CS_LOAD: cpl_state_next = (ring_drop[cpl_ring_reg] | cpl_ring_bad) ? CS_FIN : CS_ADDR;
      CS_ADDR: cpl_state_next = CS_REQ;
      CS_REQ: begin
        if (cpl_req_ready) begin
          cpl_state_next = CS_WAIT;
        end
      end
      CS_WAIT: begin
        if (cpl_rsp_valid) begin
          cpl_state_next = CS_FIN;
        end
      end
      CS_FIN:  cpl_state_next = CS_IDLE;
      default: cpl_state_next = CS_IDLE;
    endcase

    // A state that disagrees with its copy ends the record of a waiting ring
    // as a write error, so the ring halts and nothing more is written.
    if (cpl_state_bad) begin
      cpl_state_next = cpl_held ? CS_FIN : CS_IDLE;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      cpl_state_reg     <= CS_IDLE;
      cpl_state_inv_reg <= ~CS_IDLE;
      cpl_ring_reg      <= {RW{1'b0}};
      cpl_write_reg     <= 1'b0;
      cpl_err_reg       <= 1'b0;
      cpl_ctx_reg       <= {CW{1'b0}};
    end else begin
      cpl_state_reg     <= cpl_state_next;
      cpl_state_inv_reg <= ~cpl_state_next;

      if (cpl_state_bad) begin
        cpl_write_reg <= 1'b1;
        cpl_err_reg   <= 1'b1;
        cpl_ctx_reg   <= ring_ctx[cpl_ring_reg*CW+:CW];
      end else begin
        case (cpl_state_reg)
          CS_IDLE: begin
            if (cpl_pick) begin
              cpl_ring_reg <= cpl_grant_id;
            end
          end
          CS_LOAD: begin
            cpl_write_reg <= ~ring_drop[cpl_ring_reg];
            cpl_err_reg   <= cpl_ring_bad;
            cpl_ctx_reg   <= ring_ctx[cpl_ring_reg*CW+:CW];
          end
          CS_WAIT: begin
            if (cpl_rsp_valid) begin
              cpl_err_reg <= cpl_rsp_err;
            end
          end
          default: ;
        endcase
      end
    end
  end

  // Record and address stages
  always @(posedge clk) begin
    if (cpl_state_reg == CS_LOAD) begin
      cpl_base_reg                <= ring_cq_base[cpl_ring_reg*AW+:AW];
      cpl_tail_reg                <= ring_cq_tail[cpl_ring_reg*PW+:PW];
      cpl_data_reg[`OZP_C_TAG]    <= ring_tag[cpl_ring_reg*TW+:TW];
      cpl_data_reg[`OZP_C_INDEX]  <= {{(16 - PW) {1'b0}}, ring_index[cpl_ring_reg*PW+:PW]};
      cpl_data_reg[`OZP_C_STATUS] <= ring_status[cpl_ring_reg*8+:8];
      cpl_data_reg[`OZP_C_FLAGS]  <= {7'd0, ring_retried[cpl_ring_reg]};
      cpl_data_reg[`OZP_C_RSVD]   <= 32'd0;
    end
    if (cpl_state_reg == CS_ADDR) begin
      cpl_addr_reg                <= cpl_base_reg + {{(AW - PW - 4) {1'b0}}, cpl_tail_reg, 4'd0};
      cpl_data_reg[`OZP_C_CYCLES] <= ring_cycles[cpl_ring_reg*YW+:YW];
    end
  end

  // CONTEXT ABORT
  // The abort of a context is held back once its done has been taken, so the
  // fault manager never sees an abort for a job that has already ended.
  reg     [NC-1:0] ctx_abort_vec;
  integer          q;

  always @(*) begin
    ctx_abort_vec = {NC{1'b0}};
    for (q = 0; q < NR; q = q + 1) begin
      if (ring_abort_need[q]) begin
        ctx_abort_vec[ring_ctx[q*CW+:CW]] = 1'b1;
      end
    end
  end

  assign ctx_abort = ctx_abort_vec;

  // RING BLOCKS
  genvar r;
  generate
    for (r = 0; r < NR; r = r + 1) begin : g_ring
      reg  [   2:0] state_reg;
      reg  [   2:0] state_next;
      reg  [PW-1:0] sq_head_reg;
      reg  [PW-1:0] cq_tail_reg;
      reg           cq_tail_parity_reg;
      reg           halted_reg;
      reg           stop_reg;  // abort or reset pending on the job in flight
      reg           drop_reg;  // reset pending, write no record
      reg           abort_sent_reg;
      reg  [CW-1:0] ctx_reg;
      reg  [TW-1:0] tag_reg;
      reg  [PW-1:0] index_reg;
      reg  [   7:0] status_reg;
      reg           retried_reg;
      reg  [YW-1:0] cycles_reg;
      wire [PW-1:0] sq_mask;
      wire [PW-1:0] cq_mask;
      wire [PW-1:0] sq_tail;
      wire [PW-1:0] cq_head;
      wire [PW-1:0] sq_head_inc;
      wire [PW-1:0] cq_tail_inc;
      wire          sq_pending;
      wire          cq_room;
      wire          stop_now;
      wire          drop_now;
      wire          drop_valid;
      wire          drop_bad;
      wire          tail_bad;
      wire          done_race;
      wire          to_rest;

      assign sq_mask = ptr_mask(ring_sq_log2[r*LW+:LW]);
      assign cq_mask = ptr_mask(ring_cq_log2[r*LW+:LW]);
      assign sq_tail = ring_sq_tail[r*PW+:PW];
      assign cq_head = ring_cq_head[r*PW+:PW];
      assign sq_head_inc = (sq_head_reg + 1'b1) & sq_mask;
      assign cq_tail_inc = (cq_tail_reg + 1'b1) & cq_mask;
      assign sq_pending = |((sq_head_reg ^ sq_tail) & sq_mask);
      assign cq_room = |((cq_tail_inc ^ cq_head) & cq_mask);
      assign stop_now = stop_reg | ring_command[r];
      assign drop_now = drop_reg | ring_reset[r];
      // A ring reset sets stop_reg together with drop_reg. A drop without a
      // stop is taken as a flipped bit, so the ring halts instead of clearing.
      assign drop_valid = drop_reg & stop_reg;
      assign drop_bad = drop_reg & ~stop_reg;
      assign tail_bad = (^cq_tail_reg) ^ cq_tail_parity_reg;
      assign done_race   = (done_valid & (done_ctx == ctx_reg)) | (done_valid_reg & (done_ctx_reg == ctx_reg));

      assign ring_eligible[r] = cfg_enable & ring_enable[r] & ~halted_reg & ~ring_command[r] &
                                (state_reg == RS_IDLE) & sq_pending & cq_room;
      assign ring_abort_need[r] = (state_reg == RS_RUN) & stop_reg & ~abort_sent_reg & ~done_race;
      assign ring_cpl_pending[r] = (state_reg == RS_CPL);

      // Ring state
      always @(*) begin
        state_next = state_reg;
        case (state_reg)
          RS_IDLE: begin
            if (ring_reset[r]) begin
              state_next = RS_CLEAR;
            end else if (select_ring[r]) begin
              state_next = RS_FETCH;
            end
          end
          RS_FETCH: begin
            if (fetch_done[r]) begin
              if (desc_rsp_err || stop_now) begin
                state_next = RS_CPL;
              end
            end else if (job_started[r]) begin
              state_next = RS_RUN;
            end
          end
          RS_RUN: begin
            if (done_ring[r]) begin
              state_next = RS_CPL;
            end
          end
          RS_CPL: begin
            if (cpl_finish[r]) begin
              state_next = (drop_valid | ring_reset[r]) ? RS_CLEAR : RS_IDLE;
            end
          end
          RS_CLEAR: begin
            state_next = ring_reset[r] ? RS_CLEAR : RS_IDLE;
          end
          default: state_next = RS_IDLE;
        endcase
      end

      assign to_rest = (state_next == RS_IDLE) | (state_next == RS_CLEAR);

      always @(posedge clk) begin
        if (!rst_n) begin
          state_reg          <= RS_IDLE;
          sq_head_reg        <= {PW{1'b0}};
          cq_tail_reg        <= {PW{1'b0}};
          cq_tail_parity_reg <= 1'b0;
          halted_reg         <= 1'b0;
          stop_reg           <= 1'b0;
          drop_reg           <= 1'b0;
          abort_sent_reg     <= 1'b0;
          ctx_reg            <= {CW{1'b0}};
          status_reg         <= 8'd0;
          retried_reg        <= 1'b0;
          cycles_reg         <= {YW{1'b0}};
        end else begin
          state_reg <= state_next;

          // Abort and reset flags
          if (to_rest) begin
            stop_reg       <= 1'b0;
            drop_reg       <= 1'b0;
            abort_sent_reg <= 1'b0;
          end else begin
            stop_reg <= stop_now & (state_reg != RS_IDLE);
            drop_reg <= drop_now & (state_reg != RS_IDLE);
            if (ring_abort_need[r]) begin
              abort_sent_reg <= 1'b1;
            end
          end

          // Pointers
          if (state_reg == RS_CLEAR) begin
            sq_head_reg <= {PW{1'b0}};
            cq_tail_reg <= {PW{1'b0}};
            cq_tail_parity_reg <= 1'b0;
            halted_reg <= 1'b0;
          end else begin
            if (fetch_done[r]) begin
              sq_head_reg <= sq_head_inc;
            end
            if (cpl_finish[r] && cpl_write_reg) begin
              if (cpl_err_reg) begin
                halted_reg <= 1'b1;
              end else begin
                cq_tail_reg <= cq_tail_inc;
                cq_tail_parity_reg <= ^cq_tail_inc;
              end
            end
          end

          // Job record
          if (select_ring[r]) begin
            ctx_reg <= clean_id;
          end
          if (fetch_done[r]) begin
            status_reg  <= desc_rsp_err ? `OZP_ST_BUS_ERROR : `OZP_ST_ABORTED;
            retried_reg <= 1'b0;
          end
          if (done_ring[r]) begin
            status_reg  <= done_status_reg;
            retried_reg <= done_retried_reg;
          end

          // Job cycles, counted from the descriptor's AR handshake
          if (fetch_start[r]) begin
            cycles_reg <= {{(YW - 1) {1'b0}}, 1'b1};
          end else if ((state_reg != RS_IDLE) && !(&cycles_reg)) begin
            cycles_reg <= cycles_reg + 1'b1;
          end
        end
      end

      always @(posedge clk) begin
        if (select_ring[r]) begin
          index_reg <= sq_head_reg;
        end
        if (fetch_done[r]) begin
          tag_reg <= desc_rsp_err ? {TW{1'b0}} : desc_rsp_data[`OZP_D_TAG];
        end
      end

      assign ring_ctx[r*CW+:CW]     = ctx_reg;
      assign ring_tag[r*TW+:TW]     = tag_reg;
      assign ring_index[r*PW+:PW]   = index_reg;
      assign ring_status[r*8+:8]    = status_reg;
      assign ring_retried[r]        = retried_reg;
      assign ring_cycles[r*YW+:YW]  = cycles_reg;
      assign ring_drop[r]           = drop_valid;
      assign ring_bad[r]            = tail_bad | drop_bad;
      assign ring_stop[r]           = stop_now;
      assign ring_sq_head[r*PW+:PW] = sq_head_reg;
      assign ring_cq_tail[r*PW+:PW] = cq_tail_reg;
      assign ring_busy[r]           = (state_reg != RS_IDLE);
      assign ring_halted[r]         = halted_reg;
      assign ring_reset_done[r]     = (state_reg == RS_CLEAR);
    end
  endgenerate

  assign rings_idle = ~(|ring_busy) & (fetch_state_reg == FS_IDLE) & (cpl_state_reg == CS_IDLE) &
                      ~done_valid_reg;

endmodule
