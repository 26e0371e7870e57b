// Operand path of the ALU: store words into tuples, the two adders and the check flags.
`include "ozp_defs.vh"

module ozp_alu_datapath (
    input  wire                    clk,
    input  wire                    rst_n,
    input  wire                    wipe,
    input  wire [`OZP_ALU_FPREP:0] op_hot,          // one-hot operation
    input  wire                    writes_result,
    input  wire [  `OZP_LEN_W-1:0] len,
    input  wire [             7:0] read_words,
    input  wire [             7:0] fold_x_words,    // 2 len, then c and k
    input  wire [ `OZP_WORD_W-1:0] top_mask,        // live bits of word len-1 for CHECK
    input  wire                    first_pass,
    input  wire                    final_pass,
    input  wire                    drain_end,       // last drain cycle of a read pass
    // store words and their tags
    input  wire                    srsp_valid,
    input  wire [ `OZP_WORD_W-1:0] srsp_data,
    input  wire [             1:0] tag_role,
    input  wire                    tag_last,        // last read of a tuple
    input  wire [             7:0] tag_word,
    input  wire [ `OZP_WORD_W-1:0] buf_rd_data,
    // tuple, for n' and FPREP
    output wire                    tuple_valid,
    output wire [             7:0] tuple_word,
    output wire                    tuple_first,
    output wire [ `OZP_WORD_W-1:0] tuple_m,
    // results
    output wire [             5:0] flags,           // zero, odd, top nonzero, low small, high zero, equal
    output wire                    carry1,
    output wire [            25:0] acc_in,
    output wire [            25:0] acc_m,
    output wire                    sb_valid,
    output wire [             7:0] sb_word,
    output wire [ `OZP_WORD_W-1:0] sb_a,
    output wire                    hold_valid,
    output wire [             7:0] hold_word,
    output wire [ `OZP_WORD_W-1:0] hold,
    output wire                    sel,             // result from region B
    output wire                    sel_prev,
    output wire [            31:0] fold_c,
    output wire [            13:0] fold_k,
    output wire                    fold_arg_bad
);

  localparam WW = `OZP_WORD_W;
  localparam CNT_W = 8;
  localparam KW = 14;  // fold bit position
  localparam DIGIT_W = 18;  // sum of four 16-bit digits
  localparam ACC_W = 26;  // digit sums of 2 x 65 words
  localparam DIGIT_PAD = ACC_W - DIGIT_W;
  localparam [`OZP_LEN_W-1:0] RDBL_SEED_OFFSET = 2;  // seed word is len-2

  // OPERAND ROLES
  localparam ROLE_W = 2;
  localparam [ROLE_W-1:0] ROLE_X = 2'd0;
  localparam [ROLE_W-1:0] ROLE_Y = 2'd1;
  localparam [ROLE_W-1:0] ROLE_M = 2'd2;

  function [DIGIT_W-1:0] digit_sum;
    input [WW-1:0] w;
    begin
      digit_sum = {2'b00, w[15:0]} + {2'b00, w[31:16]} + {2'b00, w[47:32]} + {2'b00, w[63:48]};
    end
  endfunction

  wire                op_unused;  // CHECK and COPY take the default paths
  wire                op_cmp;
  wire                op_nprime;
  wire                op_rdbl;
  wire                op_finsub;
  wire                op_modadd;
  wire                op_modsub;
  wire                op_radd;
  wire                op_fprep;
  wire                op_fold;

  // tuple
  reg                 tup_valid_reg;
  reg  [   CNT_W-1:0] tup_word_reg;
  reg  [      WW-1:0] tup_x_reg;
  reg  [      WW-1:0] tup_y_reg;
  reg  [      WW-1:0] tup_m_reg;
  reg  [      WW-1:0] tup_a_reg;  // first adder operands, selected and inverted on load
  reg  [      WW-1:0] tup_b_reg;
  reg                 tup_first_reg;
  wire [      WW-1:0] rdbl_in;
  wire                tup_first;
  wire                tup_last;
  wire [      WW-1:0] check_word;
  wire                inv1;
  wire                cin1;
  wire [        WW:0] sum1;
  reg                 carry1_reg;
  reg                 sel_prev_reg;  // RDBL: subtract M from this pass's input

  // flags
  reg                 flag_zero_reg;
  reg                 flag_odd_reg;
  reg                 flag_topnz_reg;
  reg                 flag_low_small_reg;
  reg                 flag_high_zero_reg;
  reg                 flag_eq_reg;

  // stage A
  reg                 sa_valid_reg;
  reg  [   CNT_W-1:0] sa_word_reg;
  reg  [      WW-1:0] sa_r1_reg;
  reg  [      WW-1:0] sa_x_reg;
  reg  [      WW-1:0] sa_m_reg;
  reg  [ DIGIT_W-1:0] sa_res_x_reg;
  reg  [ DIGIT_W-1:0] sa_res_y_reg;
  reg  [ DIGIT_W-1:0] sa_res_m_reg;
  reg                 sa_first_reg;
  wire                sa_first;
  wire                doubling;
  wire [      WW-1:0] doubled;
  wire [      WW-1:0] opa2;
  wire                inv2;
  wire                cin2;
  wire [        WW:0] sum2;
  reg                 carry2_reg;
  reg                 top_bit_reg;
  reg                 m_top_reg;  // RADD: bit 63 of the previous M word
  wire [      WW-1:0] opb2;
  reg  [   ACC_W-1:0] acc_in_reg;
  reg  [   ACC_W-1:0] acc_m_reg;
  wire [   ACC_W-1:0] acc_in_sum;
  wire [   ACC_W-1:0] acc_m_sum;

  // stage B
  reg                 sb_valid_reg;
  reg  [   CNT_W-1:0] sb_word_reg;
  reg  [      WW-1:0] sb_a_reg;
  reg  [      WW-1:0] sb_b_reg;
  reg                 sb_two_reg;
  reg                 hold_valid_reg;
  reg  [   CNT_W-1:0] hold_word_reg;
  reg  [      WW-1:0] hold_reg;
  reg                 sel_reg;

  // FOLD arguments
  reg  [        31:0] fold_c_reg;
  reg  [      KW-1:0] fold_k_reg;
  reg                 fold_arg_bad_reg;

  // OP DECODE
  assign op_unused = op_hot[`OZP_ALU_CHECK] ^ op_hot[`OZP_ALU_COPY];
  assign op_cmp    = op_hot[`OZP_ALU_CMP];
  assign op_nprime = op_hot[`OZP_ALU_NPRIME];
  assign op_rdbl   = op_hot[`OZP_ALU_RDBL];
  assign op_finsub = op_hot[`OZP_ALU_FINSUB];
  assign op_modadd = op_hot[`OZP_ALU_MODADD];
  assign op_modsub = op_hot[`OZP_ALU_MODSUB];
  assign op_radd   = op_hot[`OZP_ALU_RADD];
  assign op_fprep  = op_hot[`OZP_ALU_FPREP];
  assign op_fold   = op_hot[`OZP_ALU_FOLD];

  // TUPLE
  always @(posedge clk) begin
    if (!rst_n || wipe) begin
      tup_valid_reg <= 1'b0;
      tup_word_reg  <= {CNT_W{1'b0}};
      tup_x_reg     <= {WW{1'b0}};
      tup_y_reg     <= {WW{1'b0}};
      tup_m_reg     <= {WW{1'b0}};
      tup_a_reg     <= {WW{1'b0}};
      tup_b_reg     <= {WW{1'b0}};
      tup_first_reg <= 1'b0;
    end else begin
      tup_valid_reg <= srsp_valid && tag_last;
      if (srsp_valid) begin
        tup_word_reg  <= tag_word;
        tup_first_reg <= (tag_word == {CNT_W{1'b0}});
        case (tag_role)
          ROLE_X:  tup_x_reg <= srsp_data;
          ROLE_Y:  tup_y_reg <= srsp_data;
          default: tup_m_reg <= srsp_data;
        endcase

        // The first RDBL pass starts from 2^(64(len-2)) instead of the buffer.
        // X takes a second copy of the pass input, so the input residue does
        // not share a register with the adder operand.
        if (op_rdbl) begin
          tup_a_reg <= rdbl_in;
          tup_x_reg <= rdbl_in;
        end else if (tag_role == ROLE_X) begin
          tup_a_reg <= srsp_data;
        end

        if (tag_role == ROLE_Y) begin
          if (op_modadd || op_radd) tup_b_reg <= srsp_data;
          else if (op_modsub) tup_b_reg <= ~srsp_data;
        end else if (tag_role == ROLE_M) begin
          if (op_cmp || op_finsub || (op_rdbl && sel_prev_reg)) tup_b_reg <= ~srsp_data;
          else if (op_rdbl) tup_b_reg <= {WW{1'b1}};
        end
      end
    end
  end

  assign rdbl_in = !first_pass ? buf_rd_data
      : {{(WW - 1) {1'b0}}, (tag_word == {1'b0, len - RDBL_SEED_OFFSET})};
  assign tup_first = tup_first_reg;
  assign tup_last = (tup_word_reg == read_words - 1'b1);
  assign check_word = tup_last ? (tup_x_reg & top_mask) : tup_x_reg;

  // CHECK FLAGS
  always @(posedge clk) begin
    if (!rst_n || wipe) begin
      flag_zero_reg      <= 1'b0;
      flag_odd_reg       <= 1'b0;
      flag_topnz_reg     <= 1'b0;
      flag_low_small_reg <= 1'b0;
      flag_high_zero_reg <= 1'b0;
      flag_eq_reg        <= 1'b0;
    end else if (tup_valid_reg) begin
      flag_zero_reg <= (tup_first || flag_zero_reg) && (check_word == {WW{1'b0}});
      flag_eq_reg   <= (tup_first || flag_eq_reg) && (tup_x_reg == tup_m_reg);
      if (tup_first) begin
        flag_odd_reg <= check_word[0];
        flag_low_small_reg <= (check_word[WW-1:2] == {(WW - 2) {1'b0}}) && (check_word[1:0] != 2'b11);
        flag_high_zero_reg <= 1'b1;
      end else begin
        flag_high_zero_reg <= flag_high_zero_reg && (check_word == {WW{1'b0}});
      end
      if (tup_last) flag_topnz_reg <= (check_word != {WW{1'b0}});
    end
  end

  // FIRST ADDER
  // X + Y, X - Y, X - M, or for RDBL the pending subtraction of M from the
  // previous doubling. The operands were chosen when the words arrived.
  assign inv1 = op_cmp || op_finsub || op_modsub || op_rdbl;
  assign cin1 = tup_first ? inv1 : carry1_reg;
  assign sum1 = {1'b0, tup_a_reg} + {1'b0, tup_b_reg} + {{WW{1'b0}}, cin1};

  always @(posedge clk) begin
    if (!rst_n || wipe) begin
      carry1_reg   <= 1'b0;
      sa_valid_reg <= 1'b0;
      sa_word_reg  <= {CNT_W{1'b0}};
      sa_first_reg <= 1'b0;
      sa_r1_reg    <= {WW{1'b0}};
      sa_x_reg     <= {WW{1'b0}};
      sa_m_reg     <= {WW{1'b0}};
      sa_res_x_reg <= {DIGIT_W{1'b0}};
      sa_res_y_reg <= {DIGIT_W{1'b0}};
      sa_res_m_reg <= {DIGIT_W{1'b0}};
    end else begin
      sa_valid_reg <= tup_valid_reg;
      if (tup_valid_reg) begin
        carry1_reg  <= sum1[WW];
        sa_word_reg <= tup_word_reg;
        sa_first_reg <= tup_first;
        sa_r1_reg   <= sum1[WW-1:0];
        sa_x_reg    <= tup_x_reg;
        sa_m_reg    <= tup_m_reg;
        // FOLD: the c and k words are not part of X
        if (op_fold && (tup_word_reg >= fold_x_words)) sa_res_x_reg <= {DIGIT_W{1'b0}};
        else sa_res_x_reg <= digit_sum(tup_x_reg);
        // X + Y, X - Y as X + ~Y since ~d = -d mod 2^16 - 1, or X alone
        if (op_modadd || op_radd) sa_res_y_reg <= digit_sum(tup_y_reg);
        else if (op_modsub) sa_res_y_reg <= digit_sum(~tup_y_reg);
        else sa_res_y_reg <= {DIGIT_W{1'b0}};
        sa_res_m_reg <= digit_sum(tup_m_reg);
      end
    end
  end

  // SECOND ADDER
  // S - M after an add, S - 2M after RADD, D + M after a subtract, or for
  // RDBL the doubled word against M, of which only the borrow is kept.
  assign sa_first = sa_first_reg;
  assign doubling = op_rdbl && !final_pass;
  assign doubled = {sa_r1_reg[WW-2:0], top_bit_reg && !sa_first};
  assign opa2 = doubling ? doubled : sa_r1_reg;
  assign opb2 = op_radd ? {sa_m_reg[WW-2:0], m_top_reg && !sa_first} : sa_m_reg;
  assign inv2 = op_modadd || op_rdbl || op_radd;
  assign cin2 = sa_first ? inv2 : carry2_reg;
  assign sum2 = {1'b0, opa2} + {1'b0, (inv2 ? ~opb2 : opb2)} + {{WW{1'b0}}, cin2};

  assign acc_in_sum = (sa_first ? {ACC_W{1'b0}} : acc_in_reg) + {{DIGIT_PAD{1'b0}}, sa_res_x_reg}
      + {{DIGIT_PAD{1'b0}}, sa_res_y_reg};
  assign acc_m_sum = (sa_first ? {ACC_W{1'b0}} : acc_m_reg) + {{DIGIT_PAD{1'b0}}, sa_res_m_reg};

  always @(posedge clk) begin
    if (!rst_n || wipe) begin
      carry2_reg   <= 1'b0;
      top_bit_reg  <= 1'b0;
      m_top_reg    <= 1'b0;
      acc_in_reg   <= {ACC_W{1'b0}};
      acc_m_reg    <= {ACC_W{1'b0}};
      sb_valid_reg <= 1'b0;
      sb_word_reg  <= {CNT_W{1'b0}};
      sb_a_reg     <= {WW{1'b0}};
      sb_b_reg     <= {WW{1'b0}};
      sb_two_reg   <= 1'b0;
    end else begin
      sb_valid_reg <= sa_valid_reg && writes_result && !op_nprime && !op_fprep
          && !(op_fold && (sa_word_reg >= fold_x_words));
      if (sa_valid_reg) begin
        carry2_reg <= sum2[WW];
        top_bit_reg <= sa_r1_reg[WW-1];
        m_top_reg <= sa_m_reg[WW-1];
        acc_in_reg <= acc_in_sum;
        acc_m_reg <= acc_m_sum;
        sb_word_reg <= sa_word_reg;
        sb_a_reg <= op_finsub ? sa_x_reg : opa2;
        sb_b_reg <= op_finsub ? sa_r1_reg : sum2[WW-1:0];
        sb_two_reg <= op_finsub || op_modadd || op_modsub || op_radd;
      end
    end
  end

  // Operations with two results read at least two words per tuple, so the
  // region B write never meets the next region A write.
  always @(posedge clk) begin
    if (!rst_n || wipe) begin
      hold_valid_reg <= 1'b0;
      hold_word_reg  <= {CNT_W{1'b0}};
      hold_reg       <= {WW{1'b0}};
    end else begin
      hold_valid_reg <= sb_valid_reg && sb_two_reg;
      hold_word_reg  <= sb_word_reg;
      hold_reg       <= sb_b_reg;
    end
  end

  // END OF PASS
  always @(posedge clk) begin
    if (!rst_n || wipe) begin
      sel_prev_reg <= 1'b0;
      sel_reg      <= 1'b0;
    end else if (drain_end) begin
      sel_prev_reg <= carry2_reg;
      if (op_finsub) sel_reg <= carry1_reg;
      else if (op_modadd) sel_reg <= carry1_reg || carry2_reg;
      else if (op_modsub) sel_reg <= !carry1_reg;
      // X + Y against 2M, whose top bit can lie above the len words
      else if (op_radd)
        sel_reg <= carry1_reg ? !(m_top_reg && !carry2_reg) : (!m_top_reg && carry2_reg);
      else sel_reg <= 1'b0;
    end
  end

  // FOLD ARGUMENTS
  always @(posedge clk) begin
    if (!rst_n || wipe) begin
      fold_c_reg       <= 32'd0;
      fold_k_reg       <= {KW{1'b0}};
      fold_arg_bad_reg <= 1'b0;
    end else if (tup_valid_reg && op_fold) begin
      if (tup_word_reg == fold_x_words) begin
        fold_c_reg       <= tup_y_reg[31:0];
        fold_arg_bad_reg <= (tup_y_reg[WW-1:32] != 32'd0);
      end
      if (tup_word_reg == fold_x_words + 1'b1) begin
        fold_k_reg       <= tup_y_reg[KW-1:0];
        fold_arg_bad_reg <= fold_arg_bad_reg || (tup_y_reg[WW-1:KW] != {(WW - KW) {1'b0}});
      end
    end
  end

  // OUTPUTS
  assign tuple_valid  = tup_valid_reg;
  assign tuple_word   = tup_word_reg;
  assign tuple_first  = tup_first;
  assign tuple_m      = tup_m_reg;
  assign flags        = {
    flag_eq_reg, flag_high_zero_reg, flag_low_small_reg, flag_topnz_reg, flag_odd_reg, flag_zero_reg
  };
  assign carry1       = carry1_reg;
  assign acc_in       = acc_in_reg;
  assign acc_m        = acc_m_reg;
  assign sb_valid     = sb_valid_reg;
  assign sb_word      = sb_word_reg;
  assign sb_a         = sb_a_reg;
  assign hold_valid   = hold_valid_reg;
  assign hold_word    = hold_word_reg;
  assign hold         = hold_reg;
  assign sel          = sel_reg;
  assign sel_prev     = sel_prev_reg;
  assign fold_c       = fold_c_reg;
  assign fold_k       = fold_k_reg;
  assign fold_arg_bad = fold_arg_bad_reg;

endmodule
