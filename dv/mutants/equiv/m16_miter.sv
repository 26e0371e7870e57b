`include "ozp_defs.vh"

module m16_miter (
    input wire                    clk,
    input wire                    rst_n,
    input wire                    load_valid,
    input wire [  `OZP_CTX_W-1:0] load_ctx,
    input wire [`OZP_SADDR_W-1:0] load_dst,
    input wire [  `OZP_LEN_W-1:0] load_words,
    input wire [             6:0] load_beats,
    input wire [             3:0] load_head,
    input wire [             3:0] load_shift,
    input wire [             7:0] load_data_words,
    input wire [             1:0] load_lead,
    input wire [             3:0] load_tail,
    input wire                    beat_valid,
    input wire [ `OZP_AXI_DW-1:0] beat_data,
    input wire                    beat_err,
    input wire [`OZP_NUM_CTX-1:0] ctx_drop,
    input wire                    wr_taken,
    input wire                    wr_idle,
    input wire [  `OZP_RES_W-1:0] port_residue,
    input wire [            20:0] port_addr_sum
);

  reg                     first_reg = 1'b1;

  wire                    gold_load_ready;
  wire                    gold_beat_ready;
  wire                    gold_wr_valid;
  wire [`OZP_SADDR_W-1:0] gold_wr_addr;
  wire [ `OZP_WORD_W-1:0] gold_wr_data;
  wire                    gold_ld_done;
  wire [  `OZP_CTX_W-1:0] gold_ld_done_ctx;
  wire                    gold_ld_rsp_valid;
  wire [  `OZP_CTX_W-1:0] gold_ld_rsp_ctx;
  wire                    gold_ld_rsp_err;
  wire                    gold_ld_rsp_det;
  wire                    gate_load_ready;
  wire                    gate_beat_ready;
  wire                    gate_wr_valid;
  wire [`OZP_SADDR_W-1:0] gate_wr_addr;
  wire [ `OZP_WORD_W-1:0] gate_wr_data;
  wire                    gate_ld_done;
  wire [  `OZP_CTX_W-1:0] gate_ld_done_ctx;
  wire                    gate_ld_rsp_valid;
  wire [  `OZP_CTX_W-1:0] gate_ld_rsp_ctx;
  wire                    gate_ld_rsp_err;
  wire                    gate_ld_rsp_det;

  always @(posedge clk) begin
    first_reg <= 1'b0;
  end

  always @(*) begin
    if (first_reg) begin
      assume (!rst_n);
    end
  end

  ozp_dma_unpack u_gold (
      .clk            (clk),
      .rst_n          (rst_n),
      .load_valid     (load_valid),
      .load_ready     (gold_load_ready),
      .load_ctx       (load_ctx),
      .load_dst       (load_dst),
      .load_words     (load_words),
      .load_beats     (load_beats),
      .load_head      (load_head),
      .load_shift     (load_shift),
      .load_data_words(load_data_words),
      .load_lead      (load_lead),
      .load_tail      (load_tail),
      .beat_valid     (beat_valid),
      .beat_ready     (gold_beat_ready),
      .beat_data      (beat_data),
      .beat_err       (beat_err),
      .ctx_drop       (ctx_drop),
      .wr_valid       (gold_wr_valid),
      .wr_taken       (wr_taken),
      .wr_addr        (gold_wr_addr),
      .wr_data        (gold_wr_data),
      .wr_idle        (wr_idle),
      .port_residue   (port_residue),
      .port_addr_sum  (port_addr_sum),
      .ld_done        (gold_ld_done),
      .ld_done_ctx    (gold_ld_done_ctx),
      .ld_rsp_valid   (gold_ld_rsp_valid),
      .ld_rsp_ctx     (gold_ld_rsp_ctx),
      .ld_rsp_err     (gold_ld_rsp_err),
      .ld_rsp_det     (gold_ld_rsp_det)
  );

  ozp_dma_unpack_mutant u_gate (
      .clk            (clk),
      .rst_n          (rst_n),
      .load_valid     (load_valid),
      .load_ready     (gate_load_ready),
      .load_ctx       (load_ctx),
      .load_dst       (load_dst),
      .load_words     (load_words),
      .load_beats     (load_beats),
      .load_head      (load_head),
      .load_shift     (load_shift),
      .load_data_words(load_data_words),
      .load_lead      (load_lead),
      .load_tail      (load_tail),
      .beat_valid     (beat_valid),
      .beat_ready     (gate_beat_ready),
      .beat_data      (beat_data),
      .beat_err       (beat_err),
      .ctx_drop       (ctx_drop),
      .wr_valid       (gate_wr_valid),
      .wr_taken       (wr_taken),
      .wr_addr        (gate_wr_addr),
      .wr_data        (gate_wr_data),
      .wr_idle        (wr_idle),
      .port_residue   (port_residue),
      .port_addr_sum  (port_addr_sum),
      .ld_done        (gate_ld_done),
      .ld_done_ctx    (gate_ld_done_ctx),
      .ld_rsp_valid   (gate_ld_rsp_valid),
      .ld_rsp_ctx     (gate_ld_rsp_ctx),
      .ld_rsp_err     (gate_ld_rsp_err),
      .ld_rsp_det     (gate_ld_rsp_det)
  );

  // OUTPUTS AFTER THE FIRST RESET
  // The one reader of ld_rsp_ctx, the sequencer, takes it only together with
  // ld_rsp_valid, so it is compared only in those cycles.
  always @(*) begin
    if (!first_reg) begin
      assert (gold_load_ready == gate_load_ready);
      assert (gold_beat_ready == gate_beat_ready);
      assert (gold_wr_valid == gate_wr_valid);
      assert (gold_wr_addr == gate_wr_addr);
      assert (gold_wr_data == gate_wr_data);
      assert (gold_ld_done == gate_ld_done);
      assert (gold_ld_done_ctx == gate_ld_done_ctx);
      assert (gold_ld_rsp_valid == gate_ld_rsp_valid);
      assert (!gold_ld_rsp_valid || (gold_ld_rsp_ctx == gate_ld_rsp_ctx));
      assert (gold_ld_rsp_err == gate_ld_rsp_err);
      assert (gold_ld_rsp_det == gate_ld_rsp_det);
    end
  end

  // INDUCTION INVARIANT
  // Every register but the response context is reset and updated alike, and
  // the response context is loaded in the cycle that sets the response valid.
  always @(*) begin
    if (!first_reg) begin
      assert (u_gold.state_reg == u_gate.state_reg);
      assert (u_gold.ctx_reg == u_gate.ctx_reg);
      assert (u_gold.beats_left_reg == u_gate.beats_left_reg);
      assert (u_gold.data_left_reg == u_gate.data_left_reg);
      assert (u_gold.zero_left_reg == u_gate.zero_left_reg);
      assert (u_gold.data_addr_reg == u_gate.data_addr_reg);
      assert (u_gold.zero_addr_reg == u_gate.zero_addr_reg);
      assert (u_gold.lead_left_reg == u_gate.lead_left_reg);
      assert (u_gold.head_reg == u_gate.head_reg);
      assert (u_gold.shift_reg == u_gate.shift_reg);
      assert (u_gold.first_reg == u_gate.first_reg);
      assert (u_gold.err_reg == u_gate.err_reg);
      assert (u_gold.beat_valid_reg == u_gate.beat_valid_reg);
      assert (u_gold.beat_reg == u_gate.beat_reg);
      assert (u_gold.half_reg == u_gate.half_reg);
      assert (u_gold.prev_reg == u_gate.prev_reg);
      assert (u_gold.rsp_valid_reg == u_gate.rsp_valid_reg);
      assert (u_gold.rsp_err_reg == u_gate.rsp_err_reg);
      assert (u_gold.rsp_det_reg == u_gate.rsp_det_reg);
      assert (u_gold.check_count_reg == u_gate.check_count_reg);
      assert (u_gold.arrive_head_reg == u_gate.arrive_head_reg);
      assert (u_gold.arrive_tail_reg == u_gate.arrive_tail_reg);
      assert (u_gold.arrive_first_reg == u_gate.arrive_first_reg);
      assert (u_gold.arrive_left_reg == u_gate.arrive_left_reg);
      assert (u_gold.arrive_valid_reg == u_gate.arrive_valid_reg);
      assert (u_gold.arrive_low_reg == u_gate.arrive_low_reg);
      assert (u_gold.arrive_high_reg == u_gate.arrive_high_reg);
      assert (u_gold.arrive_acc_reg == u_gate.arrive_acc_reg);
      assert (u_gold.arrive_fold_reg == u_gate.arrive_fold_reg);
      assert (u_gold.taken_reg == u_gate.taken_reg);
      assert (u_gold.taken_addr_reg == u_gate.taken_addr_reg);
      assert (u_gold.addr_sum_reg == u_gate.addr_sum_reg);
      assert (u_gold.data_end_reg == u_gate.data_end_reg);
      assert (u_gold.zero_end_reg == u_gate.zero_end_reg);
      assert (!u_gold.rsp_valid_reg || (u_gold.rsp_ctx_reg == u_gate.rsp_ctx_reg));
    end
  end

endmodule
