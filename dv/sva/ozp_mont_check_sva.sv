// Residue, range and length decisions of a chain slot against a word-level model.
`include "ozp_defs.vh"

module ozp_mont_check_sva (
    input wire                  clk,
    input wire                  rst_n,
    input wire                  clear,
    input wire [`OZP_LEN_W-1:0] len,
    input wire                  load_valid,
    input wire [           1:0] load_target,
    input wire                  load_bank,
    input wire                  load_first,
    input wire [          63:0] load_data,
    input wire                  issue_valid,
    input wire                  issue_parity,
    input wire [           1:0] issue_asrc,
    input wire                  issue_akeep,
    input wire                  issue_abank,
    input wire [           1:0] issue_bsrc,
    input wire                  issue_bbank,
    input wire                  ev_valid,
    input wire                  ev_parity,
    input wire [          63:0] ev_q,
    input wire [          63:0] ev_low,
    input wire                  res_valid,
    input wire                  res_first,
    input wire                  res_last,
    input wire                  res_plain,
    input wire                  res_parity,
    input wire [          63:0] res_t,
    input wire [          63:0] res_n,
    input wire                  wr_start,
    input wire                  wr_parity,
    input wire                  wr_valid,
    input wire [          63:0] wr_data,
    input wire                  wr_end,
    input wire                  wr_done,
    input wire                  det_valid,
    input wire [           1:0] det_code,
    input wire                  done
);

  localparam int unsigned MODULUS = 65535;
  localparam int LATENCY = 6;  // last result word to done
  localparam int WR_LATENCY = 3;  // end of the store writes to wr_done
  localparam int LW = `OZP_LEN_W;

  // Residues here are true remainders, computed with the modulo operator
  function automatic int unsigned word_mod(input logic [63:0] w);
    return int'(w % 64'(MODULUS));
  endfunction

  function automatic int unsigned add_mod(input int unsigned x, input int unsigned y);
    return (x + y) % MODULUS;
  endfunction

  function automatic int unsigned mul_mod(input int unsigned x, input int unsigned y);
    return int'((64'(x) * 64'(y)) % 64'(MODULUS));
  endfunction

  // OPERAND MODEL
  int unsigned          n_mod;
  int unsigned          a_bank_mod   [        0:1];
  int unsigned          b_bank_mod   [        0:1];
  int unsigned          a_mod        [        0:1];
  int unsigned          b_mod        [        0:1];
  logic                 a_prev       [        0:1];
  logic                 a_keep       [        0:1];
  logic                 b_prev       [        0:1];
  int unsigned          q_mod        [        0:1];
  int unsigned          low_mod      [        0:1];
  logic        [LW-1:0] rows         [        0:1];
  int unsigned          t_mod;
  int unsigned          prev_mod;
  int unsigned          last_a_mod;

  // WRITTEN RESULTS
  int unsigned          kept_mod     [        0:1];
  logic                 wr_side;
  int unsigned          wr_mod;
  logic                 wr_expect_valid [0:WR_LATENCY-1];
  logic                 wr_expect_bad   [0:WR_LATENCY-1];
  logic                 product_det;
  logic                 wr_det;

  // T - 2N, word by word from the bottom
  logic                 borrow;
  logic                 n_carry;

  // EXPECTED DECISIONS
  logic                 expect_valid [0:LATENCY-1];
  logic        [   1:0] expect_code  [0:LATENCY-1];

  int unsigned          a_now;
  int unsigned          b_now;
  int unsigned          t_now;
  int unsigned          t_total;
  int unsigned          lhs;
  logic        [  63:0] two_n_word;
  // Only the borrow of the difference is read
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [  64:0] difference;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                 below;
  logic                 residue_fail;
  logic                 range_fail;
  logic                 length_fail;
  logic        [   1:0] code_now;

  always_comb begin
    a_now = a_keep[res_parity] ? last_a_mod : a_prev[res_parity] ? prev_mod : a_mod[res_parity];
    b_now = b_prev[res_parity] ? prev_mod : b_mod[res_parity];
    t_now = add_mod(res_first ? 0 : t_mod, word_mod(res_t));
    t_total = res_plain ? add_mod(t_now, low_mod[res_parity]) : t_now;
    lhs = res_plain ? mul_mod(a_now, b_now) :
        add_mod(mul_mod(a_now, b_now), mul_mod(q_mod[res_parity], n_mod));
    two_n_word = {res_n[62:0], res_first ? 1'b0 : n_carry};
    difference = {1'b0, res_t} - {1'b0, two_n_word} - {64'd0, !res_first && borrow};
    below = difference[64] || res_n[63];
    residue_fail = (lhs != t_total);
    range_fail = !res_plain && !below;
    length_fail = (rows[res_parity] != len);
    code_now     = residue_fail ? `OZP_DET_RESIDUE :
                   range_fail ? `OZP_DET_RANGE :
                   length_fail ? `OZP_DET_LENGTH : `OZP_DET_NONE;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      n_mod      <= 0;
      t_mod      <= 0;
      prev_mod   <= 0;
      last_a_mod <= 1;
      borrow     <= 1'b0;
      n_carry    <= 1'b0;
      wr_side    <= 1'b0;
      wr_mod     <= 0;
      kept_mod[0] <= 0;
      kept_mod[1] <= 0;
      for (int p = 0; p < 2; p++) begin
        a_bank_mod[p] <= 0;
        b_bank_mod[p] <= 0;
        a_mod[p]      <= 0;
        b_mod[p]      <= 0;
        a_prev[p]     <= 1'b0;
        a_keep[p]     <= 1'b0;
        b_prev[p]     <= 1'b0;
        q_mod[p]      <= 0;
        low_mod[p]    <= 0;
        rows[p]       <= '0;
      end
    end else begin
      // loads
      if (load_valid) begin
        case (load_target)
          2'd0: n_mod <= add_mod(load_first ? 0 : n_mod, word_mod(load_data));
          2'd2:
          a_bank_mod[load_bank] <= add_mod(
              load_first ? 0 : a_bank_mod[load_bank], word_mod(load_data)
          );
          2'd3:
          b_bank_mod[load_bank] <= add_mod(
              load_first ? 0 : b_bank_mod[load_bank], word_mod(load_data)
          );
          default: ;
        endcase
      end

      // first row of a product
      if (issue_valid) begin
        a_mod[issue_parity]   <= (issue_asrc == `OZP_ASRC_ONE) ? 1 : a_bank_mod[issue_abank];
        b_mod[issue_parity]   <= (issue_bsrc == `OZP_BSRC_ONE) ? 1 : b_bank_mod[issue_bbank];
        a_prev[issue_parity]  <= (issue_asrc == `OZP_ASRC_RESULT);
        a_keep[issue_parity]  <= issue_akeep;
        b_prev[issue_parity]  <= (issue_bsrc == `OZP_BSRC_PREV);
        q_mod[issue_parity]   <= 0;
        low_mod[issue_parity] <= 0;
        rows[issue_parity]    <= '0;
      end

      // rows
      if (ev_valid) begin
        q_mod[ev_parity]   <= add_mod(q_mod[ev_parity], word_mod(ev_q));
        low_mod[ev_parity] <= add_mod(low_mod[ev_parity], word_mod(ev_low));
        rows[ev_parity]    <= rows[ev_parity] + 1'b1;
      end

      // result words
      if (res_valid) begin
        t_mod   <= t_now;
        borrow  <= difference[64];
        n_carry <= res_n[63];
        if (res_last) begin
          prev_mod   <= t_now;
          last_a_mod <= a_now;
          kept_mod[res_parity] <= t_total;
        end
      end

      // words accepted by the store port
      if (wr_start) begin
        wr_side <= wr_parity;
        wr_mod  <= 0;
      end else if (wr_valid) begin
        wr_mod <= add_mod(wr_mod, word_mod(wr_data));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < LATENCY; i++) begin
        expect_valid[i] <= 1'b0;
        expect_code[i]  <= `OZP_DET_NONE;
      end
    end else begin
      expect_valid[0] <= res_valid && res_last && !clear;
      expect_code[0]  <= code_now;
      for (int i = 1; i < LATENCY; i++) begin
        expect_valid[i] <= expect_valid[i-1] && !clear;
        expect_code[i]  <= expect_code[i-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < WR_LATENCY; i++) begin
        wr_expect_valid[i] <= 1'b0;
        wr_expect_bad[i]   <= 1'b0;
      end
    end else begin
      wr_expect_valid[0] <= wr_end && !clear;
      wr_expect_bad[0]   <= wr_mod != kept_mod[wr_side];
      for (int i = 1; i < WR_LATENCY; i++) begin
        wr_expect_valid[i] <= wr_expect_valid[i-1] && !clear;
        wr_expect_bad[i]   <= wr_expect_bad[i-1];
      end
    end
  end

  assign product_det = expect_valid[LATENCY-1] && expect_code[LATENCY-1] != `OZP_DET_NONE;
  assign wr_det = wr_expect_valid[WR_LATENCY-1] && wr_expect_bad[WR_LATENCY-1];

  // DECISIONS
  a_done_latency :
  assert property (@(posedge clk) disable iff (!rst_n) done == expect_valid[LATENCY-1])
  else
    $error(
        "check done=%0d, expected %0d (%0d cycles after the last result word)",
        done,
        expect_valid[LATENCY-1],
        LATENCY
    );

  a_wr_done_latency :
  assert property (@(posedge clk) disable iff (!rst_n) wr_done == wr_expect_valid[WR_LATENCY-1])
  else
    $error(
        "check wr_done=%0d, expected %0d (%0d cycles after the end of the store writes)",
        wr_done,
        wr_expect_valid[WR_LATENCY-1],
        WR_LATENCY
    );

  // A product decision outranks a read-back mismatch in the same cycle
  a_det_valid :
  assert property (@(posedge clk) disable iff (!rst_n) det_valid == (product_det || wr_det))
  else
    $error(
        "check det_valid=%0d, model expects product code %0d, read-back mismatch %0d",
        det_valid,
        expect_code[LATENCY-1],
        wr_det
    );

  a_det_code :
  assert property (@(posedge clk) disable iff (!rst_n)
      det_code == (product_det ? expect_code[LATENCY-1] :
                   wr_det ? `OZP_DET_RESIDUE : `OZP_DET_NONE))
  else $error("check det_code=%0d, model expects %0d", det_code, expect_code[LATENCY-1]);

  c_residue :
  cover property (@(posedge clk) disable iff (!rst_n) det_valid && det_code == `OZP_DET_RESIDUE);

  c_range :
  cover property (@(posedge clk) disable iff (!rst_n) det_valid && det_code == `OZP_DET_RANGE);

  c_length :
  cover property (@(posedge clk) disable iff (!rst_n) det_valid && det_code == `OZP_DET_LENGTH);

  c_read_back :
  cover property (@(posedge clk) disable iff (!rst_n) wr_det);

endmodule

// Timer rules of a slot's result deadline.
module ozp_mont_deadline_sva (
    input wire       clk,
    input wire       rst_n,
    input wire       clear,
    input wire       start,
    input wire       start_parity,
    input wire       late,
    input wire [1:0] running_reg,
    input wire [1:0] expired_reg,
    input wire       entry_expired_reg
);

  // A product of one parity starts only after the one two before it has
  // written its result, which stopped that parity's timer
  a_no_restart :
  assert property (@(posedge clk) disable iff (!rst_n || clear) start |-> !running_reg[start_parity])
  else $error("deadline timer %0d restarted while it runs", start_parity);

  // The entry timer raises late as well as the two product timers
  a_late_expired :
  assert property (@(posedge clk) disable iff (!rst_n)
      late |-> expired_reg != 2'b00 || entry_expired_reg)
  else $error("deadline late without an expired product or entry timer");

  a_late_once :
  assert property (@(posedge clk) disable iff (!rst_n) late |=> !late)
  else $error("deadline late held for two cycles");

endmodule

bind ozp_mont_deadline ozp_mont_deadline_sva u_deadline_sva (.*);
