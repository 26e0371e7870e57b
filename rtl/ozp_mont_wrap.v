// Wrap FIFO from the last processing element and row entry arbitration for element 0.
`include "ozp_defs.vh"

module ozp_mont_wrap #(
    parameter NUM_PE = 8,
    parameter DEPTH  = 256,
    parameter AW     = 8
) (
    input wire                                clk,
    input wire                                rst_n,
    input wire [`OZP_NUM_SLOT*`OZP_LEN_W-1:0] len,
    input wire [           `OZP_NUM_SLOT-1:0] kill,

    // BEATS FROM THE LAST ELEMENT
    input wire        in_valid,
    input wire        in_slot,
    input wire        in_first,
    input wire        in_last,
    input wire        in_result,
    input wire [63:0] in_b,
    input wire [63:0] in_n,
    input wire [63:0] in_t,       // two cycles after its beat

    // FIRST ROWS FROM THE SLOTS
    input  wire [   `OZP_NUM_SLOT-1:0] inj_req,
    output wire [   `OZP_NUM_SLOT-1:0] inj_start,
    output wire [   `OZP_NUM_SLOT-1:0] inj_rd,     // data due next cycle
    input  wire [`OZP_NUM_SLOT*64-1:0] inj_b,
    input  wire [`OZP_NUM_SLOT*64-1:0] inj_n,

    // BEATS TO ELEMENT 0
    output wire        out_valid,
    output wire        out_slot,
    output wire        out_first,
    output wire        out_last,
    output wire [63:0] out_b,
    output wire [63:0] out_n,
    output wire [63:0] out_t,      // two cycles after its beat

    output wire [`OZP_NUM_SLOT-1:0] holds,
    output wire [`OZP_NUM_SLOT-1:0] det
);

  localparam NS = `OZP_NUM_SLOT;
  localparam LW = `OZP_LEN_W;
  localparam NREQ = NS + 1;
  localparam SRC_WRAP = 2'd0;
  localparam STALL_W = 3;
  localparam [STALL_W-1:0] STALL_LIMIT = 3'd4;  // cycles a queued row may find no beat

  // Output sources, delayed with the beat for its T word
  localparam OS_NONE = 3'd0;
  localparam OS_CUT0 = 3'd1;
  localparam OS_CUT1 = 3'd2;
  localparam OS_CUT2 = 3'd3;
  localparam OS_REG = 3'd4;

  wire               push;
  wire               desc_valid;
  wire               desc_slot;
  wire               desc_pop;
  // Kept for the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire               desc_ready;
  wire    [     3:0] desc_count;
  /* verilator lint_on UNUSEDSIGNAL */
  wire    [   127:0] bn_rd_data;
  wire    [    63:0] t_rd_data;
  reg     [     1:0] t_push_reg;
  reg     [  AW-1:0] t_wr_ptr_reg   [   0:1];
  reg     [     1:0] t_pop_reg;
  reg     [  AW-1:0] t_rd_ptr_reg   [   0:1];
  reg     [     2:0] t_wrap_reg;

  reg     [  AW-1:0] wr_ptr_reg;
  reg     [  AW-1:0] rd_ptr_reg;
  reg     [    AW:0] slot_count_reg [0:NS-1];

  // FIFO CONSISTENCY
  wire    [  AW+1:0] held_sum;
  wire    [    AW:0] held_ptr;
  wire               held_bad;
  wire               stalled;
  reg     [STALL_W-1:0] stall_reg;
  reg                fifo_bad_reg;

  // BEAT COUNTS
  reg                entry_valid_reg;
  reg                entry_slot_reg;
  reg                entry_first_reg;
  reg                entry_last_reg;
  reg                head_valid_reg;
  reg                head_slot_reg;
  reg                head_first_reg;
  reg                head_last_reg;
  reg     [  NS-1:0] entry_open_reg;
  reg     [  LW-1:0] entry_beats_reg [0:NS-1];
  reg     [  NS-1:0] head_open_reg;
  reg     [  LW-1:0] head_beats_reg  [0:NS-1];
  reg     [  NS-1:0] beat_bad;
  reg     [  NS-1:0] det_reg;

  // Beat flags of the FIFO, kept per entry so that a row cut short by a
  // fault stays with its own slot
  localparam F_SLOT = 0;
  localparam F_FIRST = 1;
  localparam F_LAST = 2;
  localparam F_PARITY = 3;  // even parity over the three flags
  reg     [     3:0] flag_reg       [0:DEPTH-1];
  reg                open_reg;  // the last beat pushed did not end its row
  wire               push_parity;
  reg                push_parity_reg;  // parity of the last entry pushed
  wire               head_parity_bad;
  wire               head_desc_bad;
  reg                head_bad_reg;
  wire               frag_start;
  wire               frag_close;
  wire               head_last;
  wire               head_slot;
  wire               head_first;
  wire               fifo_ready;

  wire    [NREQ-1:0] req;
  wire    [NREQ-1:0] grant;
  wire    [     1:0] grant_id;
  wire               pick;
  wire               pick_ok;
  wire               pick_slot;

  reg                run_active_reg;
  reg     [     1:0] run_src_reg;
  reg                run_slot_reg;
  reg     [  LW-1:0] run_left_reg;

  // CUT-THROUGH AND SHORT WAITS
  wire               fifo_empty;
  wire               cut_start;
  wire               cut_beat;
  wire    [  LW-1:0] cut_len;
  wire    [     1:0] cut_wait;
  wire    [  NS-1:0] slot_cut_ok;
  wire    [  NS-1:0] slot_straight;
  wire               cut_free;
  wire               straight;
  reg                cut_active_reg;
  reg     [  LW-1:0] cut_left_reg;
  reg     [     1:0] cut_delay_reg;
  wire    [     1:0] cut_delay;
  wire               cut_last;

  reg     [     1:0] line_valid_reg;
  reg     [     1:0] line_slot_reg;
  reg     [     1:0] line_first_reg;
  reg     [     1:0] line_last_reg;
  reg     [    63:0] line_b_reg     [0:1];
  reg     [    63:0] line_n_reg     [0:1];
  reg     [    63:0] line_t_reg     [0:1];
  reg                line_two_reg;
  reg     [     2:0] out_src_reg    [0:1];
  reg     [     2:0] out_src;

  wire               issue;
  wire    [     1:0] issue_src;
  wire               issue_slot;
  wire    [  LW-1:0] issue_left;
  wire               issue_last;
  wire               pop;

  reg                beat_valid_reg;
  reg     [     1:0] beat_src_reg;
  reg                beat_slot_reg;
  reg                beat_first_reg;
  reg                beat_last_reg;

  reg                out_valid_reg;
  reg                out_slot_reg;
  reg                out_first_reg;
  reg                out_last_reg;
  reg     [    63:0] out_b_reg;
  reg     [    63:0] out_n_reg;
  reg     [    63:0] t_out_reg;

  reg     [    63:0] sel_b;
  reg     [    63:0] sel_n;
  reg                cut_out_valid;
  reg                cut_out_slot;
  reg                cut_out_first;
  reg                cut_out_last;
  reg     [    63:0] cut_out_b;
  reg     [    63:0] cut_out_n;
  reg     [    63:0] cut_out_t;
  integer            k;

  // CUT-THROUGH
  // A row from the last element goes on to element 0 when nothing is queued
  // and no first row waits, straight through or after a wait of up to
  // two cycles in a short delay line. Longer waits go through the FIFO,
  // whose read takes three cycles.
  assign fifo_empty = (wr_ptr_reg == rd_ptr_reg);
  assign cut_len    = len[in_slot*LW+:LW];
  assign cut_free   = fifo_empty && !cut_active_reg && !run_active_reg;
  assign cut_start  = in_valid && !in_result && in_first && cut_free &&
                      (inj_req == {NS{1'b0}}) && slot_cut_ok[in_slot];

  // A beat goes straight to element 0 in this cycle
  assign straight   = (cut_start && slot_straight[in_slot]) ||
                      (cut_active_reg && (cut_delay_reg == 2'd0) && in_valid && !in_result &&
                       !in_first);
  assign cut_beat   = cut_start || (cut_active_reg && in_valid && !in_result && !in_first);
  assign cut_delay  = cut_start ? cut_wait : cut_delay_reg;
  assign cut_last   = in_last || (cut_start ? (cut_len == {{(LW - 1) {1'b0}}, 1'b1}) :
                                            (cut_left_reg == {{(LW - 1) {1'b0}}, 1'b1}));

  always @(posedge clk) begin
    if (!rst_n) begin
      cut_active_reg <= 1'b0;
      cut_left_reg   <= {LW{1'b0}};
      cut_delay_reg  <= 2'd0;
    end else begin
      if (cut_start) begin
        cut_active_reg <= !cut_last;
        cut_left_reg   <= cut_len - 1'b1;
        cut_delay_reg  <= cut_wait;
      end else if (cut_beat) begin
        cut_active_reg <= !cut_last;
        cut_left_reg   <= cut_left_reg - 1'b1;
      end else begin
        cut_active_reg <= 1'b0;
      end
    end
  end

  // Delay line. A beat waits in stage 0 for one cycle and moves on to stage 1
  // only when it waits two.
  always @(posedge clk) begin
    if (!rst_n) begin
      line_valid_reg <= 2'b00;
    end else begin
      line_valid_reg <= {line_valid_reg[0] && line_two_reg, cut_beat && (cut_delay != 2'd0)};
    end
  end

  always @(posedge clk) begin
    line_two_reg   <= (cut_delay == 2'd2);
    line_slot_reg  <= {line_slot_reg[0], in_slot};
    line_first_reg <= {line_first_reg[0], cut_start};
    line_last_reg  <= {line_last_reg[0], cut_last};
    line_b_reg[0]  <= in_b;
    line_b_reg[1]  <= line_b_reg[0];
    line_n_reg[0]  <= in_n;
    line_n_reg[1]  <= line_n_reg[0];
    line_t_reg[0]  <= in_t;
    line_t_reg[1]  <= line_t_reg[0];
  end

  // PUSH
  // Result rows leave the ring at the taps and are never pushed. B and N are
  // written with the beat and T two cycles later, as the elements pass them.
  assign push = in_valid && !in_result && !cut_beat;

  // A row in the FIFO starts with a first beat, after a last beat, or after a
  // cycle without a push. A row that stops without its last beat gets its
  // last flag when the next row starts or the beats stop, so that every row
  // held has one descriptor and ends.
  assign frag_start = push && (in_first || !open_reg);
  assign frag_close = open_reg && (!push || in_first);

  always @(posedge clk) begin
    if (!rst_n || fifo_bad_reg) begin
      open_reg <= 1'b0;
    end else begin
      open_reg <= push ? !in_last : 1'b0;
    end
  end

  // The parity is formed from the pushed flags. Closing a fragment sets a
  // last flag that was pushed clear, so it writes the inverse of the parity
  // that was pushed rather than one formed from the stored entry.
  assign push_parity = in_last ^ frag_start ^ in_slot;

  always @(posedge clk) begin
    if (frag_close) begin
      flag_reg[wr_ptr_reg-1'b1][F_LAST]   <= 1'b1;
      flag_reg[wr_ptr_reg-1'b1][F_PARITY] <= !push_parity_reg;
    end
    if (push) begin
      flag_reg[wr_ptr_reg] <= {push_parity, in_last, frag_start, in_slot};
    end
  end

  always @(posedge clk) begin
    if (push) begin
      push_parity_reg <= push_parity;
    end
  end

  // The head entry may be closed in the cycle it is read
  assign head_slot  = flag_reg[rd_ptr_reg][F_SLOT];
  assign head_first = flag_reg[rd_ptr_reg][F_FIRST];
  assign head_last  = flag_reg[rd_ptr_reg][F_LAST] ||
                      (frag_close && (rd_ptr_reg == wr_ptr_reg - 1'b1));

  ozp_ram_2p #(
      .DEPTH(DEPTH),
      .WIDTH(128),
      .AW   (AW)
  ) u_bn_ram (
      .clk    (clk),
      .wr_en  (push),
      .wr_addr(wr_ptr_reg),
      .wr_data({in_b, in_n}),
      .rd_en  (pop),
      .rd_addr(rd_ptr_reg),
      .rd_data(bn_rd_data)
  );

  ozp_ram_2p #(
      .DEPTH(DEPTH),
      .WIDTH(64),
      .AW   (AW)
  ) u_t_ram (
      .clk    (clk),
      .wr_en  (t_push_reg[1]),
      .wr_addr(t_wr_ptr_reg[1]),
      .wr_data(in_t),
      .rd_en  (t_pop_reg[1]),
      .rd_addr(t_rd_ptr_reg[1]),
      .rd_data(t_rd_data)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      t_push_reg <= 2'b00;
      t_pop_reg  <= 2'b00;
      t_wrap_reg <= 3'b000;
    end else begin
      t_push_reg <= {t_push_reg[0], push};
      t_pop_reg  <= {t_pop_reg[0], pop};
      t_wrap_reg <= {t_wrap_reg[1:0], issue && (issue_src == SRC_WRAP)};
    end
  end

  always @(posedge clk) begin
    t_wr_ptr_reg[0] <= wr_ptr_reg;
    t_wr_ptr_reg[1] <= t_wr_ptr_reg[0];
    t_rd_ptr_reg[0] <= rd_ptr_reg;
    t_rd_ptr_reg[1] <= t_rd_ptr_reg[0];
  end

  // Row descriptors, one per row held. A slot has at most one row waiting
  // here at a time, so eight entries leave room for rows being drained and
  // for rows cut short by a fault.
  ozp_fifo #(
      .WIDTH(1),
      .DEPTH(8),
      .AW   (3)
  ) u_desc (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (fifo_bad_reg),
      .in_valid (frag_start),
      .in_ready (desc_ready),
      .in_data  (in_slot),
      .out_valid(desc_valid),
      .out_ready(desc_pop),
      .out_data (desc_slot),
      .count    (desc_count)
  );

  // ROW ARBITRATION
  // Element 0 takes whole rows, in round robin between the wrap FIFO and the
  // first rows of the two slots. A picked row reaches element 0 two cycles
  // later.
  assign req  = {inj_req, desc_valid};
  assign pick = !run_active_reg && pick_ok && (req != {NREQ{1'b0}});

  ozp_rr_arb #(
      .N (NREQ),
      .NW(2)
  ) u_arb (
      .clk     (clk),
      .rst_n   (rst_n),
      .req     (req),
      .advance (pick),
      .grant   (grant),
      .grant_id(grant_id)
  );

  assign desc_pop = pick && grant[0];
  // A queued row is issued beat by beat with the flags each beat was pushed
  // with, and never beyond the beats held.
  assign fifo_ready = !fifo_empty;
  assign issue_src = run_active_reg ? run_src_reg : grant_id;
  assign issue = (run_active_reg && ((run_src_reg != SRC_WRAP) || fifo_ready)) || pick;
  assign issue_slot = (issue_src == SRC_WRAP) ? head_slot : run_active_reg ? run_slot_reg :
                      (grant_id == 2'd2);
  assign issue_left = run_active_reg ? run_left_reg : len[pick_slot*LW+:LW];
  assign issue_last = (issue_left == {{(LW - 1) {1'b0}}, 1'b1}) ||
                      ((issue_src == SRC_WRAP) && head_last);
  assign pop = issue && (issue_src == SRC_WRAP);

  genvar s;
  generate
    for (s = 0; s < NS; s = s + 1) begin : g_inj
      assign inj_rd[s]    = issue && (issue_src == s + 1);
      assign inj_start[s] = pick && grant[s+1];
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n || fifo_bad_reg) begin
      run_active_reg <= 1'b0;
      run_src_reg    <= 2'd0;
      run_slot_reg   <= 1'b0;
      run_left_reg   <= {LW{1'b0}};
    end else if (issue) begin
      run_active_reg <= !issue_last;
      run_src_reg    <= issue_src;
      run_slot_reg   <= issue_slot;
      run_left_reg   <= issue_left - 1'b1;
    end
  end

  // POINTERS AND OCCUPANCY
  always @(posedge clk) begin
    if (!rst_n || fifo_bad_reg) begin
      wr_ptr_reg <= {AW{1'b0}};
      rd_ptr_reg <= {AW{1'b0}};
      for (k = 0; k < NS; k = k + 1) begin
        slot_count_reg[k] <= {(AW + 1) {1'b0}};
      end
    end else begin
      if (push) begin
        wr_ptr_reg <= wr_ptr_reg + 1'b1;
      end
      if (pop) begin
        rd_ptr_reg <= rd_ptr_reg + 1'b1;
      end
      for (k = 0; k < NS; k = k + 1) begin
        slot_count_reg[k] <= slot_count_reg[k] + {{AW{1'b0}}, push && (in_slot == k[0])} -
                             {{AW{1'b0}}, pop && (issue_slot == k[0])};
      end
    end
  end

  // FIFO CONSISTENCY
  // The two slot counts must add up to the entries between the pointers, a
  // queued row must never wait long for a beat or a held beat for its row,
  // and every entry must match its parity when it is read. A picked row must
  // also start at the head entry, with the slot of its descriptor. Any
  // failure means a pointer, a count, an entry or a descriptor was upset.
  // The FIFO is then emptied and both slots report a detection, because the
  // entries can no longer be told apart by slot and a flush of one slot
  // would leave the FIFO stuck for the other.
  assign head_parity_bad = pop && (^flag_reg[rd_ptr_reg]);
  assign head_desc_bad   = desc_pop && (!head_first || (head_slot != desc_slot));

  assign held_sum = {1'b0, slot_count_reg[0]} + {1'b0, slot_count_reg[1]};
  assign held_ptr = {1'b0, wr_ptr_reg - rd_ptr_reg};
  assign held_bad = (held_sum != {1'b0, held_ptr});
  assign stalled  = (run_active_reg && (run_src_reg == SRC_WRAP) && fifo_empty) ||
                    (!fifo_empty && !desc_valid && !(run_active_reg && (run_src_reg == SRC_WRAP)));

  always @(posedge clk) begin
    if (!rst_n || fifo_bad_reg) begin
      stall_reg    <= {STALL_W{1'b0}};
      head_bad_reg <= 1'b0;
      fifo_bad_reg <= 1'b0;
    end else begin
      stall_reg    <= stalled ? stall_reg + 1'b1 : {STALL_W{1'b0}};
      head_bad_reg <= head_parity_bad || head_desc_bad;
      fifo_bad_reg <= held_bad || (stall_reg == STALL_LIMIT) || head_bad_reg;
    end
  end

  // ENTRY OCCUPANCY AND CHAIN GAPS
  ozp_mont_wrap_entry #(
      .NUM_PE(NUM_PE)
  ) u_entry (
      .clk          (clk),
      .rst_n        (rst_n),
      .len          (len),
      .cut_start    (cut_start),
      .in_slot      (in_slot),
      .pick         (pick),
      .grant_id     (grant_id),
      .grant_wrap   (grant[0]),
      .desc_slot    (desc_slot),
      .issue        (issue),
      .slot_cut_ok  (slot_cut_ok),
      .slot_straight(slot_straight),
      .cut_wait     (cut_wait),
      .pick_ok      (pick_ok),
      .pick_slot    (pick_slot)
  );

  // BEAT ASSEMBLY
  always @(posedge clk) begin
    if (!rst_n) begin
      beat_valid_reg <= 1'b0;
      out_valid_reg  <= 1'b0;
    end else begin
      beat_valid_reg <= issue;
      out_valid_reg  <= beat_valid_reg;
    end
  end

  always @(posedge clk) begin
    beat_src_reg   <= issue_src;
    beat_slot_reg  <= issue_slot;
    beat_first_reg <= (issue_src == SRC_WRAP) ? head_first : !run_active_reg;
    beat_last_reg  <= issue_last;
    out_slot_reg   <= beat_slot_reg;
    out_first_reg  <= beat_first_reg;
    out_last_reg   <= beat_last_reg;
    out_b_reg      <= sel_b;
    out_n_reg      <= sel_n;
    t_out_reg      <= t_wrap_reg[2] ? t_rd_data : 64'd0;
  end

  // A first row starts from T = 0
  always @(*) begin
    sel_b = bn_rd_data[127:64];
    sel_n = bn_rd_data[63:0];
    if (beat_src_reg != SRC_WRAP) begin
      sel_b = inj_b[beat_slot_reg*64+:64];
      sel_n = inj_n[beat_slot_reg*64+:64];
    end
  end

  // Cut beats, straight or from the delay line. The occupancy count never
  // lets two of them meet, and the straight beat is tested last because its
  // select arrives last.
  always @(*) begin
    cut_out_valid = 1'b0;
    out_src       = out_valid_reg ? OS_REG : OS_NONE;
    cut_out_slot  = line_slot_reg[0];
    cut_out_first = line_first_reg[0];
    cut_out_last  = line_last_reg[0];
    cut_out_b     = line_b_reg[0];
    cut_out_n     = line_n_reg[0];
    if (line_valid_reg[1]) begin
      cut_out_valid = 1'b1;
      out_src       = OS_CUT2;
      cut_out_slot  = line_slot_reg[1];
      cut_out_first = line_first_reg[1];
      cut_out_last  = line_last_reg[1];
      cut_out_b     = line_b_reg[1];
      cut_out_n     = line_n_reg[1];
    end else if (line_valid_reg[0] && !line_two_reg) begin
      cut_out_valid = 1'b1;
      out_src       = OS_CUT1;
    end
    if (straight) begin
      cut_out_valid = 1'b1;
      out_src       = OS_CUT0;
      cut_out_slot  = in_slot;
      cut_out_first = cut_start;
      cut_out_last  = cut_last;
      cut_out_b     = in_b;
      cut_out_n     = in_n;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      out_src_reg[0] <= OS_NONE;
      out_src_reg[1] <= OS_NONE;
    end else begin
      out_src_reg[0] <= out_src;
      out_src_reg[1] <= out_src_reg[0];
    end
  end

  // T words follow their beats by two cycles, through the same delay
  always @(*) begin
    case (out_src_reg[1])
      OS_CUT0: cut_out_t = in_t;
      OS_CUT1: cut_out_t = line_t_reg[0];
      OS_CUT2: cut_out_t = line_t_reg[1];
      default: cut_out_t = t_out_reg;
    endcase
  end

  assign out_valid = cut_out_valid || out_valid_reg;
  assign out_slot  = cut_out_valid ? cut_out_slot : out_slot_reg;
  assign out_first = cut_out_valid ? cut_out_first : out_first_reg;
  assign out_last  = cut_out_valid ? cut_out_last : out_last_reg;
  assign out_b     = cut_out_valid ? cut_out_b : out_b_reg;
  assign out_n     = cut_out_valid ? cut_out_n : out_n_reg;
  assign out_t     = cut_out_t;

  // BEAT COUNTS
  // Every row that leaves the last element for element 0, and every row that
  // enters element 0, carries exactly len beats, the first and the last
  // flagged. The beats are sampled one cycle late, off the entry path. A
  // killed slot's rows may be cut short, so its counts are held cleared.
  always @(posedge clk) begin
    if (!rst_n) begin
      entry_valid_reg <= 1'b0;
      head_valid_reg  <= 1'b0;
    end else begin
      entry_valid_reg <= in_valid && !in_result;
      head_valid_reg  <= out_valid;
    end
  end

  always @(posedge clk) begin
    entry_slot_reg  <= in_slot;
    entry_first_reg <= in_first;
    entry_last_reg  <= in_last;
    head_slot_reg   <= out_slot;
    head_first_reg  <= out_first;
    head_last_reg   <= out_last;
  end

  // A first beat must open a row and a last beat must be its len-th
  function automatic row_beat_bad;
    input first;
    input last;
    input open;
    input [LW-1:0] beats;
    input [LW-1:0] length;
    reg [LW-1:0] count;
    begin
      count        = first ? {{(LW - 1) {1'b0}}, 1'b1} : beats + 1'b1;
      row_beat_bad = (first == open) || (last != (count == length));
    end
  endfunction

  always @(*) begin
    for (k = 0; k < NS; k = k + 1) begin
      beat_bad[k] = (entry_valid_reg && (entry_slot_reg == k[0]) &&
                     row_beat_bad(entry_first_reg, entry_last_reg, entry_open_reg[k],
                                  entry_beats_reg[k], len[k*LW+:LW])) ||
                    (head_valid_reg && (head_slot_reg == k[0]) &&
                     row_beat_bad(head_first_reg, head_last_reg, head_open_reg[k],
                                  head_beats_reg[k], len[k*LW+:LW]));
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      entry_open_reg <= {NS{1'b0}};
      head_open_reg  <= {NS{1'b0}};
      for (k = 0; k < NS; k = k + 1) begin
        entry_beats_reg[k] <= {LW{1'b0}};
        head_beats_reg[k]  <= {LW{1'b0}};
      end
    end else begin
      for (k = 0; k < NS; k = k + 1) begin
        if (kill[k]) begin
          entry_open_reg[k]  <= 1'b0;
          entry_beats_reg[k] <= {LW{1'b0}};
        end else if (entry_valid_reg && (entry_slot_reg == k[0])) begin
          entry_open_reg[k]  <= !entry_last_reg;
          entry_beats_reg[k] <= entry_first_reg ? {{(LW - 1) {1'b0}}, 1'b1} :
                                entry_beats_reg[k] + 1'b1;
        end
        if (kill[k]) begin
          head_open_reg[k]  <= 1'b0;
          head_beats_reg[k] <= {LW{1'b0}};
        end else if (head_valid_reg && (head_slot_reg == k[0])) begin
          head_open_reg[k]  <= !head_last_reg;
          head_beats_reg[k] <= head_first_reg ? {{(LW - 1) {1'b0}}, 1'b1} :
                               head_beats_reg[k] + 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      det_reg <= {NS{1'b0}};
    end else begin
      det_reg <= (beat_bad & ~kill) | {NS{fifo_bad_reg}};
    end
  end

  assign det = det_reg;

  // SLOT OCCUPANCY
  generate
    for (s = 0; s < NS; s = s + 1) begin : g_holds
      assign holds[s] = (slot_count_reg[s] != {(AW + 1) {1'b0}}) ||
                        (run_active_reg && (run_slot_reg == s)) ||
                        (beat_valid_reg && (beat_slot_reg == s)) ||
                        (out_valid_reg && (out_slot_reg == s)) ||
                        (line_valid_reg[0] && (line_slot_reg[0] == s)) ||
                        (line_valid_reg[1] && (line_slot_reg[1] == s));
    end
  endgenerate

endmodule
