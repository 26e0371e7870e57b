// Montgomery array: a ring of processing elements shared by two chain slots.
`include "ozp_defs.vh"

module ozp_mont_array #(
    parameter NUM_PE = 8
) (
    input wire clk,
    input wire rst_n,

    // CHAIN SLOTS
    input  wire [            `OZP_NUM_SLOT-1:0] cmd_valid,
    output wire [            `OZP_NUM_SLOT-1:0] cmd_ready,
    input  wire [`OZP_NUM_SLOT*`OZP_ACMD_W-1:0] cmd_data,
    output wire [            `OZP_NUM_SLOT-1:0] chain_done,
    output wire [            `OZP_NUM_SLOT-1:0] slot_free,
    input  wire [            `OZP_NUM_SLOT-1:0] flush,
    output wire [            `OZP_NUM_SLOT-1:0] det_valid,
    output wire [          `OZP_NUM_SLOT*2-1:0] det_code,
    output wire [ `OZP_NUM_SLOT*`OZP_CTX_W-1:0] slot_ctx,
    output wire [                         63:0] busy_count,

    // STORE PORTS, ONE PER SLOT
    output wire [             `OZP_NUM_SLOT-1:0] sreq_valid,
    input  wire [             `OZP_NUM_SLOT-1:0] sreq_ready,
    output wire [             `OZP_NUM_SLOT-1:0] sreq_write,
    output wire [`OZP_NUM_SLOT*`OZP_SADDR_W-1:0] sreq_addr,
    output wire [          `OZP_NUM_SLOT*64-1:0] sreq_wdata,
    input  wire [             `OZP_NUM_SLOT-1:0] srsp_valid,
    input  wire [          `OZP_NUM_SLOT*64-1:0] srsp_data,
    input  wire [             `OZP_NUM_SLOT-1:0] srsp_ded
);

  localparam NS = `OZP_NUM_SLOT;
  localparam LW = `OZP_LEN_W;
  localparam SA = `OZP_SADDR_W;
  localparam CTXW = `OZP_CTX_W;
  localparam PRM_W = 75;
  localparam PE_W = (NUM_PE > 2) ? $clog2(NUM_PE) : 1;
  localparam CNT_W = $clog2(NUM_PE + 1);

  // SLOT SIDE
  wire    [    NS*LW-1:0] slot_len;
  wire    [    NS*64-1:0] slot_nprime;
  wire    [       NS-1:0] slot_kill;
  wire    [       NS-1:0] slot_prm_valid;
  reg     [       NS-1:0] slot_prm_ready;
  wire    [  NS*PE_W-1:0] slot_prm_pe;
  wire    [ NS*PRM_W-1:0] slot_prm_data;
  wire    [       NS-1:0] inj_req;
  wire    [       NS-1:0] inj_start;
  wire    [       NS-1:0] inj_rd;
  wire    [    NS*64-1:0] inj_b;
  wire    [    NS*64-1:0] inj_n;
  wire    [       NS-1:0] slot_holds;

  // CHAINED FIRST ROWS
  // Read by the bound ring checker only
  /* verilator lint_off UNUSEDSIGNAL */
  wire    [   NUM_PE-1:0] link_chain;  // a chained row enters this element
  /* verilator lint_on UNUSEDSIGNAL */
  wire    [       NS-1:0] chain_arm;
  wire    [  NS*PE_W-1:0] chain_pe;
  reg     [       NS-1:0] res_begin_next;
  reg     [       NS-1:0] res_begin_reg;

  // ELEMENT SIDE
  wire    [   NUM_PE-1:0] pe_in_valid;
  wire    [   NUM_PE-1:0] pe_in_slot;
  wire    [   NUM_PE-1:0] pe_in_first;
  wire    [   NUM_PE-1:0] pe_in_last;
  wire    [   NUM_PE-1:0] pe_in_result;
  wire    [NUM_PE*64-1:0] pe_in_b;
  wire    [NUM_PE*64-1:0] pe_in_n;
  wire    [NUM_PE*64-1:0] pe_in_t;
  wire    [   NUM_PE-1:0] pe_in_chain;
  wire    [NUM_PE*64-1:0] pe_in_word;
  wire    [   NUM_PE-1:0] pe_out_valid;
  wire    [   NUM_PE-1:0] pe_out_slot;
  wire    [   NUM_PE-1:0] pe_out_first;
  wire    [   NUM_PE-1:0] pe_out_last;
  wire    [   NUM_PE-1:0] pe_out_result;
  wire    [NUM_PE*64-1:0] pe_out_b;
  wire    [NUM_PE*64-1:0] pe_out_n;
  wire    [NUM_PE*64-1:0] pe_out_t;
  wire    [   NUM_PE-1:0] pe_link_valid;
  wire    [   NUM_PE-1:0] pe_link_slot;
  wire    [   NUM_PE-1:0] pe_link_first;
  wire    [   NUM_PE-1:0] pe_link_result;
  // The last element has no link after it
  /* verilator lint_off UNUSEDSIGNAL */
  wire    [   NUM_PE-1:0] pe_link_last;
  wire    [NUM_PE*64-1:0] pe_link_n;
  /* verilator lint_on UNUSEDSIGNAL */
  wire    [   NUM_PE-1:0] pe_word_valid;
  wire    [   NUM_PE-1:0] pe_word_slot;
  // The B word at word time is kept for the checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire    [NUM_PE*64-1:0] pe_word_b;
  /* verilator lint_on UNUSEDSIGNAL */
  wire    [   NUM_PE-1:0] pe_word_result;
  wire    [NUM_PE*64-1:0] pe_word_n;
  wire    [   NUM_PE-1:0] pe_ev_valid;
  wire    [   NUM_PE-1:0] pe_ev_slot;
  wire    [   NUM_PE-1:0] pe_ev_parity;
  wire    [NUM_PE*LW-1:0] pe_ev_row;
  wire    [NUM_PE*64-1:0] pe_ev_q;
  wire    [NUM_PE*64-1:0] pe_ev_low;
  wire    [   NUM_PE-1:0] pe_busy;
  wire    [NUM_PE*NS-1:0] pe_holds;
  wire    [NUM_PE*NS-1:0] pe_prm_valid;
  wire    [NUM_PE*NS-1:0] pe_prm_ready;
  wire    [       NS-1:0] wrap_holds;
  wire    [       NS-1:0] wrap_det;

  // TAPS
  reg     [       NS-1:0] res_valid_next;
  reg     [    NS*64-1:0] res_t_next;
  reg     [    NS*64-1:0] res_n_next;
  reg     [       NS-1:0] ev_valid_next;
  reg     [       NS-1:0] ev_parity_next;
  reg     [    NS*LW-1:0] ev_row_next;
  reg     [    NS*64-1:0] ev_q_next;
  reg     [    NS*64-1:0] ev_low_next;
  reg     [       NS-1:0] holds_next;
  reg     [       NS-1:0] res_valid_reg;
  reg     [    NS*64-1:0] res_t_reg;
  reg     [    NS*64-1:0] res_n_reg;
  reg     [       NS-1:0] ev_valid_reg;
  reg     [       NS-1:0] ev_parity_reg;
  reg     [    NS*LW-1:0] ev_row_reg;
  reg     [    NS*64-1:0] ev_q_reg;
  reg     [    NS*64-1:0] ev_low_reg;
  reg     [       NS-1:0] holds_reg;

  reg     [   NUM_PE-1:0] pe_busy_reg;
  reg     [    CNT_W-1:0] busy_now;
  reg     [    CNT_W-1:0] busy_now_reg;
  reg     [         63:0] busy_count_reg;
  integer                 p;
  integer                 s;

  // CHAIN SLOTS
  genvar gs;
  generate
    for (gs = 0; gs < NS; gs = gs + 1) begin : g_slot
      ozp_mont_slot #(
          .NUM_PE(NUM_PE),
          .PE_W  (PE_W),
          .PRM_W (PRM_W)
      ) u_slot (
          .clk        (clk),
          .rst_n      (rst_n),
          .cmd_valid  (cmd_valid[gs]),
          .cmd_ready  (cmd_ready[gs]),
          .cmd_data   (cmd_data[gs*`OZP_ACMD_W+:`OZP_ACMD_W]),
          .chain_done (chain_done[gs]),
          .slot_free  (slot_free[gs]),
          .flush      (flush[gs]),
          .det_valid  (det_valid[gs]),
          .det_code   (det_code[gs*2+:2]),
          .slot_ctx   (slot_ctx[gs*CTXW+:CTXW]),
          .sreq_valid (sreq_valid[gs]),
          .sreq_ready (sreq_ready[gs]),
          .sreq_write (sreq_write[gs]),
          .sreq_addr  (sreq_addr[gs*SA+:SA]),
          .sreq_wdata (sreq_wdata[gs*64+:64]),
          .srsp_valid (srsp_valid[gs]),
          .srsp_data  (srsp_data[gs*64+:64]),
          .srsp_ded   (srsp_ded[gs]),
          .len        (slot_len[gs*LW+:LW]),
          .nprime     (slot_nprime[gs*64+:64]),
          .kill       (slot_kill[gs]),
          .prm_valid  (slot_prm_valid[gs]),
          .prm_ready  (slot_prm_ready[gs]),
          .entry_ready(pe_prm_ready[gs]),
          .prm_pe     (slot_prm_pe[gs*PE_W+:PE_W]),
          .prm_data   (slot_prm_data[gs*PRM_W+:PRM_W]),
          .inj_req    (inj_req[gs]),
          .inj_start  (inj_start[gs]),
          .inj_rd     (inj_rd[gs]),
          .inj_b      (inj_b[gs*64+:64]),
          .inj_n      (inj_n[gs*64+:64]),
          .chain_arm  (chain_arm[gs]),
          .chain_pe   (chain_pe[gs*PE_W+:PE_W]),
          .res_begin  (res_begin_reg[gs]),
          .res_valid  (res_valid_reg[gs]),
          .res_t      (res_t_reg[gs*64+:64]),
          .res_n      (res_n_reg[gs*64+:64]),
          .ev_valid   (ev_valid_reg[gs]),
          .ev_parity  (ev_parity_reg[gs]),
          .ev_row     (ev_row_reg[gs*LW+:LW]),
          .ev_q       (ev_q_reg[gs*64+:64]),
          .ev_low     (ev_low_reg[gs*64+:64]),
          .array_holds(slot_holds[gs]),
          .array_det  (wrap_det[gs])
      );
    end
  endgenerate

  // ROW PARAMETER ROUTING
  genvar gp;
  generate
    for (gp = 0; gp < NUM_PE; gp = gp + 1) begin : g_route
      for (gs = 0; gs < NS; gs = gs + 1) begin : g_slot_route
        assign pe_prm_valid[gp*NS+gs] = slot_prm_valid[gs] &&
                                        ({{(32 - PE_W) {1'b0}}, slot_prm_pe[gs*PE_W+:PE_W]} == gp);
      end
    end
  endgenerate

  always @(*) begin
    slot_prm_ready = {NS{1'b0}};
    for (s = 0; s < NS; s = s + 1) begin
      for (p = 0; p < NUM_PE; p = p + 1) begin
        if ({{(32 - PE_W) {1'b0}}, slot_prm_pe[s*PE_W+:PE_W]} == p) begin
          slot_prm_ready[s] = pe_prm_ready[p*NS+s];
        end
      end
    end
  end

  // WRAP FIFO AND ENTRY TO ELEMENT 0
  ozp_mont_wrap #(
      .NUM_PE(NUM_PE)
  ) u_wrap (
      .clk      (clk),
      .rst_n    (rst_n),
      .len      (slot_len),
      .kill     (slot_kill),
      .in_valid (pe_out_valid[NUM_PE-1]),
      .in_slot  (pe_out_slot[NUM_PE-1]),
      .in_first (pe_out_first[NUM_PE-1]),
      .in_last  (pe_out_last[NUM_PE-1]),
      .in_result(pe_out_result[NUM_PE-1]),
      .in_b     (pe_out_b[(NUM_PE-1)*64+:64]),
      .in_n     (pe_out_n[(NUM_PE-1)*64+:64]),
      .in_t     (pe_out_t[(NUM_PE-1)*64+:64]),
      .inj_req  (inj_req),
      .inj_start(inj_start),
      .inj_rd   (inj_rd),
      .inj_b    (inj_b),
      .inj_n    (inj_n),
      .out_valid(pe_in_valid[0]),
      .out_slot (pe_in_slot[0]),
      .out_first(pe_in_first[0]),
      .out_last (pe_in_last[0]),
      .out_b    (pe_in_b[0+:64]),
      .out_n    (pe_in_n[0+:64]),
      .out_t    (pe_in_t[0+:64]),
      .holds    (wrap_holds),
      .det      (wrap_det)
  );

  assign pe_in_result[0]   = 1'b0;
  assign pe_in_chain[0]    = 1'b0;
  assign pe_in_word[0+:64] = 64'd0;
  assign link_chain[0]     = 1'b0;

  // RESULT WORD 0 OF EACH SLOT
  // A slot arms a chained first row only before its previous result begins.
  // The window covers the cycle of the link hit and the one after it, up to
  // the cycle in which the slot sees word 0 at its tap, so an arm can never
  // come after the hit it waits for. The flags move one stage a cycle without
  // a stall, so the window is registered from the stage-4 and stage-5 flags of
  // the cycle before, which keeps the OR over every element off the issue path.
  always @(*) begin
    res_begin_next = {NS{1'b0}};
    for (p = 0; p < NUM_PE; p = p + 1) begin
      if (pe_out_valid[p] && pe_out_result[p] && pe_out_first[p]) begin
        res_begin_next[pe_out_slot[p]] = 1'b1;
      end
      if (pe_link_valid[p] && pe_link_result[p] && pe_link_first[p]) begin
        res_begin_next[pe_link_slot[p]] = 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      res_begin_reg <= {NS{1'b0}};
    end else begin
      res_begin_reg <= res_begin_next;
    end
  end

  // PROCESSING ELEMENTS
  generate
    for (gp = 0; gp < NUM_PE; gp = gp + 1) begin : g_pe
      if (gp > 0) begin : g_link
        // A chained first row takes the result words of the element before
        // as its B stream and replaces the result beats on the link, one
        // cycle behind them. Each B word enters the element a cycle after
        // its beat, on in_word. Its T words are zero.
        wire [NS-1:0] hit;
        wire          chain_start;
        wire          chain_on;
        wire          chain_slot;
        reg           chain_active_reg;
        reg           chain_slot_reg;
        reg  [   1:0] t_zero_reg;

        for (gs = 0; gs < NS; gs = gs + 1) begin : g_hit
          assign hit[gs] = chain_arm[gs] && pe_link_valid[gp-1] && pe_link_result[gp-1] &&
                           pe_link_first[gp-1] && (pe_link_slot[gp-1] == gs) &&
                           ({{(32 - PE_W) {1'b0}}, chain_pe[gs*PE_W+:PE_W]} == gp);
        end
        assign chain_start = (hit != {NS{1'b0}});
        assign chain_on    = chain_start || chain_active_reg;
        assign chain_slot  = chain_start ? !hit[0] : chain_slot_reg;

        always @(posedge clk) begin
          if (!rst_n) begin
            chain_active_reg <= 1'b0;
            chain_slot_reg   <= 1'b0;
            t_zero_reg       <= 2'b00;
          end else begin
            t_zero_reg <= {t_zero_reg[0], chain_on};
            if (chain_on) begin
              chain_active_reg <= !pe_link_last[gp-1];
              chain_slot_reg   <= chain_slot;
            end
          end
        end

        assign link_chain[gp] = chain_on;
        assign pe_in_valid[gp] = chain_on || pe_out_valid[gp-1];
        assign pe_in_slot[gp] = chain_on ? chain_slot : pe_out_slot[gp-1];
        assign pe_in_first[gp] = chain_on ? pe_link_first[gp-1] : pe_out_first[gp-1];
        assign pe_in_last[gp] = chain_on ? pe_link_last[gp-1] : pe_out_last[gp-1];
        assign pe_in_result[gp] = !chain_on && pe_out_result[gp-1];
        assign pe_in_chain[gp] = chain_on;

        assign pe_in_b[gp*64+:64] = pe_out_b[(gp-1)*64+:64];
        assign pe_in_n[gp*64+:64] = chain_on ? pe_link_n[(gp-1)*64+:64] : pe_out_n[(gp-1)*64+:64];
        assign pe_in_t[gp*64+:64] = t_zero_reg[1] ? 64'd0 : pe_out_t[(gp-1)*64+:64];
        assign pe_in_word[gp*64+:64] = pe_out_t[(gp-1)*64+:64];
      end

      ozp_mont_pe #(
          .PRM_W(PRM_W)
      ) u_pe (
          .clk        (clk),
          .rst_n      (rst_n),
          .kill       (slot_kill),
          .nprime     (slot_nprime),
          .prm_valid  (pe_prm_valid[gp*NS+:NS]),
          .prm_ready  (pe_prm_ready[gp*NS+:NS]),
          .prm_data   (slot_prm_data),
          .in_valid   (pe_in_valid[gp]),
          .in_slot    (pe_in_slot[gp]),
          .in_first   (pe_in_first[gp]),
          .in_last    (pe_in_last[gp]),
          .in_result  (pe_in_result[gp]),
          .in_b       (pe_in_b[gp*64+:64]),
          .in_n       (pe_in_n[gp*64+:64]),
          .in_t       (pe_in_t[gp*64+:64]),
          .in_chain   (pe_in_chain[gp]),
          .in_word    (pe_in_word[gp*64+:64]),
          .out_valid  (pe_out_valid[gp]),
          .out_slot   (pe_out_slot[gp]),
          .out_first  (pe_out_first[gp]),
          .out_last   (pe_out_last[gp]),
          .out_result (pe_out_result[gp]),
          .out_b      (pe_out_b[gp*64+:64]),
          .out_n      (pe_out_n[gp*64+:64]),
          .out_t      (pe_out_t[gp*64+:64]),
          .link_valid (pe_link_valid[gp]),
          .link_slot  (pe_link_slot[gp]),
          .link_first (pe_link_first[gp]),
          .link_last  (pe_link_last[gp]),
          .link_result(pe_link_result[gp]),
          .link_n     (pe_link_n[gp*64+:64]),
          .word_valid (pe_word_valid[gp]),
          .word_slot  (pe_word_slot[gp]),
          .word_result(pe_word_result[gp]),
          .word_b     (pe_word_b[gp*64+:64]),
          .word_n     (pe_word_n[gp*64+:64]),
          .ev_valid   (pe_ev_valid[gp]),
          .ev_slot    (pe_ev_slot[gp]),
          .ev_parity  (pe_ev_parity[gp]),
          .ev_row     (pe_ev_row[gp*LW+:LW]),
          .ev_q       (pe_ev_q[gp*64+:64]),
          .ev_low     (pe_ev_low[gp*64+:64]),
          .busy       (pe_busy[gp]),
          .holds      (pe_holds[gp*NS+:NS])
      );
    end
  endgenerate

  // RESULT AND EVENT TAPS
  // Rows of one slot start at least a skew apart, so at most one element
  // drives a slot's result word or row event in a cycle.
  always @(*) begin
    res_valid_next = {NS{1'b0}};
    res_t_next     = {(NS * 64) {1'b0}};
    res_n_next     = {(NS * 64) {1'b0}};
    ev_valid_next  = {NS{1'b0}};
    ev_parity_next = {NS{1'b0}};
    ev_row_next    = {(NS * LW) {1'b0}};
    ev_q_next      = {(NS * 64) {1'b0}};
    ev_low_next    = {(NS * 64) {1'b0}};
    holds_next     = wrap_holds;
    for (s = 0; s < NS; s = s + 1) begin
      for (p = 0; p < NUM_PE; p = p + 1) begin
        if (pe_word_valid[p] && pe_word_result[p] && (pe_word_slot[p] == s[0])) begin
          res_valid_next[s]    = 1'b1;
          res_t_next[s*64+:64] = res_t_next[s*64+:64] | pe_out_t[p*64+:64];
          res_n_next[s*64+:64] = res_n_next[s*64+:64] | pe_word_n[p*64+:64];
        end
        if (pe_ev_valid[p] && (pe_ev_slot[p] == s[0])) begin
          ev_valid_next[s]      = 1'b1;
          ev_parity_next[s]     = ev_parity_next[s] | pe_ev_parity[p];
          ev_row_next[s*LW+:LW] = ev_row_next[s*LW+:LW] | pe_ev_row[p*LW+:LW];
          ev_q_next[s*64+:64]   = ev_q_next[s*64+:64] | pe_ev_q[p*64+:64];
          ev_low_next[s*64+:64] = ev_low_next[s*64+:64] | pe_ev_low[p*64+:64];
        end
        holds_next[s] = holds_next[s] | pe_holds[p*NS+s];
      end
      holds_next[s] = holds_next[s] | res_valid_reg[s] | ev_valid_reg[s];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      res_valid_reg <= {NS{1'b0}};
      ev_valid_reg  <= {NS{1'b0}};
      holds_reg     <= {NS{1'b0}};
    end else begin
      res_valid_reg <= res_valid_next;
      ev_valid_reg  <= ev_valid_next;
      holds_reg     <= holds_next;
    end
  end

  always @(posedge clk) begin
    res_t_reg     <= res_t_next;
    res_n_reg     <= res_n_next;
    ev_parity_reg <= ev_parity_next;
    ev_row_reg    <= ev_row_next;
    ev_q_reg      <= ev_q_next;
    ev_low_reg    <= ev_low_next;
  end

  // The occupancy is registered, so a slot waits one more cycle after its
  // last beat has left.
  assign slot_holds = holds_reg | holds_next;

  // BUSY COUNT
  // The flags and their sum are registered before the 64-bit add, because the
  // element's take decision, the sum and the add do not fit one cycle. The
  // count lags the elements by two cycles.
  always @(*) begin
    busy_now = {CNT_W{1'b0}};
    for (p = 0; p < NUM_PE; p = p + 1) begin
      busy_now = busy_now + {{(CNT_W - 1) {1'b0}}, pe_busy_reg[p]};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      pe_busy_reg    <= {NUM_PE{1'b0}};
      busy_now_reg   <= {CNT_W{1'b0}};
      busy_count_reg <= 64'd0;
    end else begin
      pe_busy_reg    <= pe_busy;
      busy_now_reg   <= busy_now;
      busy_count_reg <= busy_count_reg + {{(64 - CNT_W) {1'b0}}, busy_now_reg};
    end
  end

  assign busy_count = busy_count_reg;

endmodule
