// Read side of the memory master: descriptor reads, operand bursts and read data routing.
`include "ozp_defs.vh"

module ozp_dma_rd (
    input wire clk,
    input wire rst_n,

    // AXI READ CHANNELS
    output wire                   m_axi_arvalid,
    input  wire                   m_axi_arready,
    output wire [`OZP_AXI_AW-1:0] m_axi_araddr,
    output wire [            7:0] m_axi_arlen,
    input  wire                   m_axi_rvalid,
    output wire                   m_axi_rready,
    input  wire [`OZP_AXI_DW-1:0] m_axi_rdata,
    input  wire [            1:0] m_axi_rresp,
    input  wire                   m_axi_rlast,

    // DESCRIPTORS
    input  wire                   desc_req_valid,
    output wire                   desc_req_ready,
    input  wire [`OZP_AXI_AW-1:0] desc_req_addr,
    output wire                   desc_rsp_valid,
    output wire [`OZP_DESC_W-1:0] desc_rsp_data,
    output wire                   desc_rsp_err,
    output wire                   desc_busy,
    output wire                   desc_issued,

    // LOAD REQUESTS
    input  wire                    ld_req_valid,
    output wire                    ld_req_ready,
    input  wire [  `OZP_CTX_W-1:0] ld_req_ctx,
    input  wire [ `OZP_AXI_AW-1:0] ld_req_haddr,
    input  wire [             9:0] ld_req_bytes,
    input  wire [`OZP_SADDR_W-1:0] ld_req_dst,
    input  wire [  `OZP_LEN_W-1:0] ld_req_words,

    // LOADS TO THE UNPACKER
    output wire                    load_valid,
    input  wire                    load_ready,
    output wire [  `OZP_CTX_W-1:0] load_ctx,
    output wire [`OZP_SADDR_W-1:0] load_dst,
    output wire [  `OZP_LEN_W-1:0] load_words,
    output wire [             6:0] load_beats,
    output wire [             3:0] load_head,        // byte lane of the first string byte
    output wire [             3:0] load_shift,       // 1 to 8
    output wire [             7:0] load_data_words,
    output wire [             1:0] load_lead,        // chunks before the top word ends
    output wire [             3:0] load_tail,        // byte lane of the last string byte
    output wire                    beat_valid,
    input  wire                    beat_ready,
    output wire [ `OZP_AXI_DW-1:0] beat_data,
    output wire                    beat_err,

    // BURST PULSES AND COMMAND CHECKS
    output wire [`OZP_NUM_CTX-1:0] ar_burst,
    output wire [`OZP_NUM_CTX-1:0] ar_cmd_err
);

  localparam NC = `OZP_NUM_CTX;
  localparam CW = `OZP_CTX_W;
  localparam SA = `OZP_SADDR_W;
  localparam DW = `OZP_AXI_DW;
  localparam BEAT_AW = `OZP_AXI_AW - 4;
  localparam TAG_DEPTH = 8;
  localparam TAG_AW = 3;
  // 31 entries, each queue's flop array at or under 4,096 bits
  localparam BEAT_DEPTH = 31;
  localparam BEAT_AW_PTR = 5;
  localparam LOAD_DEPTH = 4;
  localparam LOAD_AW = 2;
  localparam INFO_W = CW + SA + `OZP_LEN_W + 7 + 4 + 4 + 8 + 2 + 4;

  // LOAD DECODE
  wire [10:0] span_last;
  wire        bytes_zero;
  wire [ 6:0] beats_new;
  wire [ 2:0] end_low;
  wire [ 3:0] shift_new;
  wire [ 7:0] data_words_new;
  wire [ 3:0] lead_diff;
  wire [ 1:0] lead_new;

  assign span_last      = {7'd0, ld_req_haddr[3:0]} + {1'b0, ld_req_bytes} - 11'd1;
  assign bytes_zero     = (ld_req_bytes == 10'd0);
  assign beats_new      = bytes_zero ? 7'd0 : span_last[10:4] + 7'd1;
  assign end_low        = ld_req_haddr[2:0] + ld_req_bytes[2:0];
  assign shift_new      = (end_low == 3'd0) ? 4'd8 : {1'b0, end_low};
  assign data_words_new = {1'b0, ld_req_bytes[9:3]} + {7'd0, |ld_req_bytes[2:0]};
  assign lead_diff      = ld_req_haddr[3:0] - shift_new;
  assign lead_new       = (ld_req_haddr[3:0] >= shift_new) ? {1'b0, lead_diff[3]} + 2'd1 : 2'd0;

  // Only the error bit of the response, the low span bits and the top bit of
  // the lead difference are used.
  wire              unused_decode = &{1'b0, m_axi_rresp[0], lead_diff[2:0]};

  // LOAD QUEUE
  wire              load_in_ready;
  wire              ld_fire;
  wire [INFO_W-1:0] load_in_data;
  wire [INFO_W-1:0] load_out_data;
  wire [ LOAD_AW:0] unused_load_count;
  reg               split_active_reg;

  assign ld_req_ready = !split_active_reg && load_in_ready;
  assign ld_fire = rst_n && ld_req_valid && ld_req_ready;
  assign load_in_data = {
    ld_req_ctx,
    ld_req_dst,
    ld_req_words,
    beats_new,
    ld_req_haddr[3:0],
    shift_new,
    data_words_new,
    lead_new,
    span_last[3:0]
  };

  ozp_fifo #(
      .WIDTH(INFO_W),
      .DEPTH(LOAD_DEPTH),
      .AW   (LOAD_AW)
  ) u_load_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (1'b0),
      .in_valid (ld_fire),
      .in_ready (load_in_ready),
      .in_data  (load_in_data),
      .out_valid(load_valid),
      .out_ready(load_ready),
      .out_data (load_out_data),
      .count    (unused_load_count)
  );

  assign {load_ctx, load_dst, load_words, load_beats, load_head, load_shift, load_data_words, load_lead, load_tail} =
      load_out_data;

  // BURST SPLIT
  reg  [BEAT_AW-1:0] split_addr_reg;
  reg  [        6:0] split_left_reg;
  reg  [     CW-1:0] split_ctx_reg;
  wire [        8:0] room_4k;
  wire [        4:0] burst_cap;
  wire [        6:0] burst_beats;

  assign room_4k     = 9'd256 - {1'b0, split_addr_reg[7:0]};
  assign burst_cap   = (room_4k < 9'd16) ? room_4k[4:0] : 5'd16;
  assign burst_beats = (split_left_reg < {2'd0, burst_cap}) ? split_left_reg : {2'd0, burst_cap};

  // DESCRIPTOR REQUEST
  reg                   desc_busy_reg;
  reg                   desc_wait_reg;  // accepted, AR not yet issued
  reg [`OZP_AXI_AW-1:0] desc_addr_reg;

  assign desc_req_ready = !desc_busy_reg;
  assign desc_busy      = desc_busy_reg;

  // AR ARBITRATION
  wire                   tag_in_ready;
  wire [            1:0] ar_req;
  wire [            1:0] ar_grant;
  wire                   unused_ar_grant_id;
  wire                   ar_load;
  wire                   ar_take_load;
  reg                    ar_valid_reg;
  reg  [`OZP_AXI_AW-1:0] ar_addr_reg;
  reg  [            7:0] ar_len_reg;
  reg                    ar_desc_reg;
  reg  [         CW-1:0] ar_ctx_reg;
  wire [`OZP_AXI_AW-1:0] ar_addr_new;
  wire [            7:0] ar_len_new;

  assign ar_req       = {split_active_reg, desc_wait_reg};
  assign ar_load      = (!ar_valid_reg || m_axi_arready) && tag_in_ready && (ar_req != 2'd0);
  assign ar_take_load = ar_load && ar_grant[1];

  ozp_rr_arb #(
      .N (2),
      .NW(1)
  ) u_ar_arb (
      .clk     (clk),
      .rst_n   (rst_n),
      .req     (ar_req),
      .advance (ar_load),
      .grant   (ar_grant),
      .grant_id(unused_ar_grant_id)
  );

  assign m_axi_arvalid = ar_valid_reg;
  assign desc_issued   = ar_valid_reg && ar_desc_reg && m_axi_arready;
  assign m_axi_araddr  = ar_addr_reg;
  assign m_axi_arlen   = ar_len_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      ar_valid_reg <= 1'b0;
      ar_addr_reg  <= {`OZP_AXI_AW{1'b0}};
      ar_len_reg   <= 8'd0;
      ar_desc_reg  <= 1'b0;
      ar_ctx_reg   <= {CW{1'b0}};
    end else if (ar_load) begin
      ar_valid_reg <= 1'b1;
      ar_desc_reg  <= ar_grant[0];
      ar_addr_reg  <= ar_addr_new;
      ar_len_reg   <= ar_len_new;
      ar_ctx_reg   <= ar_grant[0] ? {CW{1'b0}} : split_ctx_reg;
    end else if (m_axi_arready) begin
      ar_valid_reg <= 1'b0;
    end
  end

  // SPLITTER STATE
  always @(posedge clk) begin
    if (!rst_n) begin
      split_active_reg <= 1'b0;
      split_addr_reg   <= {BEAT_AW{1'b0}};
      split_left_reg   <= 7'd0;
      split_ctx_reg    <= {CW{1'b0}};
    end else if (ld_fire) begin
      split_active_reg <= !bytes_zero;
      split_addr_reg   <= ld_req_haddr[`OZP_AXI_AW-1:4];
      split_left_reg   <= beats_new;
      split_ctx_reg    <= ld_req_ctx;
    end else if (ar_take_load) begin
      split_active_reg <= (split_left_reg != burst_beats);
      split_addr_reg   <= split_addr_reg + {{(BEAT_AW - 7) {1'b0}}, burst_beats};
      split_left_reg   <= split_left_reg - burst_beats;
    end
  end

  // SPLIT CHECK
  // The next beat address plus the beats left stays equal to the load's end
  // beat, which is held with its own parity. The end is formed in the cycle
  // after the load is taken, from the split registers, to keep a wide adder
  // off the request ports. In that cycle the registers are checked against
  // parity bits taken from the request instead.
  reg  [BEAT_AW-1:0] split_end_reg;
  reg                split_end_par_reg;
  reg                split_seal_reg;  // the end is formed in this cycle
  reg                split_addr_par_reg;
  reg                split_left_par_reg;
  reg                split_err_reg;
  wire [BEAT_AW-1:0] split_sum;
  wire               split_bad;

  assign split_sum = split_addr_reg + {{(BEAT_AW - 7) {1'b0}}, split_left_reg};
  assign split_bad = split_seal_reg ?
      ((^split_addr_reg != split_addr_par_reg) || (^split_left_reg != split_left_par_reg)) :
      ((split_sum != split_end_reg) || (^{split_end_reg, split_ctx_reg} != split_end_par_reg));

  always @(posedge clk) begin
    if (!rst_n) begin
      split_end_reg      <= {BEAT_AW{1'b0}};
      split_end_par_reg  <= 1'b0;
      split_seal_reg     <= 1'b0;
      split_addr_par_reg <= 1'b0;
      split_left_par_reg <= 1'b0;
      split_err_reg      <= 1'b0;
    end else begin
      split_seal_reg <= ld_fire && !bytes_zero;
      if (ld_fire) begin
        split_addr_par_reg <= ^ld_req_haddr[`OZP_AXI_AW-1:4];
        split_left_par_reg <= ^beats_new;
      end
      if (split_seal_reg) begin
        split_end_reg     <= split_sum;
        split_end_par_reg <= ^{split_sum, split_ctx_reg};
      end
      split_err_reg <= split_active_reg && split_bad;
    end
  end

  // AR COMMAND PARITY
  // The AR register and the held descriptor address carry a parity bit set
  // as they are loaded. A bad AR of a load is a detection of the context that
  // the split names, and a bad descriptor AR fails the descriptor read.
  reg  desc_addr_par_reg;
  reg  ar_par_reg;
  reg  ar_err_reg;
  reg  [CW-1:0] ar_err_ctx_reg;
  wire ar_bad;
  wire desc_addr_bad;

  assign ar_addr_new = ar_grant[0] ? desc_addr_reg : {split_addr_reg, 4'h0};
  assign ar_len_new = ar_grant[0] ? 8'd7 : {1'b0, burst_beats - 7'd1};
  assign ar_bad = ar_valid_reg && (^{ar_addr_reg, ar_len_reg, ar_desc_reg, ar_ctx_reg} != ar_par_reg);
  assign desc_addr_bad = desc_wait_reg && (^desc_addr_reg != desc_addr_par_reg);

  always @(posedge clk) begin
    if (!rst_n) begin
      desc_addr_par_reg <= 1'b0;
      ar_par_reg        <= 1'b0;
      ar_err_reg        <= 1'b0;
      ar_err_ctx_reg    <= {CW{1'b0}};
    end else begin
      if (desc_req_valid && desc_req_ready) begin
        desc_addr_par_reg <= ^desc_req_addr;
      end
      if (ar_load) begin
        ar_par_reg <= ^{ar_addr_new, ar_len_new, ar_grant[0], ar_grant[0] ? {CW{1'b0}} : split_ctx_reg};
      end
      ar_err_reg     <= ar_bad && !ar_desc_reg;
      ar_err_ctx_reg <= ar_ctx_reg;
    end
  end

  // DESCRIPTOR STATE
  wire r_fire;
  wire r_desc;

  always @(posedge clk) begin
    if (!rst_n) begin
      desc_busy_reg <= 1'b0;
      desc_wait_reg <= 1'b0;
      desc_addr_reg <= {`OZP_AXI_AW{1'b0}};
    end else begin
      if (desc_req_valid && desc_req_ready) begin
        desc_busy_reg <= 1'b1;
        desc_wait_reg <= 1'b1;
        desc_addr_reg <= desc_req_addr;
      end else if (ar_load && ar_grant[0]) begin
        desc_wait_reg <= 1'b0;
      end
      if (r_fire && r_desc && m_axi_rlast) begin
        desc_busy_reg <= 1'b0;
      end
    end
  end

  // READ ORDER TAGS
  wire tag_valid;
  wire tag_desc;
  wire [TAG_AW:0] unused_tag_count;

  ozp_fifo #(
      .WIDTH(1),
      .DEPTH(TAG_DEPTH),
      .AW   (TAG_AW)
  ) u_tag_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (1'b0),
      .in_valid (ar_load),
      .in_ready (tag_in_ready),
      .in_data  (ar_grant[0]),
      .out_valid(tag_valid),
      .out_ready(r_fire && m_axi_rlast),
      .out_data (tag_desc),
      .count    (unused_tag_count)
  );

  // READ DATA ROUTING
  wire                 beat_in_ready;
  wire                 beat_push;
  wire [BEAT_AW_PTR:0] beat_count;

  assign r_desc       = tag_desc;
  assign m_axi_rready = tag_valid && (tag_desc || beat_in_ready);
  assign r_fire       = rst_n && m_axi_rvalid && m_axi_rready;
  assign beat_push    = r_fire && !tag_desc;

  // The queue is cleared whenever it is empty so that no operand bytes stay
  // behind in its flops once a load has drained.
  ozp_fifo #(
      .WIDTH(DW),
      .DEPTH(BEAT_DEPTH),
      .AW   (BEAT_AW_PTR)
  ) u_beat_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (!beat_push && (beat_count == {(BEAT_AW_PTR + 1) {1'b0}})),
      .in_valid (beat_push),
      .in_ready (beat_in_ready),
      .in_data  (m_axi_rdata),
      .out_valid(beat_valid),
      .out_ready(beat_ready),
      .out_data (beat_data),
      .count    (beat_count)
  );

  // The error bit has a queue of its own, pushed, popped and cleared with the
  // data queue. Yosys merges the clear of a 31-entry array into a 32-word
  // memory, so one 129-bit queue would count as 4,128 bits of flops.
  wire                 err_in_ready_unused;
  wire                 err_valid_unused;
  wire [BEAT_AW_PTR:0] err_count_unused;

  ozp_fifo #(
      .WIDTH(1),
      .DEPTH(BEAT_DEPTH),
      .AW   (BEAT_AW_PTR)
  ) u_beat_err_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (!beat_push && (beat_count == {(BEAT_AW_PTR + 1) {1'b0}})),
      .in_valid (beat_push),
      .in_ready (err_in_ready_unused),
      .in_data  (m_axi_rresp[1]),
      .out_valid(err_valid_unused),
      .out_ready(beat_ready),
      .out_data (beat_err),
      .count    (err_count_unused)
  );

  // DESCRIPTOR ASSEMBLY
  reg                   desc_rsp_valid_reg;
  reg                   desc_err_reg;
  reg [`OZP_DESC_W-1:0] desc_data_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      desc_rsp_valid_reg <= 1'b0;
      desc_err_reg       <= 1'b0;
    end else begin
      desc_rsp_valid_reg <= r_fire && r_desc && m_axi_rlast;
      if (desc_req_valid && desc_req_ready) begin
        desc_err_reg <= 1'b0;
      end else if ((r_fire && r_desc && m_axi_rresp[1]) || desc_addr_bad || (ar_bad && ar_desc_reg)) begin
        desc_err_reg <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (r_fire && r_desc) begin
      desc_data_reg <= {m_axi_rdata, desc_data_reg[`OZP_DESC_W-1:DW]};
    end
  end

  assign desc_rsp_valid = desc_rsp_valid_reg;
  assign desc_rsp_data  = desc_data_reg;
  assign desc_rsp_err   = desc_err_reg;

  // BURST PULSES
  // A burst is counted as its AR is loaded, so that its watchdog allowance also
  // covers the wait for ARREADY.
  genvar c;
  generate
    for (c = 0; c < NC; c = c + 1) begin : g_burst
      localparam [CW-1:0] CTX_ID = c;
      assign ar_burst[c] = ar_take_load && (split_ctx_reg == CTX_ID);
      assign ar_cmd_err[c] = (split_err_reg && (split_ctx_reg == CTX_ID)) ||
          (ar_err_reg && (ar_err_ctx_reg == CTX_ID));
    end
  endgenerate

endmodule
