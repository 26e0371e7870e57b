// Three folds V = (V mod 2^k) + c * floor(V / 2^k) in place on the ALU working buffer.
`include "ozp_defs.vh"

module ozp_alu_fold (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire                   wipe,
    input  wire                   start,        // X in buffer words 0 to 2 len - 1
    input  wire [ `OZP_LEN_W-1:0] len,
    input  wire [           31:0] c,
    input  wire [           13:0] k,
    output wire                   done,         // held until the next start
    // working buffer
    output reg                    buf_rd_en,
    output reg  [            7:0] buf_rd_addr,
    input  wire [`OZP_WORD_W-1:0] buf_rd_data,
    output wire                   buf_wr_en,
    output wire [            7:0] buf_wr_addr,
    output wire [`OZP_WORD_W-1:0] buf_wr_data,
    // shared multiplier
    output wire [`OZP_WORD_W-1:0] mul_a,
    output wire [           31:0] mul_b,
    input  wire [           95:0] mul_product,
    input  wire [`OZP_WORD_W-1:0] mul_a_held,
    // checks
    output wire [           15:0] qm_res,       // res(Q) res(2^k - c)
    output wire                   range_bad     // result not below 2M or not in len words
);

  localparam WW = `OZP_WORD_W;
  localparam LW = `OZP_LEN_W;
  localparam IDX_W = 9;  // word indices up to q + 2len
  localparam KW = 14;
  localparam RES_W = 16;
  localparam QACC_W = 28;  // digit sums of 3 x 130 words
  localparam FOLDS = 2'd3;
  localparam MUL_LAT = 4;

  // Each fold reads 2S + 1 words over 2S + 1 cycles, and its last write reaches
  // the buffer 10 cycles after its last read, so a fold takes 2S + 12 cycles.
  // S is 2 len for the first fold and len + 1 for the other two, because X
  // below 4M^2 leaves less than 2^(k+35) after one fold.
  localparam [IDX_W-1:0] FOLD_TAIL = 9'd11;  // last cycle at 4 len + 11
  localparam [IDX_W-1:0] SHORT_TAIL = 9'd13;  // last cycle at 2 len + 13
  localparam END_W = 3;
  localparam [END_W-1:0] END_LAST = 3'd5;

  // STATES
  localparam ST_W = 2;
  localparam [ST_W-1:0] ST_IDLE = 2'd0;
  localparam [ST_W-1:0] ST_RUN = 2'd1;
  localparam [ST_W-1:0] ST_END = 2'd2;  // residue product
  localparam [ST_W-1:0] ST_DONE = 2'd3;

  function [17:0] digit_sum;
    input [WW-1:0] w;
    begin
      digit_sum = {2'b00, w[15:0]} + {2'b00, w[31:16]} + {2'b00, w[47:32]} + {2'b00, w[63:48]};
    end
  endfunction

  reg  [         ST_W-1:0] state_reg;
  reg  [              1:0] fold_reg;
  reg  [        IDX_W-1:0] cycle_reg;
  reg  [        END_W-1:0] end_reg;
  reg  [        IDX_W-1:0] src_words_reg;  // S of this fold
  reg  [        IDX_W-1:0] fold_cycles_reg;
  reg  [        IDX_W-1:0] short_words_reg;  // len + 1
  reg  [        IDX_W-1:0] short_cycles_reg;
  reg  [        IDX_W-1:0] q_reg;
  reg  [              5:0] r_reg;
  reg  [        IDX_W-1:0] qp_reg;  // word of bit k + 1
  reg  [           WW-1:0] lo_mask_reg;
  reg  [           WW-1:0] top_mask_reg;  // bits at and above k + 1 in word qp
  reg  [           LW-1:0] len_reg;
  wire [           KW-1:0] k_next;  // k + 1
  reg  [             31:0] c_reg;
  reg  [              3:0] k_low_reg;
  wire                     last_fold;
  wire                     read_phase;

  // read issue
  reg  [        IDX_W-1:0] hi_idx_reg;
  reg  [        IDX_W-1:0] lo_idx_reg;
  reg                      rd_hi;
  reg  [        IDX_W-1:0] rd_idx;
  reg                      rd_zero;
  reg                      ret_valid_reg;
  reg                      ret_hi_reg;
  reg                      ret_zero_reg;
  reg  [        IDX_W-1:0] ret_idx_reg;
  wire [           WW-1:0] ret_word;

  // split
  reg  [           WW-1:0] hi_cur_reg;
  reg  [           WW-1:0] hi_new_reg;
  wire [         2*WW-1:0] hi_pair;
  wire [           WW-1:0] hi_word;
  wire [           WW-1:0] hi_unused;  // shifted out of the window
  reg  [           WW-1:0] lo_word;
  reg                      f1_valid_reg;
  reg  [        IDX_W-1:0] f1_idx_reg;
  reg  [           WW-1:0] f1_hi_reg;
  reg  [           WW-1:0] f1_lo_reg;

  // multiply alignment
  reg  [      MUL_LAT-1:0] md_valid_reg;
  reg  [MUL_LAT*IDX_W-1:0] md_idx_reg;
  reg  [   MUL_LAT*WW-1:0] md_lo_reg;
  wire [        IDX_W-1:0] md_idx;
  wire [           WW-1:0] md_lo;
  wire [             WW:0] s1_sum;


  // sum stages
  reg                      s1_valid_reg;
  reg  [        IDX_W-1:0] s1_idx_reg;
  reg  [             WW:0] s1_sum_reg;
  reg  [             31:0] s1_high_reg;
  reg                      s2_valid_reg;
  reg  [        IDX_W-1:0] s2_idx_reg;
  reg  [           WW-1:0] s2_low_reg;
  reg  [             32:0] s2_carry_reg;
  reg  [             32:0] carry_word_reg;  // c * floor part into the next word
  reg                      carry_bit_reg;
  wire [             WW:0] s3_sum;
  reg                      s3_valid_reg;
  reg  [        IDX_W-1:0] s3_idx_reg;
  reg  [           WW-1:0] s3_word_reg;
  reg                      overflow_reg;

  // range check on the last fold
  reg                      u_valid_reg;
  reg  [           WW-1:0] u_word_reg;
  reg  [           WW-1:0] u_mask_reg;
  reg                      u_beyond_reg;  // word at or above len
  reg                      u_carry_reg;
  wire [             WW:0] u_sum;
  reg                      range_reg;

  // residues
  reg  [       QACC_W-1:0] q_acc_reg;
  reg  [          RES_W:0] q_fold_reg;
  reg  [        RES_W-1:0] q_res_reg;
  reg  [        RES_W-1:0] m_res_reg;
  reg  [      2*RES_W-1:0] qm_product_reg;
  reg  [          RES_W:0] qm_fold_reg;
  reg  [        RES_W-1:0] qm_res_reg;
  wire [          RES_W:0] c_fold;
  wire [        RES_W-1:0] c_res;
  wire [          RES_W:0] m_sum;

  assign last_fold  = (fold_reg == FOLDS - 1'b1);
  assign read_phase = (state_reg == ST_RUN) && (cycle_reg <= {src_words_reg[IDX_W-2:0], 1'b0});
  assign done       = (state_reg == ST_DONE);

  // PARAMETERS OF THE OPERATION
  assign k_next     = k + 1'b1;

  always @(posedge clk) begin
    if (!rst_n || wipe) begin
      len_reg          <= {LW{1'b0}};
      c_reg            <= 32'd0;
      k_low_reg        <= 4'd0;
      src_words_reg    <= {IDX_W{1'b0}};
      fold_cycles_reg  <= {IDX_W{1'b0}};
      short_words_reg  <= {IDX_W{1'b0}};
      short_cycles_reg <= {IDX_W{1'b0}};
      q_reg            <= {IDX_W{1'b0}};
      r_reg            <= 6'd0;
      qp_reg           <= {IDX_W{1'b0}};
      lo_mask_reg      <= {WW{1'b0}};
      top_mask_reg     <= {WW{1'b0}};
    end else if (state_reg == ST_RUN && cycle_reg == fold_cycles_reg) begin
      src_words_reg   <= short_words_reg;
      fold_cycles_reg <= short_cycles_reg;
    end else if (start) begin
      len_reg          <= len;
      c_reg            <= c;
      k_low_reg        <= k[3:0];
      src_words_reg    <= {1'b0, len, 1'b0};
      fold_cycles_reg  <= {len, 2'b00} + FOLD_TAIL;
      short_words_reg  <= {2'b00, len} + 1'b1;
      short_cycles_reg <= {1'b0, len, 1'b0} + SHORT_TAIL;
      q_reg            <= {1'b0, k[KW-1:6]};
      r_reg            <= k[5:0];
      qp_reg           <= {1'b0, k_next[KW-1:6]};
      lo_mask_reg      <= ~({WW{1'b1}} << k[5:0]);
      top_mask_reg     <= {WW{1'b1}} << k_next[5:0];
    end
  end

  // CONTROL
  always @(posedge clk) begin
    if (!rst_n || wipe) begin
      state_reg <= ST_IDLE;
      fold_reg  <= 2'd0;
      cycle_reg <= {IDX_W{1'b0}};
      end_reg   <= {END_W{1'b0}};
    end else begin
      case (state_reg)
        ST_RUN: begin
          if (cycle_reg == fold_cycles_reg) begin
            cycle_reg <= {IDX_W{1'b0}};
            fold_reg  <= fold_reg + 1'b1;
            if (last_fold) state_reg <= ST_END;
          end else begin
            cycle_reg <= cycle_reg + 1'b1;
          end
          end_reg <= {END_W{1'b0}};
        end
        ST_END: begin
          end_reg <= end_reg + 1'b1;
          if (end_reg == END_LAST) state_reg <= ST_DONE;
        end
        // idle or done
        default: begin
          if (start) begin
            state_reg <= ST_RUN;
            fold_reg  <= 2'd0;
            cycle_reg <= {IDX_W{1'b0}};
          end
        end
      endcase
    end
  end

  // READ ISSUE
  // Cycle 0 reads V[q]. Then odd cycles read V[q + i + 1] for the high part and
  // even cycles V[i] for the low part of word i. Words at or above S read as zero.
  always @(*) begin
    rd_hi = (cycle_reg == {IDX_W{1'b0}}) || cycle_reg[0];
    rd_idx = rd_hi ? hi_idx_reg : lo_idx_reg;
    rd_zero = (rd_idx >= src_words_reg);
    buf_rd_en = read_phase && !rd_zero;
    buf_rd_addr = rd_idx[7:0];
  end

  always @(posedge clk) begin
    if (!rst_n || wipe) begin
      hi_idx_reg    <= {IDX_W{1'b0}};
      lo_idx_reg    <= {IDX_W{1'b0}};
      ret_valid_reg <= 1'b0;
      ret_hi_reg    <= 1'b0;
      ret_zero_reg  <= 1'b0;
      ret_idx_reg   <= {IDX_W{1'b0}};
    end else begin
      if (start) begin
        hi_idx_reg <= {1'b0, k[KW-1:6]};
        lo_idx_reg <= {IDX_W{1'b0}};
      end else if (!read_phase) begin
        hi_idx_reg <= q_reg;
        lo_idx_reg <= {IDX_W{1'b0}};
      end else if (rd_hi) begin
        hi_idx_reg <= hi_idx_reg + 1'b1;
      end else begin
        lo_idx_reg <= lo_idx_reg + 1'b1;
      end
      ret_valid_reg <= read_phase;
      ret_hi_reg    <= rd_hi;
      ret_zero_reg  <= rd_zero;
      ret_idx_reg   <= rd_idx;
    end
  end

  assign ret_word  = ret_zero_reg ? {WW{1'b0}} : buf_rd_data;

  // SPLIT
  assign hi_pair   = {hi_new_reg, hi_cur_reg} >> r_reg;
  assign hi_word   = hi_pair[WW-1:0];
  assign hi_unused = hi_pair[2*WW-1:WW];

  always @(*) begin
    if (ret_idx_reg < q_reg) lo_word = ret_word;
    else if (ret_idx_reg == q_reg) lo_word = ret_word & lo_mask_reg;
    else lo_word = {WW{1'b0}};
  end

  always @(posedge clk) begin
    if (!rst_n || wipe) begin
      hi_cur_reg   <= {WW{1'b0}};
      hi_new_reg   <= {WW{1'b0}};
      f1_valid_reg <= 1'b0;
      f1_idx_reg   <= {IDX_W{1'b0}};
      f1_hi_reg    <= {WW{1'b0}};
      f1_lo_reg    <= {WW{1'b0}};
    end else begin
      if (ret_valid_reg && ret_hi_reg) begin
        hi_cur_reg <= hi_new_reg;
        hi_new_reg <= ret_word;
      end
      f1_valid_reg <= ret_valid_reg && !ret_hi_reg;
      if (ret_valid_reg && !ret_hi_reg) begin
        f1_idx_reg <= ret_idx_reg;
        f1_hi_reg  <= hi_word;
        f1_lo_reg  <= lo_word;
      end
    end
  end

  // MULTIPLY
  assign mul_a = f1_valid_reg ? f1_hi_reg : {WW{1'b0}};
  assign mul_b = c_reg;

  always @(posedge clk) begin
    if (!rst_n || wipe) begin
      md_valid_reg <= {MUL_LAT{1'b0}};
      md_idx_reg   <= {(MUL_LAT * IDX_W) {1'b0}};
      md_lo_reg    <= {(MUL_LAT * WW) {1'b0}};
    end else begin
      md_valid_reg <= {md_valid_reg[MUL_LAT-2:0], f1_valid_reg};
      md_idx_reg   <= {md_idx_reg[(MUL_LAT-1)*IDX_W-1:0], f1_idx_reg};
      md_lo_reg    <= {md_lo_reg[(MUL_LAT-1)*WW-1:0], f1_lo_reg};
    end
  end

  assign md_idx = md_idx_reg[MUL_LAT*IDX_W-1-:IDX_W];
  assign md_lo  = md_lo_reg[MUL_LAT*WW-1-:WW];

  // SUMS
  // Word i is lo_i + low(c * hi_i) + high(c * hi_(i-1)) plus the carries. The
  // high part and the first carry are merged into one 33-bit word a stage
  // early, so the loop through the last adder is its own carry bit.
  assign s1_sum = {1'b0, md_lo} + {1'b0, mul_product[WW-1:0]};
  assign s3_sum = {1'b0, s2_low_reg} + {31'd0, carry_word_reg} + {{WW{1'b0}}, carry_bit_reg};

  always @(posedge clk) begin
    if (!rst_n || wipe) begin
      s1_valid_reg   <= 1'b0;
      s1_idx_reg     <= {IDX_W{1'b0}};
      s1_sum_reg     <= {(WW + 1) {1'b0}};
      s1_high_reg    <= 32'd0;
      s2_valid_reg   <= 1'b0;
      s2_idx_reg     <= {IDX_W{1'b0}};
      s2_low_reg     <= {WW{1'b0}};
      s2_carry_reg   <= 33'd0;
      carry_word_reg <= 33'd0;
      carry_bit_reg  <= 1'b0;
      s3_valid_reg   <= 1'b0;
      s3_idx_reg     <= {IDX_W{1'b0}};
      s3_word_reg    <= {WW{1'b0}};
      overflow_reg   <= 1'b0;
    end else begin
      s1_valid_reg <= md_valid_reg[MUL_LAT-1];
      if (md_valid_reg[MUL_LAT-1]) begin
        s1_idx_reg  <= md_idx;
        s1_sum_reg  <= s1_sum;
        s1_high_reg <= mul_product[95:64];
      end

      s2_valid_reg <= s1_valid_reg;
      if (s1_valid_reg) begin
        s2_idx_reg   <= s1_idx_reg;
        s2_low_reg   <= s1_sum_reg[WW-1:0];
        s2_carry_reg <= {1'b0, s1_high_reg} + {32'd0, s1_sum_reg[WW]};
      end

      s3_valid_reg <= s2_valid_reg;
      if (state_reg == ST_RUN && cycle_reg == {IDX_W{1'b0}}) begin
        carry_word_reg <= 33'd0;
        carry_bit_reg  <= 1'b0;
      end else if (s2_valid_reg) begin
        s3_idx_reg     <= s2_idx_reg;
        s3_word_reg    <= s3_sum[WW-1:0];
        carry_word_reg <= s2_carry_reg;
        carry_bit_reg  <= s3_sum[WW];
      end

      // What is left after word S - 1 did not fit, which a valid c and k never
      // give. After the first fold every word from len + 1 up must be zero,
      // because the other two folds do not read them.
      if (start) begin
        overflow_reg <= 1'b0;
      end else if (state_reg == ST_RUN && cycle_reg == fold_cycles_reg) begin
        overflow_reg <= overflow_reg || carry_bit_reg || (carry_word_reg != 33'd0);
      end else if (s3_valid_reg && (fold_reg == 2'd0) && (s3_idx_reg >= short_words_reg)) begin
        overflow_reg <= overflow_reg || (s3_word_reg != {WW{1'b0}});
      end
    end
  end

  assign buf_wr_en = s3_valid_reg;
  assign buf_wr_addr = s3_idx_reg[7:0];
  assign buf_wr_data = s3_word_reg;

  // RANGE CHECK
  // The final V is below 2M = 2^(k+1) - 2c when V + 2c has no bit at or above
  // k + 1, and every word at or above len must be zero.
  assign u_sum = {1'b0, s3_word_reg} + {{(WW - 33) {1'b0}}, (s3_idx_reg == {IDX_W{1'b0}}) ? {c_reg, 1'b0} : 33'd0}
      + {{WW{1'b0}}, u_carry_reg};

  always @(posedge clk) begin
    if (!rst_n || wipe) begin
      u_valid_reg  <= 1'b0;
      u_word_reg   <= {WW{1'b0}};
      u_mask_reg   <= {WW{1'b0}};
      u_beyond_reg <= 1'b0;
      u_carry_reg  <= 1'b0;
      range_reg    <= 1'b0;
    end else begin
      u_valid_reg <= s3_valid_reg && last_fold;
      if (s3_valid_reg && last_fold) begin
        u_word_reg   <= u_sum[WW-1:0];
        u_carry_reg  <= u_sum[WW];
        u_beyond_reg <= (s3_idx_reg >= {2'b00, len_reg}) && (s3_word_reg != {WW{1'b0}});
        if (s3_idx_reg < qp_reg) u_mask_reg <= {WW{1'b0}};
        else if (s3_idx_reg == qp_reg) u_mask_reg <= top_mask_reg;
        else u_mask_reg <= {WW{1'b1}};
      end else if (state_reg != ST_RUN) begin
        u_carry_reg <= 1'b0;
      end
      if (start) begin
        range_reg <= 1'b0;
      end else if (u_valid_reg) begin
        range_reg <= range_reg || u_beyond_reg || ((u_word_reg & u_mask_reg) != {WW{1'b0}});
      end else if (state_reg == ST_END && end_reg == {END_W{1'b0}}) begin
        range_reg <= range_reg || u_carry_reg || overflow_reg;
      end
    end
  end

  assign range_bad = range_reg;

  // RESIDUES
  // The sum Q of the floor parts over the three folds satisfies
  // X = Q (2^k - c) + V, checked against the written result. Q is summed from
  // the multiplier's own operand register, because a wrong word there changes
  // the product by a multiple of c, which is invisible when c = 0 mod 2^16 - 1.
  assign c_fold = {1'b0, c_reg[15:0]} + {1'b0, c_reg[31:16]};
  assign c_res = c_fold[RES_W-1:0] + {{(RES_W - 1) {1'b0}}, c_fold[RES_W]};
  assign m_sum = {1'b0, 16'd1 << k_low_reg} + {1'b0, ~c_res};

  always @(posedge clk) begin
    if (!rst_n || wipe) begin
      q_acc_reg      <= {QACC_W{1'b0}};
      q_fold_reg     <= {(RES_W + 1) {1'b0}};
      q_res_reg      <= {RES_W{1'b0}};
      m_res_reg      <= {RES_W{1'b0}};
      qm_product_reg <= {(2 * RES_W) {1'b0}};
      qm_fold_reg    <= {(RES_W + 1) {1'b0}};
      qm_res_reg     <= {RES_W{1'b0}};
    end else begin
      if (start) begin
        q_acc_reg <= {QACC_W{1'b0}};
      end else if (md_valid_reg[0]) begin
        q_acc_reg <= q_acc_reg + {{(QACC_W - 18) {1'b0}}, digit_sum(mul_a_held)};
      end
      if (state_reg == ST_END) begin
        case (end_reg)
          3'd0: q_fold_reg <= {1'b0, q_acc_reg[15:0]} + {5'd0, q_acc_reg[QACC_W-1:16]};
          3'd1: begin
            q_res_reg <= q_fold_reg[RES_W-1:0] + {{(RES_W - 1) {1'b0}}, q_fold_reg[RES_W]};
            m_res_reg <= m_sum[RES_W-1:0] + {{(RES_W - 1) {1'b0}}, m_sum[RES_W]};
          end
          3'd2: qm_product_reg <= q_res_reg * m_res_reg;
          3'd3: qm_fold_reg <= {1'b0, qm_product_reg[15:0]} + {1'b0, qm_product_reg[31:16]};
          3'd4: qm_res_reg <= qm_fold_reg[RES_W-1:0] + {{(RES_W - 1) {1'b0}}, qm_fold_reg[RES_W]};
          default: ;
        endcase
      end
    end
  end

  assign qm_res = qm_res_reg;

endmodule
