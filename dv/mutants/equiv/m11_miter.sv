`include "ozp_defs.vh"

module m11_miter (
    input wire                   clk,
    input wire                   rst_n,
    input wire                   start,
    input wire                   run,
    input wire                   modexp,
    input wire                   r2n,
    input wire [ `OZP_WIN_W-1:0] window,
    input wire [`OZP_BITS_W-1:0] x_bits,
    input wire [ `OZP_LEN_W-1:0] words,
    input wire [            3:0] squares,
    input wire [ `OZP_LEN_W-1:0] odd_part
);

  reg first_reg = 1'b1;

  wire        gold_done;
  wire [31:0] gold_bound;
  wire [11:0] gold_top_index;
  wire [11:0] gold_top_pos;
  wire        gate_done;
  wire [31:0] gate_bound;
  wire [11:0] gate_top_index;
  wire [11:0] gate_top_pos;

  always @(posedge clk) begin
    first_reg <= 1'b0;
  end

  always @(*) begin
    if (first_reg) begin
      assume (!rst_n);
    end
  end

  ozp_exp_bound u_gold (
      .clk      (clk),
      .rst_n    (rst_n),
      .start    (start),
      .run      (run),
      .modexp   (modexp),
      .r2n      (r2n),
      .window   (window),
      .x_bits   (x_bits),
      .words    (words),
      .squares  (squares),
      .odd_part (odd_part),
      .done     (gold_done),
      .bound    (gold_bound),
      .top_index(gold_top_index),
      .top_pos  (gold_top_pos)
  );

  ozp_exp_bound_mutant u_gate (
      .clk      (clk),
      .rst_n    (rst_n),
      .start    (start),
      .run      (run),
      .modexp   (modexp),
      .r2n      (r2n),
      .window   (window),
      .x_bits   (x_bits),
      .words    (words),
      .squares  (squares),
      .odd_part (odd_part),
      .done     (gate_done),
      .bound    (gate_bound),
      .top_index(gate_top_index),
      .top_pos  (gate_top_pos)
  );

  // OUTPUTS AFTER THE FIRST RESET
  always @(*) begin
    if (!first_reg) begin
      assert (gold_done == gate_done);
      assert (gold_bound == gate_bound);
      assert (gold_top_index == gate_top_index);
      assert (gold_top_pos == gate_top_pos);
    end
  end

  // INDUCTION INVARIANT
  // The count is loaded on the cycle after every start and after every step
  // change, before it is read, so the copies differ in it only while idle or
  // loading.
  always @(*) begin
    if (!first_reg) begin
      assert (u_gold.step_reg == u_gate.step_reg);
      assert (u_gold.load_reg == u_gate.load_reg);
      assert (u_gold.mcand_reg == u_gate.mcand_reg);
      assert (u_gold.mplier_reg == u_gate.mplier_reg);
      assert (u_gold.prod_reg == u_gate.prod_reg);
      assert (u_gold.q_reg == u_gate.q_reg);
      assert (u_gold.qw1_reg == u_gate.qw1_reg);
      assert (u_gold.ll_reg == u_gate.ll_reg);
      assert (u_gold.total_reg == u_gate.total_reg);
      assert (u_gold.done_reg == u_gate.done_reg);
      assert ((u_gold.count_reg == u_gate.count_reg) || (u_gold.step_reg == 3'd0) ||
              u_gold.load_reg);
    end
  end

endmodule
