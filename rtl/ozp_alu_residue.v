// Residue checks of the ALU: the written result and the RDBL passes.
`include "ozp_defs.vh"

module ozp_alu_residue (
    input  wire                        clk,
    input  wire                        rst_n,
    input  wire                        wipe,
    input  wire                        accept,
    input  wire [`OZP_ALU_FPREP:0]     op_hot,       // one-hot operation
    input  wire                        sel,          // result from region B
    input  wire                        sel_prev,     // RDBL: M subtracted in the next pass
    input  wire                        final_pass,
    input  wire                        pass_end,     // RDBL: last drain cycle of a pass
    input  wire                        check_state,  // CHECK state
    input  wire [                 2:0] check_count,
    // operand and result words
    input  wire [                25:0] acc_in,       // digit sums of X, and Y or ~Y
    input  wire [                25:0] acc_m,        // digit sums of M
    input  wire                        write_fire,
    input  wire [     `OZP_WORD_W-1:0] write_data,
    input  wire [      `OZP_RES_W-1:0] fold_qm_res,
    // results
    output wire [      `OZP_RES_W-1:0] expected,     // checked residue of the written result
    output wire                        det
);

  localparam WW = `OZP_WORD_W;
  localparam RES_W = 16;  // residues mod 2^16 - 1
  localparam DIGIT_W = 18;  // sum of four 16-bit digits
  localparam ACC_W = 26;  // digit sums of 2 x 65 words
  localparam DIGIT_PAD = ACC_W - DIGIT_W;
  localparam CHECK_W = 3;
  localparam [CHECK_W-1:0] CHECK_FOLD = 3'd2;  // last result word accumulated

  // RESIDUES
  // Digit sums are accumulated without end-around carry and folded to
  // 16 bits once, after the last word, to keep the adders short.
  function [DIGIT_W-1:0] digit_sum;
    input [WW-1:0] w;
    begin
      digit_sum = {2'b00, w[15:0]} + {2'b00, w[31:16]} + {2'b00, w[47:32]} + {2'b00, w[63:48]};
    end
  endfunction

  function [RES_W-1:0] res_add;
    input [RES_W-1:0] a;
    input [RES_W-1:0] b;
    reg [RES_W:0] sum;
    begin
      sum     = {1'b0, a} + {1'b0, b};
      res_add = sum[RES_W-1:0] + {{(RES_W - 1) {1'b0}}, sum[RES_W]};
    end
  endfunction

  function res_equal;
    input [RES_W-1:0] a;
    input [RES_W-1:0] b;
    begin
      res_equal = (a == b) || ((&a || ~|a) && (&b || ~|b));
    end
  endfunction

  wire                op_unused;  // no residue check of CHECK, CMP, NPRIME and FPREP
  wire                op_rdbl;
  wire                op_finsub;
  wire                op_modadd;
  wire                op_modsub;
  wire                op_copy;
  wire                op_radd;
  wire                op_fold;
  wire                fold_first;
  wire                fold_second;

  reg                 out_word_valid_reg;
  reg  [      WW-1:0] out_word_reg;
  reg                 out_digits_valid_reg;
  reg  [ DIGIT_W-1:0] out_digits_reg;
  reg  [   ACC_W-1:0] acc_out_reg;
  reg  [   RES_W+1:0] fold_in_reg;
  reg  [   RES_W+1:0] fold_m_reg;
  reg  [   RES_W+1:0] fold_out_reg;
  reg  [   RES_W-1:0] expected_reg;
  reg                 det_reg;

  reg  [         2:0] pass_step_reg;  // fold, fold, compare
  reg                 pass_q_reg;  // M subtracted in the pass
  reg                 pass_final_reg;
  reg  [   RES_W-1:0] pass_diff_reg;
  reg  [   RES_W-1:0] pass_expected_reg;  // next pass input, or the result after the last
  reg                 pass_det_reg;

  assign op_unused = ^{op_hot[`OZP_ALU_NPRIME:`OZP_ALU_CHECK], op_hot[`OZP_ALU_FPREP]};
  assign op_rdbl   = op_hot[`OZP_ALU_RDBL];
  assign op_finsub = op_hot[`OZP_ALU_FINSUB];
  assign op_modadd = op_hot[`OZP_ALU_MODADD];
  assign op_modsub = op_hot[`OZP_ALU_MODSUB];
  assign op_copy   = op_hot[`OZP_ALU_COPY];
  assign op_radd   = op_hot[`OZP_ALU_RADD];
  assign op_fold   = op_hot[`OZP_ALU_FOLD];

  // RESULT RESIDUE
  always @(posedge clk) begin
    if (!rst_n || wipe) begin
      out_word_valid_reg   <= 1'b0;
      out_word_reg         <= {WW{1'b0}};
      out_digits_valid_reg <= 1'b0;
      out_digits_reg       <= {DIGIT_W{1'b0}};
      acc_out_reg          <= {ACC_W{1'b0}};
    end else begin
      out_word_valid_reg   <= write_fire;
      out_word_reg         <= write_data;
      out_digits_valid_reg <= out_word_valid_reg;
      out_digits_reg       <= digit_sum(out_word_reg);
      if (out_digits_valid_reg) begin
        acc_out_reg <= acc_out_reg + {{DIGIT_PAD{1'b0}}, out_digits_reg};
      end
    end
  end

  // RDBL PASS CHECK
  // A pass maps its input V to 2(V - qM), the last pass to V - qM, where q is
  // the borrow of the pass before. The input residue of every pass is compared
  // with the one predicted from the pass before it, while the next pass reads.
  // The seed 2^(64(len-2)) has residue 1. The folds share the CHECK registers,
  // because a write pass of at least two words lies between the last pass and CHECK.
  always @(posedge clk) begin
    if (!rst_n || wipe) begin
      pass_step_reg     <= 3'd0;
      pass_q_reg        <= 1'b0;
      pass_final_reg    <= 1'b0;
      pass_diff_reg     <= {RES_W{1'b0}};
      pass_expected_reg <= {RES_W{1'b0}};
      pass_det_reg      <= 1'b0;
    end else begin
      pass_step_reg <= {pass_step_reg[1:0], pass_end};
      if (accept) pass_expected_reg <= {{(RES_W - 1) {1'b0}}, 1'b1};
      if (pass_end) begin
        pass_q_reg     <= sel_prev;
        pass_final_reg <= final_pass;
      end
      if (pass_step_reg[1]) begin
        pass_det_reg <= pass_det_reg || !res_equal(pass_expected_reg, fold_in_reg[RES_W-1:0]);
        if (pass_q_reg) pass_diff_reg <= res_add(fold_in_reg[RES_W-1:0], ~fold_m_reg[RES_W-1:0]);
        else pass_diff_reg <= fold_in_reg[RES_W-1:0];
      end
      if (pass_step_reg[2]) begin
        pass_expected_reg <= pass_final_reg ? pass_diff_reg
                                            : {pass_diff_reg[RES_W-2:0], pass_diff_reg[RES_W-1]};
      end
    end
  end

  // Fold twice to 16 bits, add or subtract the M term, then compare.
  assign fold_first  = pass_end || (check_state && (check_count == CHECK_FOLD));
  assign fold_second = pass_step_reg[0] || (check_state && (check_count == CHECK_FOLD + 1'b1));

  always @(posedge clk) begin
    if (!rst_n || wipe) begin
      fold_in_reg  <= {(RES_W + 2) {1'b0}};
      fold_m_reg   <= {(RES_W + 2) {1'b0}};
      fold_out_reg <= {(RES_W + 2) {1'b0}};
    end else if (fold_first) begin
      fold_in_reg  <= {2'b00, acc_in[15:0]} + {8'd0, acc_in[ACC_W-1:16]};
      fold_m_reg   <= {2'b00, acc_m[15:0]} + {8'd0, acc_m[ACC_W-1:16]};
      fold_out_reg <= {2'b00, acc_out_reg[15:0]} + {8'd0, acc_out_reg[ACC_W-1:16]};
    end else if (fold_second) begin
      fold_in_reg  <= {2'b00, fold_in_reg[15:0]} + {16'd0, fold_in_reg[RES_W+1:RES_W]};
      fold_m_reg   <= {2'b00, fold_m_reg[15:0]} + {16'd0, fold_m_reg[RES_W+1:RES_W]};
      fold_out_reg <= {2'b00, fold_out_reg[15:0]} + {16'd0, fold_out_reg[RES_W+1:RES_W]};
    end
  end

  always @(posedge clk) begin
    if (!rst_n || wipe) begin
      expected_reg <= {RES_W{1'b0}};
      det_reg      <= 1'b0;
    end else if (check_state) begin
      // 2M is M rotated by one bit, because 2^16 = 1 here
      if (op_fold) expected_reg <= res_add(fold_in_reg[RES_W-1:0], ~fold_qm_res);
      else if (op_rdbl) expected_reg <= pass_expected_reg;
      else if (!sel) expected_reg <= fold_in_reg[RES_W-1:0];
      else if (op_modsub) expected_reg <= res_add(fold_in_reg[RES_W-1:0], fold_m_reg[RES_W-1:0]);
      else if (op_radd)
        expected_reg <= res_add(
            fold_in_reg[RES_W-1:0], ~{fold_m_reg[RES_W-2:0], fold_m_reg[RES_W-1]}
        );
      else expected_reg <= res_add(fold_in_reg[RES_W-1:0], ~fold_m_reg[RES_W-1:0]);
      det_reg <= (op_finsub || op_modadd || op_modsub || op_copy || op_radd || op_fold || op_rdbl)
          && !res_equal(
          expected_reg, fold_out_reg[RES_W-1:0]
      ) || (op_rdbl && pass_det_reg);
    end
  end

  assign expected  = expected_reg;
  assign det       = det_reg;

endmodule
