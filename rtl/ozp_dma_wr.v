// Write side of the memory master: result stores through the staging buffer and completion writes.
`include "ozp_defs.vh"

module ozp_dma_wr (
    input wire clk,
    input wire rst_n,

    // AXI WRITE CHANNELS
    output wire                   m_axi_awvalid,
    input  wire                   m_axi_awready,
    output wire [`OZP_AXI_AW-1:0] m_axi_awaddr,
    output wire [            7:0] m_axi_awlen,
    output wire                   m_axi_wvalid,
    input  wire                   m_axi_wready,
    output wire [`OZP_AXI_DW-1:0] m_axi_wdata,
    output wire [`OZP_AXI_SW-1:0] m_axi_wstrb,
    output wire                   m_axi_wlast,
    input  wire                   m_axi_bvalid,
    output wire                   m_axi_bready,
    input  wire [            1:0] m_axi_bresp,

    // COMPLETIONS
    input  wire                   cpl_req_valid,
    output wire                   cpl_req_ready,
    input  wire [`OZP_AXI_AW-1:0] cpl_req_addr,
    input  wire [`OZP_AXI_DW-1:0] cpl_req_data,
    output wire                   cpl_rsp_valid,
    output wire                   cpl_rsp_err,
    output wire                   cpl_busy,

    // RESULT STORES
    input  wire                    st_req_valid,
    output wire                    st_req_ready,
    input  wire [  `OZP_CTX_W-1:0] st_req_ctx,
    input  wire [`OZP_SADDR_W-1:0] st_req_src,
    input  wire [  `OZP_LEN_W-1:0] st_req_words,
    input  wire [ `OZP_AXI_AW-1:0] st_req_haddr,
    input  wire                    st_req_haddr_par,
    input  wire [             9:0] st_req_bytes,
    input  wire [    `OZP_RES_W:0] st_req_res,     // {valid, residue}
    output wire                    st_rsp_valid,
    output wire [  `OZP_CTX_W-1:0] st_rsp_ctx,
    output wire [             1:0] st_rsp_status,
    output wire [`OZP_NUM_CTX-1:0] st_released,
    output wire                    store_busy,
    output wire [  `OZP_CTX_W-1:0] store_ctx,
    input  wire [`OZP_NUM_CTX-1:0] ctx_drop,

    // STAGING READS
    output wire                    rd_valid,
    input  wire                    rd_taken,
    output wire [`OZP_SADDR_W-1:0] rd_addr,
    input  wire                    srsp_valid,
    input  wire [ `OZP_WORD_W-1:0] srsp_data,
    input  wire                    srsp_ded,

    // BURST PULSES
    output wire [`OZP_NUM_CTX-1:0] aw_burst,

    // STAGING DETECTIONS
    output wire [`OZP_NUM_CTX-1:0] res_err,
    output wire [`OZP_NUM_CTX-1:0] stage_ded,
    output wire [             1:0] stage_sec    // staged words corrected this cycle
);

  localparam NC = `OZP_NUM_CTX;
  localparam CW = `OZP_CTX_W;
  localparam SA = `OZP_SADDR_W;
  localparam LW = `OZP_LEN_W;
  localparam WW = `OZP_WORD_W;
  localparam DW = `OZP_AXI_DW;
  localparam SW = `OZP_AXI_SW;
  localparam BEAT_AW = `OZP_AXI_AW - 4;
  localparam STAGE_DEPTH = 64;
  localparam STAGE_AW = 6;
  localparam ORDER_DEPTH = 8;  // write bursts between AW load and B
  localparam ORDER_AW = 3;
  localparam RES_W = `OZP_RES_W;
  localparam DIGIT_W = RES_W + 2;
  localparam ACC_W = RES_W + 9;  // 127 digit sums without overflow

  localparam [2:0] S_IDLE = 3'd0;
  localparam [2:0] S_FILL = 3'd1;
  localparam [2:0] S_CHECK = 3'd2;
  localparam [2:0] S_READY = 3'd3;
  localparam [2:0] S_SEND = 3'd4;

  // STORE DECODE
  wire [10:0] span_last;
  wire [6:0] beats_new;
  wire [7:0] data_words_new;
  wire [2:0] pad_new;
  wire [4:0] offset_new;
  wire [LW-1:0] skip_new;

  assign span_last = {7'd0, st_req_haddr[3:0]} + {1'b0, st_req_bytes} - 11'd1;
  assign beats_new = (st_req_bytes == 10'd0) ? 7'd0 : span_last[10:4] + 7'd1;
  assign data_words_new = {1'b0, st_req_bytes[9:3]} + {7'd0, |st_req_bytes[2:0]};
  assign pad_new = 3'd0 - st_req_bytes[2:0];
  assign offset_new = 5'd16 + {2'd0, pad_new} - {1'b0, st_req_haddr[3:0]};
  assign skip_new       = ({1'b0, st_req_words} > data_words_new) ?
      (st_req_words - data_words_new[LW-1:0]) : {LW{1'b0}};

  // STORE STATE
  reg  [         2:0] state_reg;
  reg  [      CW-1:0] ctx_reg;
  reg  [         3:0] head_reg;  // lane of the first byte
  reg  [         3:0] tail_reg;  // lane of the last byte
  reg  [         3:0] offset_reg;  // window offset of a beat
  reg                 prime_reg;  // one group is consumed before the first beat
  reg                 check_step_reg;
  reg  [         6:0] beats_reg;
  reg  [      LW-1:0] rd_left_reg;
  reg  [      SA-1:0] rd_addr_reg;
  reg  [      LW-1:0] rsp_left_reg;
  reg  [      LW-1:0] skip_left_reg;
  reg  [STAGE_AW-1:0] fill_index_reg;
  reg                 ded_reg;
  reg  [ BEAT_AW-1:0] aw_addr_reg;
  reg  [         6:0] aw_left_reg;
  reg  [         6:0] w_left_reg;
  reg                 w_first_reg;
  reg                 b_err_reg;
  reg  [      DW-1:0] carry_reg;
  reg                 rsp_valid_reg;
  reg  [      CW-1:0] rsp_ctx_reg;
  reg  [         1:0] rsp_status_reg;

  wire                st_fire;
  wire                drop;
  wire                group_poison;
  wire                residue_ok;
  wire                fill_over;
  wire                finish;
  reg  [         1:0] finish_status;
  reg                 check_poison_reg;  // a command or realignment check failed in this store

  assign st_req_ready = (state_reg == S_IDLE);
  assign st_fire      = rst_n && st_req_valid && st_req_ready;
  assign drop         = ctx_drop[ctx_reg];
  assign store_busy   = (state_reg != S_IDLE);
  assign store_ctx    = ctx_reg;

  // STAGING READS
  assign rd_valid     = (state_reg == S_FILL) && (rd_left_reg != {LW{1'b0}});
  assign rd_addr      = rd_addr_reg;
  assign fill_over    = (state_reg == S_FILL) && (rsp_left_reg == {LW{1'b0}});

  // COMPLETION STATE
  reg                   cpl_busy_reg;
  reg                   cpl_wait_reg;  // accepted, AW not yet issued
  reg [`OZP_AXI_AW-1:0] cpl_addr_reg;
  reg [         DW-1:0] cpl_data_reg;
  reg                   cpl_rsp_valid_reg;
  reg                   cpl_rsp_err_reg;
  reg                   cpl_addr_par_reg;
  reg                   cpl_bad_reg;  // the record's address or AW failed parity

  assign cpl_req_ready = !cpl_busy_reg;
  assign cpl_busy      = cpl_busy_reg;

  // AW ARBITRATION
  // The AW register is loaded only when empty, so the release decision below
  // depends on ctx_drop and state alone and never on awready.
  reg  [            3:0] out_count_reg;  // AW loaded, B not yet seen
  reg                    aw_valid_reg;
  reg  [`OZP_AXI_AW-1:0] aw_addr_out_reg;
  reg  [            7:0] aw_len_reg;
  reg                    aw_cpl_reg;
  reg                    aw_last_reg;
  wire [            8:0] room_4k;
  wire [            4:0] burst_cap;
  wire [            6:0] burst_beats;
  reg                    store_first_reg;  // the store wins a tie with a completion
  wire                   release_ready;  // first AW of a store, before its drop
  wire                   send_ready;
  wire                   store_aw_req;
  wire                   aw_open;
  wire                   store_wins;
  wire                   aw_cpl;
  wire                   aw_load;
  wire                   aw_store;
  wire                   aw_fire;
  wire                   commit;

  assign room_4k = 9'd256 - {1'b0, aw_addr_reg[7:0]};
  assign burst_cap = (room_4k < 9'd16) ? room_4k[4:0] : 5'd16;
  assign burst_beats = (aw_left_reg < {2'd0, burst_cap}) ? aw_left_reg : {2'd0, burst_cap};
  assign release_ready = (state_reg == S_READY) && !group_poison && (beats_reg != 7'd0);
  assign send_ready = (state_reg == S_SEND) && (aw_left_reg != 7'd0);
  assign store_aw_req = (release_ready && !drop) || send_ready;
  assign aw_open = !aw_valid_reg && (out_count_reg != ORDER_DEPTH[3:0]);
  assign store_wins = aw_open && (!cpl_wait_reg || store_first_reg);
  assign aw_store = store_wins && store_aw_req;
  assign aw_cpl = aw_open && cpl_wait_reg && !(store_aw_req && store_first_reg);
  assign aw_load = aw_store || aw_cpl;
  assign aw_fire = rst_n && m_axi_awvalid && m_axi_awready;
  assign commit = store_wins && release_ready && !drop;

  // Round robin of two, the winner goes last
  always @(posedge clk) begin
    if (!rst_n) begin
      store_first_reg <= 1'b0;
    end else if (aw_load) begin
      store_first_reg <= aw_cpl;
    end
  end

  reg                    aw_par_reg;
  wire [`OZP_AXI_AW-1:0] aw_addr_new;
  wire [            7:0] aw_len_new;
  wire                   aw_last_new;
  wire                   aw_bad;

  assign aw_addr_new = aw_cpl ? cpl_addr_reg : {aw_addr_reg, 4'h0};
  assign aw_len_new  = aw_cpl ? 8'd0 : {1'b0, burst_beats - 7'd1};
  assign aw_last_new = !aw_cpl && (aw_left_reg == burst_beats);
  assign aw_bad      = aw_valid_reg && (^{aw_addr_out_reg, aw_len_reg, aw_cpl_reg, aw_last_reg} != aw_par_reg);

  always @(posedge clk) begin
    if (!rst_n) begin
      aw_valid_reg    <= 1'b0;
      aw_addr_out_reg <= {`OZP_AXI_AW{1'b0}};
      aw_len_reg      <= 8'd0;
      aw_cpl_reg      <= 1'b0;
      aw_last_reg     <= 1'b0;
      aw_par_reg      <= 1'b0;
    end else if (aw_load) begin
      aw_valid_reg    <= 1'b1;
      aw_cpl_reg      <= aw_cpl;
      aw_addr_out_reg <= aw_addr_new;
      aw_len_reg      <= aw_len_new;
      aw_last_reg     <= aw_last_new;
      aw_par_reg      <= ^{aw_addr_new, aw_len_new, aw_cpl, aw_last_new};
    end else if (m_axi_awready) begin
      aw_valid_reg <= 1'b0;
    end
  end

  assign m_axi_awvalid = aw_valid_reg;
  assign m_axi_awaddr  = aw_addr_out_reg;
  assign m_axi_awlen   = aw_len_reg;

  // W AND B ORDER
  // Both queues are pushed at the AW handshake, so no W beat leaves before its AW.
  wire              wq_valid;
  wire              wq_cpl;
  wire [       3:0] wq_len;
  wire              wq_pop;
  wire              bq_valid;
  wire              bq_cpl;
  wire              bq_last;
  wire              b_fire;
  wire              unused_wq_ready;
  wire              unused_bq_ready;
  wire [ORDER_AW:0] unused_wq_count;
  wire [ORDER_AW:0] unused_bq_count;

  ozp_fifo #(
      .WIDTH(5),
      .DEPTH(ORDER_DEPTH),
      .AW   (ORDER_AW)
  ) u_w_order (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (1'b0),
      .in_valid (aw_fire),
      .in_ready (unused_wq_ready),
      .in_data  ({aw_cpl_reg, aw_len_reg[3:0]}),
      .out_valid(wq_valid),
      .out_ready(wq_pop),
      .out_data ({wq_cpl, wq_len}),
      .count    (unused_wq_count)
  );

  ozp_fifo #(
      .WIDTH(2),
      .DEPTH(ORDER_DEPTH),
      .AW   (ORDER_AW)
  ) u_b_order (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (1'b0),
      .in_valid (aw_fire),
      .in_ready (unused_bq_ready),
      .in_data  ({aw_cpl_reg, aw_last_reg}),
      .out_valid(bq_valid),
      .out_ready(b_fire),
      .out_data ({bq_cpl, bq_last}),
      .count    (unused_bq_count)
  );

  assign m_axi_bready = bq_valid;
  assign b_fire       = m_axi_bvalid && bq_valid;

  always @(posedge clk) begin
    if (!rst_n) begin
      out_count_reg <= 4'd0;
    end else begin
      out_count_reg <= out_count_reg + {3'd0, aw_load} - {3'd0, b_fire};
    end
  end

  // PACKER
  // Stage words come top word first. A group is the next sixteen bytes of the
  // big-endian string, and a beat is sixteen bytes of the previous and current
  // group taken at the store's fixed offset.
  wire [  WW-1:0] head0;
  wire [  WW-1:0] head1;
  wire            head_ded;
  wire [     1:0] head_sec;
  wire [  DW-1:0] group;
  reg  [  DW-1:0] group_reg;  // decoded head, one load ahead of the beat
  reg             group_bad_reg;  // group_reg holds an uncorrectable word
  reg             poison_reg;  // an uncorrectable word has been loaded
  wire            group_load;
  wire            carry_load;
  wire [2*DW-1:0] window;
  wire [2*DW-1:0] window_shifted;
  wire [  SW-1:0] first_lanes;
  wire [  SW-1:0] last_lanes;
  wire [  SW-1:0] beat_strb;
  wire [  DW-1:0] beat_mask;
  wire [  DW-1:0] beat_data;
  genvar b;

  generate
    for (b = 0; b < 8; b = b + 1) begin : g_swap
      assign group[8*b+:8]    = head0[8*(7-b)+:8];
      assign group[64+8*b+:8] = head1[8*(7-b)+:8];
    end
    for (b = 0; b < SW; b = b + 1) begin : g_mask
      assign beat_mask[8*b+:8] = {8{beat_strb[b]}};
    end
  endgenerate

  assign window         = {group_reg, carry_reg};
  assign window_shifted = window >> {offset_reg, 3'b000};
  assign first_lanes    = w_first_reg ? (16'hffff << head_reg) : 16'hffff;
  assign last_lanes     = (w_left_reg == 7'd1) ? (16'hffff >> (4'd15 - tail_reg)) : 16'hffff;
  assign beat_strb      = first_lanes & last_lanes & {SW{!group_poison}};
  assign beat_data      = window_shifted[DW-1:0] & beat_mask;

  wire          unused_window = &{1'b0, window_shifted[2*DW-1:DW], m_axi_bresp[0]};

  // W CHANNEL
  reg           w_valid_reg;
  reg  [DW-1:0] w_data_reg;
  reg  [SW-1:0] w_strb_reg;
  reg           w_last_reg;
  reg  [   3:0] w_count_reg;  // beat within the burst
  reg  [SW-1:0] w_par_reg;  // byte parity of w_data_reg
  reg           w_strb_par_reg;
  reg           w_cpl_reg;
  wire          w_load;
  wire          w_store;
  wire          w_burst_end;
  wire [SW-1:0] beat_par;
  wire [SW-1:0] cpl_par;
  wire [SW-1:0] w_data_par;
  wire          w_bad;

  generate
    for (b = 0; b < SW; b = b + 1) begin : g_byte_par
      assign beat_par[b]   = ^beat_data[8*b+:8];
      assign cpl_par[b]    = ^cpl_data_reg[8*b+:8];
      assign w_data_par[b] = ^w_data_reg[8*b+:8];
    end
  endgenerate

  assign w_load      = (!w_valid_reg || m_axi_wready) && wq_valid;
  assign w_store     = w_load && !wq_cpl;
  assign w_burst_end = wq_cpl || (w_count_reg == wq_len);
  assign wq_pop      = w_load && w_burst_end;

  always @(posedge clk) begin
    if (!rst_n) begin
      w_valid_reg <= 1'b0;
      w_data_reg  <= {DW{1'b0}};
      w_strb_reg  <= {SW{1'b0}};
      w_last_reg  <= 1'b0;
      w_count_reg <= 4'd0;
    end else if (w_load) begin
      w_valid_reg <= 1'b1;
      w_last_reg  <= w_burst_end;
      w_count_reg <= w_burst_end ? 4'd0 : w_count_reg + 4'd1;
      w_cpl_reg   <= wq_cpl;
      if (wq_cpl) begin
        w_data_reg     <= cpl_data_reg;
        w_strb_reg     <= {SW{1'b1}};
        w_par_reg      <= cpl_par;
        w_strb_par_reg <= 1'b0;
      end else begin
        w_data_reg     <= beat_data;
        w_strb_reg     <= beat_strb;
        w_par_reg      <= beat_par;
        w_strb_par_reg <= ^beat_strb;
      end
    end else if (m_axi_wready) begin
      w_valid_reg    <= 1'b0;
      w_data_reg     <= {DW{1'b0}};
      w_strb_reg     <= {SW{1'b0}};
      w_last_reg     <= 1'b0;
      w_par_reg      <= {SW{1'b0}};
      w_strb_par_reg <= 1'b0;
      w_cpl_reg      <= 1'b0;
    end
  end

  // The output beat is checked in the cycle it is offered and its strobes are
  // cleared on a mismatch, because a flip of the W register cannot be caught
  // earlier. A result beat also loses its strobes once the store is poisoned,
  // which covers a beat formed in the cycle of a flip further up.
  assign w_bad = w_valid_reg && ((w_data_par != w_par_reg) || (^w_strb_reg != w_strb_par_reg));

  assign m_axi_wvalid = w_valid_reg;
  assign m_axi_wdata  = w_data_reg;
  assign m_axi_wstrb  = w_strb_reg & {SW{!w_bad && (w_cpl_reg ? !cpl_bad_reg : !check_poison_reg)}};
  assign m_axi_wlast  = w_last_reg;

  // GROUP LOADS
  // The first load takes the top group before any beat. With a prime the
  // second load moves it into the carry, as every load during the burst does.
  assign group_load   = ((state_reg == S_CHECK) && (!check_step_reg || prime_reg)) || w_store;
  assign carry_load   = ((state_reg == S_CHECK) && check_step_reg && prime_reg) || w_store;
  assign group_poison = group_bad_reg || poison_reg || check_poison_reg;

  // Every byte of the decoded group and of the carry keeps its parity, and
  // both registers are checked in every cycle.
  reg  [SW-1:0] group_par_reg;
  reg  [SW-1:0] carry_par_reg;
  wire [SW-1:0] group_par;
  wire [SW-1:0] group_reg_par;
  wire [SW-1:0] carry_reg_par;
  wire          realign_bad;

  generate
    for (b = 0; b < SW; b = b + 1) begin : g_group_par
      assign group_par[b]     = ^group[8*b+:8];
      assign group_reg_par[b] = ^group_reg[8*b+:8];
      assign carry_reg_par[b] = ^carry_reg[8*b+:8];
    end
  endgenerate

  assign realign_bad = (group_reg_par != group_par_reg) || (carry_reg_par != carry_par_reg);

  always @(posedge clk) begin
    if (!rst_n || finish) begin
      group_reg     <= {DW{1'b0}};
      group_par_reg <= {SW{1'b0}};
      group_bad_reg <= 1'b0;
      poison_reg    <= 1'b0;
    end else if (group_load) begin
      group_reg     <= group;
      group_par_reg <= group_par;
      group_bad_reg <= head_ded;
      poison_reg    <= group_poison;
    end
  end

  // STAGING BUFFER
  wire fill_valid;

  assign fill_valid = srsp_valid && (state_reg == S_FILL) && (skip_left_reg == {LW{1'b0}});

  ozp_dma_stage #(
      .DEPTH(STAGE_DEPTH),
      .AW   (STAGE_AW)
  ) u_stage (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (finish),
      .fill_valid(fill_valid),
      .fill_index(fill_index_reg),
      .fill_data (srsp_data),
      .shift     (group_load),
      .head0     (head0),
      .head1     (head1),
      .head_ded  (head_ded),
      .head_sec  (head_sec)
  );

  // STAGED RESIDUE
  // Every word read for the store, after correction, is summed mod 2^16 - 1
  // and compared with the residue that the sequencer sent with the request.
  // The digit sums are kept wide and folded once after the last word, so no
  // adder in the loop needs an end-around carry.
  reg  [DIGIT_W-1:0] digits_reg;
  reg                digits_valid_reg;
  reg  [  ACC_W-1:0] res_acc_reg;
  reg  [    RES_W:0] res_fold_reg;
  reg  [  RES_W-1:0] res_expected_reg;
  reg  [  RES_W-1:0] res_below_reg;  // expected minus one, for a folded sum past 2^16 - 1
  reg                res_zero_reg;  // expected is 0 or 2^16 - 1
  reg                res_valid_reg;
  wire               fold_zero;

  always @(posedge clk) begin
    if (!rst_n || st_fire) begin
      digits_reg       <= {DIGIT_W{1'b0}};
      digits_valid_reg <= 1'b0;
      res_acc_reg      <= {ACC_W{1'b0}};
      res_fold_reg     <= {(RES_W + 1) {1'b0}};
    end else begin
      digits_valid_reg <= srsp_valid && (state_reg == S_FILL);
      if (srsp_valid) begin
        digits_reg <= {2'b00, srsp_data[15:0]} + {2'b00, srsp_data[31:16]} +
            {2'b00, srsp_data[47:32]} + {2'b00, srsp_data[63:48]};
      end
      if (digits_valid_reg) begin
        res_acc_reg <= res_acc_reg + {{(ACC_W - DIGIT_W) {1'b0}}, digits_reg};
      end
      res_fold_reg <= {1'b0, res_acc_reg[RES_W-1:0]} +
          {{(2 * RES_W + 1 - ACC_W) {1'b0}}, res_acc_reg[ACC_W-1:RES_W]};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      res_expected_reg <= {RES_W{1'b0}};
      res_below_reg    <= {RES_W{1'b0}};
      res_zero_reg     <= 1'b0;
      res_valid_reg    <= 1'b0;
    end else if (st_fire) begin
      res_expected_reg <= st_req_res[RES_W-1:0];
      res_below_reg    <= st_req_res[RES_W-1:0] - {{(RES_W - 1) {1'b0}}, 1'b1};
      res_zero_reg     <= (&st_req_res[RES_W-1:0]) || (~|st_req_res[RES_W-1:0]);
      res_valid_reg    <= st_req_res[RES_W];
    end
  end

  assign fold_zero = (&res_fold_reg[RES_W-1:0]) || (~|res_fold_reg[RES_W-1:0]);
  // A request whose residue was never made valid fails, whatever it reads.
  assign residue_ok = res_valid_reg && (res_fold_reg[RES_W] ?
      (res_fold_reg[RES_W-1:0] == res_below_reg) :
      ((res_fold_reg[RES_W-1:0] == res_expected_reg) || (fold_zero && res_zero_reg)));

  // STORE END
  wire b_store_last;

  assign b_store_last = b_fire && !bq_cpl && bq_last;
  wire residue_end;

  assign residue_end = (state_reg == S_CHECK) && check_step_reg && !residue_ok;
  assign finish = (fill_over && ded_reg) || residue_end ||
      ((state_reg == S_READY) && (drop || group_poison || (beats_reg == 7'd0))) || b_store_last;

  // An uncorrectable staged word after release still ends with ECC, so the
  // sequencer waits for the fault manager instead of reporting OK.
  always @(*) begin
    if (state_reg == S_FILL) begin
      finish_status = `OZP_DST_ECC;
    end else if (state_reg == S_CHECK) begin
      finish_status = `OZP_DST_DROP;
    end else if (state_reg == S_READY) begin
      if (drop) finish_status = `OZP_DST_DROP;
      else if (group_poison) finish_status = `OZP_DST_ECC;
      else finish_status = `OZP_DST_OK;
    end else if (group_poison) begin
      finish_status = `OZP_DST_ECC;
    end else begin
      finish_status = (b_err_reg || m_axi_bresp[1]) ? `OZP_DST_BUS : `OZP_DST_OK;
    end
  end

  // STORE CONTROL
  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg      <= S_IDLE;
      ctx_reg        <= {CW{1'b0}};
      head_reg       <= 4'd0;
      tail_reg       <= 4'd0;
      offset_reg     <= 4'd0;
      prime_reg      <= 1'b0;
      check_step_reg <= 1'b0;
      beats_reg      <= 7'd0;
      rd_left_reg    <= {LW{1'b0}};
      rd_addr_reg    <= {SA{1'b0}};
      rsp_left_reg   <= {LW{1'b0}};
      skip_left_reg  <= {LW{1'b0}};
      fill_index_reg <= {STAGE_AW{1'b0}};
      ded_reg        <= 1'b0;
      aw_addr_reg    <= {BEAT_AW{1'b0}};
      aw_left_reg    <= 7'd0;
      w_left_reg     <= 7'd0;
      w_first_reg    <= 1'b0;
      b_err_reg      <= 1'b0;
    end else begin
      case (state_reg)
        S_IDLE: begin
          if (st_fire) begin
            state_reg <= S_FILL;
            ctx_reg <= st_req_ctx;
            head_reg <= st_req_haddr[3:0];
            tail_reg <= span_last[3:0];
            offset_reg <= offset_new[3:0];
            prime_reg <= offset_new[4];
            check_step_reg <= 1'b0;
            beats_reg <= beats_new;
            rd_left_reg <= st_req_words;
            rd_addr_reg    <= st_req_src + {{(SA - LW) {1'b0}}, st_req_words} - {{(SA - 1) {1'b0}}, 1'b1};
            rsp_left_reg <= st_req_words;
            skip_left_reg <= skip_new;
            fill_index_reg <= {STAGE_AW{1'b0}};
            ded_reg <= 1'b0;
            aw_addr_reg <= st_req_haddr[`OZP_AXI_AW-1:4];
            aw_left_reg <= beats_new;
            w_left_reg <= beats_new;
            w_first_reg <= 1'b1;
            b_err_reg <= 1'b0;
          end
        end

        S_FILL: begin
          if (rd_taken) begin
            rd_left_reg <= rd_left_reg - {{(LW - 1) {1'b0}}, 1'b1};
            rd_addr_reg <= rd_addr_reg - {{(SA - 1) {1'b0}}, 1'b1};
          end
          if (srsp_valid) begin
            rsp_left_reg <= rsp_left_reg - {{(LW - 1) {1'b0}}, 1'b1};
            if (srsp_ded) begin
              ded_reg <= 1'b1;
            end
            if (skip_left_reg != {LW{1'b0}}) begin
              skip_left_reg <= skip_left_reg - {{(LW - 1) {1'b0}}, 1'b1};
            end else begin
              fill_index_reg <= fill_index_reg + {{(STAGE_AW - 1) {1'b0}}, 1'b1};
            end
          end
          if (fill_over) begin
            state_reg <= ded_reg ? S_IDLE : S_CHECK;
          end
        end

        S_CHECK: begin
          check_step_reg <= 1'b1;
          if (check_step_reg) begin
            state_reg <= residue_ok ? S_READY : S_IDLE;
          end
        end

        S_READY: begin
          if (finish) begin
            state_reg <= S_IDLE;
          end else if (commit) begin
            state_reg <= S_SEND;
          end
        end

        default: begin
          if (b_store_last) begin
            state_reg <= S_IDLE;
          end
        end
      endcase

      if (aw_store) begin
        aw_addr_reg <= aw_addr_reg + {{(BEAT_AW - 7) {1'b0}}, burst_beats};
        aw_left_reg <= aw_left_reg - burst_beats;
      end
      if (w_store) begin
        w_left_reg  <= w_left_reg - 7'd1;
        w_first_reg <= 1'b0;
      end
      if (b_fire && !bq_cpl && m_axi_bresp[1]) begin
        b_err_reg <= 1'b1;
      end
    end
  end

  // CARRY
  always @(posedge clk) begin
    if (!rst_n || finish) begin
      carry_reg     <= {DW{1'b0}};
      carry_par_reg <= {SW{1'b0}};
    end else if (carry_load) begin
      carry_reg     <= group_reg;
      carry_par_reg <= group_par_reg;
    end
  end

  // COMMAND CHECKS
  // The fields that stay fixed through a store share one parity bit. The
  // next beat address plus the beats left must stay equal to the end beat,
  // and the W beat count has a copy. Any failure poisons the store. Before
  // the release it then ends as a double-bit detection with nothing written,
  // and after it every later strobe is zero and the job ends FAULT_ECC.
  // The end beat is formed in the first fill cycle, from the registers, to
  // keep a wide adder off the request ports. In that cycle the address and
  // the beat count are checked against the request's parity and the beat
  // count's own copy instead.
  reg  [BEAT_AW-1:0] aw_end_reg;
  reg                aw_end_par_reg;
  reg                seal_reg;  // the end is formed in this cycle
  reg                haddr_par_reg;
  reg                fixed_par_reg;
  reg  [        6:0] w_left_copy_reg;
  reg                haddr_bad_reg;  // the request's address failed its parity
  wire [BEAT_AW-1:0] aw_sum;
  wire               fixed_bad;
  wire               aw_sum_bad;
  wire               w_left_bad;
  wire               check_hit;

  assign aw_sum = aw_addr_reg + {{(BEAT_AW - 7) {1'b0}}, aw_left_reg};
  assign fixed_bad = (^{ctx_reg, head_reg, tail_reg, offset_reg, prime_reg, beats_reg} != fixed_par_reg) ||
      (^aw_end_reg != aw_end_par_reg);
  assign aw_sum_bad = seal_reg ? ((^{aw_addr_reg, head_reg} != haddr_par_reg) || (aw_left_reg != beats_reg)) :
      (aw_sum != aw_end_reg);
  assign w_left_bad = (w_left_reg != w_left_copy_reg) || (w_first_reg != (w_left_reg == beats_reg));
  assign check_hit = (state_reg != S_IDLE) && (haddr_bad_reg || fixed_bad || aw_sum_bad || w_left_bad ||
      realign_bad || (aw_bad && !aw_cpl_reg) || (w_bad && !w_cpl_reg));

  always @(posedge clk) begin
    if (!rst_n) begin
      aw_end_reg       <= {BEAT_AW{1'b0}};
      aw_end_par_reg   <= 1'b0;
      seal_reg         <= 1'b0;
      haddr_par_reg    <= 1'b0;
      fixed_par_reg    <= 1'b0;
      w_left_copy_reg  <= 7'd0;
      haddr_bad_reg    <= 1'b0;
      check_poison_reg <= 1'b0;
    end else begin
      seal_reg <= st_fire;
      if (seal_reg) begin
        aw_end_reg     <= aw_sum;
        aw_end_par_reg <= ^aw_sum;
      end
      if (st_fire) begin
        haddr_bad_reg   <= (^st_req_haddr != st_req_haddr_par);
        haddr_par_reg   <= st_req_haddr_par;
        fixed_par_reg   <= ^{st_req_ctx, st_req_haddr[3:0], span_last[3:0], offset_new, beats_new};
        w_left_copy_reg <= beats_new;
      end else if (w_store) begin
        w_left_copy_reg <= w_left_copy_reg - 7'd1;
      end
      if (st_fire || finish) begin
        check_poison_reg <= 1'b0;
      end else if (check_hit) begin
        check_poison_reg <= 1'b1;
      end
    end
  end

  // A completion whose address or AW fails its parity is written with zero
  // strobes and answered with an error, which halts its ring.
  wire cpl_addr_bad;

  assign cpl_addr_bad = cpl_wait_reg && (^cpl_addr_reg != cpl_addr_par_reg);

  // STORE RESPONSE
  always @(posedge clk) begin
    if (!rst_n) begin
      rsp_valid_reg  <= 1'b0;
      rsp_ctx_reg    <= {CW{1'b0}};
      rsp_status_reg <= 2'd0;
    end else begin
      rsp_valid_reg <= finish;
      if (finish) begin
        rsp_ctx_reg    <= ctx_reg;
        rsp_status_reg <= finish_status;
      end
    end
  end

  assign st_rsp_valid  = rsp_valid_reg;
  assign st_rsp_ctx    = rsp_ctx_reg;
  assign st_rsp_status = rsp_status_reg;

  // COMPLETION CONTROL
  always @(posedge clk) begin
    if (!rst_n) begin
      cpl_busy_reg      <= 1'b0;
      cpl_wait_reg      <= 1'b0;
      cpl_addr_reg      <= {`OZP_AXI_AW{1'b0}};
      cpl_data_reg      <= {DW{1'b0}};
      cpl_rsp_valid_reg <= 1'b0;
      cpl_rsp_err_reg   <= 1'b0;
      cpl_addr_par_reg  <= 1'b0;
      cpl_bad_reg       <= 1'b0;
    end else begin
      cpl_rsp_valid_reg <= b_fire && bq_cpl;
      if (b_fire && bq_cpl) begin
        cpl_rsp_err_reg <= m_axi_bresp[1] || cpl_bad_reg;
        cpl_busy_reg    <= 1'b0;
      end
      if (cpl_req_valid && cpl_req_ready) begin
        cpl_busy_reg     <= 1'b1;
        cpl_wait_reg     <= 1'b1;
        cpl_addr_reg     <= cpl_req_addr;
        cpl_data_reg     <= cpl_req_data;
        cpl_addr_par_reg <= ^cpl_req_addr;
        cpl_bad_reg      <= 1'b0;
      end else begin
        if (aw_cpl) begin
          cpl_wait_reg <= 1'b0;
        end
        if (cpl_addr_bad || (aw_bad && aw_cpl_reg) || (w_bad && w_cpl_reg)) begin
          cpl_bad_reg <= 1'b1;
        end
      end
    end
  end

  assign cpl_rsp_valid = cpl_rsp_valid_reg;
  assign cpl_rsp_err   = cpl_rsp_err_reg;

  // DETECTION PULSES
  // A residue mismatch is reported only while the context runs, so a store
  // that is dropped anyway adds no count.
  reg       res_err_reg;
  reg       stage_ded_reg;
  reg [1:0] stage_sec_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      res_err_reg   <= 1'b0;
      stage_ded_reg <= 1'b0;
      stage_sec_reg <= 2'd0;
    end else begin
      res_err_reg   <= residue_end && !drop;
      stage_ded_reg <= (group_load && head_ded && !group_poison) || (check_hit && !group_poison);
      stage_sec_reg <= group_load ? ({1'b0, head_sec[0]} + {1'b0, head_sec[1]}) : 2'd0;
    end
  end

  assign stage_sec = stage_sec_reg;

  // RELEASE AND BURST PULSES
  // A burst is counted as its AW is loaded, so that its watchdog allowance also
  // covers the wait for AWREADY. Each context's own ctx_drop bit enters at the
  // last gate, because it arrives late from the fault manager and the pulses
  // leave the unit.
  genvar c;
  generate
    for (c = 0; c < NC; c = c + 1) begin : g_ctx
      localparam [CW-1:0] CTX_ID = c;
      wire store_here = store_wins && (ctx_reg == CTX_ID);
      assign st_released[c] = store_here && release_ready && !ctx_drop[c];
      assign aw_burst[c]    = store_here && ((release_ready && !ctx_drop[c]) || send_ready);
      assign res_err[c]     = res_err_reg && (ctx_reg == CTX_ID);
      assign stage_ded[c]   = stage_ded_reg && (ctx_reg == CTX_ID);
    end
  endgenerate

endmodule
