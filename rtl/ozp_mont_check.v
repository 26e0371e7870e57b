// Residue, range and length checks of one chain slot.
`include "ozp_defs.vh"

module ozp_mont_check (
    input wire                  clk,
    input wire                  rst_n,
    input wire                  clear,
    input wire [`OZP_LEN_W-1:0] len,

    // STORE READS OF N, A AND B
    input wire        load_valid,
    input wire [ 1:0] load_target,
    input wire        load_bank,
    input wire        load_first,
    input wire [63:0] load_data,

    // OPERAND SOURCES AT ISSUE
    input wire       issue_valid,
    input wire       issue_parity,
    input wire [1:0] issue_asrc,
    input wire       issue_akeep,
    input wire       issue_abank,
    input wire [1:0] issue_bsrc,
    input wire       issue_bbank,

    // ROW EVENTS
    input wire        ev_valid,
    input wire        ev_parity,
    input wire [63:0] ev_q,
    input wire [63:0] ev_low,

    // RESULT WORDS
    input wire        res_valid,
    input wire        res_first,
    input wire        res_last,
    input wire        res_plain,
    input wire        res_parity,
    input wire [63:0] res_t,
    input wire [63:0] res_n,

    output wire       det_valid,
    output wire [1:0] det_code,
    output wire       done
);

  localparam LW = `OZP_LEN_W;
  localparam RW = 16;
  localparam TARGET_MOD = 2'd0;
  localparam TARGET_A = 2'd2;
  localparam TARGET_B = 2'd3;

  // Residue of a 64-bit word modulo 2^16 - 1, where 2^16 - 1 stands for 0
  function [RW-1:0] res_word;
    input [63:0] w;
    reg [17:0] s1;
    reg [16:0] s2;
    begin
      s1       = {2'b00, w[15:0]} + {2'b00, w[31:16]} + {2'b00, w[47:32]} + {2'b00, w[63:48]};
      s2       = {1'b0, s1[15:0]} + {15'd0, s1[17:16]};
      res_word = s2[15:0] + {15'd0, s2[16]};
    end
  endfunction

  function [RW-1:0] res_add;
    input [RW-1:0] x;
    input [RW-1:0] y;
    reg [RW:0] s;
    begin
      s       = {1'b0, x} + {1'b0, y};
      res_add = s[RW-1:0] + {{(RW - 1) {1'b0}}, s[RW]};
    end
  endfunction

  function [RW-1:0] res_mul;
    input [RW-1:0] x;
    input [RW-1:0] y;
    reg [2*RW-1:0] p;
    begin
      p       = x * y;
      res_mul = res_add(p[RW-1:0], p[2*RW-1:RW]);
    end
  endfunction

  function [RW-1:0] res_norm;
    input [RW-1:0] x;
    begin
      res_norm = (x == {RW{1'b1}}) ? {RW{1'b0}} : x;
    end
  endfunction

  reg     [RW-1:0] n_res_reg;
  reg     [RW-1:0] a_bank_res_reg [0:1];
  reg     [RW-1:0] b_bank_res_reg [0:1];
  reg     [RW-1:0] prev_res_reg;

  reg     [RW-1:0] a_res_reg      [0:1];
  reg              a_prev_reg     [0:1];
  reg              a_keep_reg     [0:1];
  reg     [RW-1:0] last_a_res_reg;
  wire    [RW-1:0] a_res_now;
  reg     [RW-1:0] b_res_reg      [0:1];
  reg              b_prev_reg     [0:1];
  reg     [RW-1:0] q_res_reg      [0:1];
  reg     [RW-1:0] low_res_reg    [0:1];
  reg     [LW-1:0] rows_reg       [0:1];

  reg     [RW-1:0] t_res_reg;
  reg              below_reg;
  reg              n_top_reg;

  wire    [RW-1:0] load_res;
  wire    [RW-1:0] word_res;
  wire    [RW-1:0] t_res_next;
  wire    [  63:0] two_n;
  wire             below_next;
  wire             below_so_far;

  reg              c1_valid_reg;
  reg              c1_plain_reg;
  reg     [RW-1:0] c1_a_reg;
  reg     [RW-1:0] c1_b_reg;
  reg     [RW-1:0] c1_q_reg;
  reg     [RW-1:0] c1_n_reg;
  reg     [RW-1:0] c1_t_reg;
  reg              c1_below_reg;
  reg              c1_rows_ok_reg;

  reg              c2_valid_reg;
  reg              c2_plain_reg;
  reg     [RW-1:0] c2_ab_reg;
  reg     [RW-1:0] c2_qn_reg;
  reg     [RW-1:0] c2_t_reg;
  reg              c2_below_reg;
  reg              c2_rows_ok_reg;

  wire    [RW-1:0] lhs;
  wire    [RW-1:0] rhs;
  wire             residue_bad;
  wire             range_bad;
  wire             length_bad;
  reg              det_valid_reg;
  reg     [   1:0] det_code_reg;
  reg              done_reg;
  integer          k;

  // OPERAND RESIDUES AS LOADED
  assign load_res = res_word(load_data);

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      n_res_reg <= {RW{1'b0}};
      for (k = 0; k < 2; k = k + 1) begin
        a_bank_res_reg[k] <= {RW{1'b0}};
        b_bank_res_reg[k] <= {RW{1'b0}};
      end
    end else if (load_valid) begin
      case (load_target)
        TARGET_MOD: n_res_reg <= load_first ? load_res : res_add(n_res_reg, load_res);
        TARGET_A: begin
          a_bank_res_reg[load_bank] <= load_first ? load_res :
              res_add(a_bank_res_reg[load_bank], load_res);
        end
        TARGET_B: begin
          b_bank_res_reg[load_bank] <= load_first ? load_res :
              res_add(b_bank_res_reg[load_bank], load_res);
        end
        default: ;
      endcase
    end
  end

  // SOURCES AND ROW SUMS PER PRODUCT
  // Products alternate between two sets, because the rows of the next product
  // start before the result of this one has streamed out.
  always @(posedge clk) begin
    if (!rst_n || clear) begin
      for (k = 0; k < 2; k = k + 1) begin
        a_res_reg[k]   <= {RW{1'b0}};
        a_prev_reg[k]  <= 1'b0;
        a_keep_reg[k]  <= 1'b0;
        b_res_reg[k]   <= {RW{1'b0}};
        b_prev_reg[k]  <= 1'b0;
        q_res_reg[k]   <= {RW{1'b0}};
        low_res_reg[k] <= {RW{1'b0}};
        rows_reg[k]    <= {LW{1'b0}};
      end
    end else begin
      if (issue_valid) begin
        a_res_reg[issue_parity]   <= (issue_asrc == `OZP_ASRC_ONE) ? {{(RW - 1) {1'b0}}, 1'b1} :
                                     a_bank_res_reg[issue_abank];
        a_prev_reg[issue_parity] <= (issue_asrc == `OZP_ASRC_RESULT);
        a_keep_reg[issue_parity] <= issue_akeep;
        b_res_reg[issue_parity]   <= (issue_bsrc == `OZP_BSRC_ONE) ? {{(RW - 1) {1'b0}}, 1'b1} :
                                     b_bank_res_reg[issue_bbank];
        b_prev_reg[issue_parity] <= (issue_bsrc == `OZP_BSRC_PREV);
        q_res_reg[issue_parity] <= {RW{1'b0}};
        low_res_reg[issue_parity] <= {RW{1'b0}};
        rows_reg[issue_parity] <= {LW{1'b0}};
      end
      if (ev_valid) begin
        q_res_reg[ev_parity]   <= res_add(q_res_reg[ev_parity], res_word(ev_q));
        low_res_reg[ev_parity] <= res_add(low_res_reg[ev_parity], res_word(ev_low));
        rows_reg[ev_parity]    <= rows_reg[ev_parity] + 1'b1;
      end
    end
  end

  // RESULT STREAM
  // The result is compared with 2N from the low word up. The last word that
  // differs decides.
  assign word_res     = res_word(res_t);
  assign t_res_next   = res_first ? word_res : res_add(t_res_reg, word_res);
  assign two_n        = {res_n[62:0], res_first ? 1'b0 : n_top_reg};
  assign below_so_far = !res_first && below_reg;
  assign below_next   = (res_t < two_n) || ((res_t == two_n) && below_so_far);

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      t_res_reg    <= {RW{1'b0}};
      below_reg    <= 1'b0;
      n_top_reg    <= 1'b0;
      prev_res_reg <= {RW{1'b0}};
    end else if (res_valid) begin
      t_res_reg <= t_res_next;
      below_reg <= below_next;
      n_top_reg <= res_n[63];
      if (res_last) begin
        prev_res_reg <= t_res_next;
      end
    end
  end

  // CHECK PIPELINE
  // A KEEP operand has the A residue of the product before it
  assign a_res_now = a_keep_reg[res_parity] ? last_a_res_reg :
                     a_prev_reg[res_parity] ? prev_res_reg : a_res_reg[res_parity];

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      last_a_res_reg <= {{(RW - 1) {1'b0}}, 1'b1};
    end else if (res_valid && res_last) begin
      last_a_res_reg <= a_res_now;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      c1_valid_reg <= 1'b0;
      c2_valid_reg <= 1'b0;
    end else begin
      c1_valid_reg <= res_valid && res_last;
      c2_valid_reg <= c1_valid_reg;
    end
  end

  always @(posedge clk) begin
    c1_plain_reg   <= res_plain;
    c1_a_reg       <= a_res_now;
    c1_b_reg       <= b_prev_reg[res_parity] ? prev_res_reg : b_res_reg[res_parity];
    c1_q_reg       <= q_res_reg[res_parity];
    c1_n_reg       <= n_res_reg;
    c1_t_reg       <= res_plain ? res_add(t_res_next, low_res_reg[res_parity]) : t_res_next;
    c1_below_reg   <= below_next;
    c1_rows_ok_reg <= (rows_reg[res_parity] == len);

    c2_plain_reg   <= c1_plain_reg;
    c2_ab_reg      <= res_mul(c1_a_reg, c1_b_reg);
    c2_qn_reg      <= res_mul(c1_q_reg, c1_n_reg);
    c2_t_reg       <= c1_t_reg;
    c2_below_reg   <= c1_below_reg;
    c2_rows_ok_reg <= c1_rows_ok_reg;
  end

  assign lhs         = res_norm(c2_plain_reg ? c2_ab_reg : res_add(c2_ab_reg, c2_qn_reg));
  assign rhs         = res_norm(c2_t_reg);
  assign residue_bad = (lhs != rhs);
  assign range_bad   = !c2_plain_reg && !c2_below_reg;
  assign length_bad  = !c2_rows_ok_reg;

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      det_valid_reg <= 1'b0;
      det_code_reg  <= `OZP_DET_NONE;
      done_reg      <= 1'b0;
    end else begin
      det_valid_reg <= c2_valid_reg && (residue_bad || range_bad || length_bad);
      det_code_reg  <= !c2_valid_reg ? `OZP_DET_NONE :
                       residue_bad ? `OZP_DET_RESIDUE :
                       range_bad ? `OZP_DET_RANGE :
                       length_bad ? `OZP_DET_LENGTH : `OZP_DET_NONE;
      done_reg <= c2_valid_reg;
    end
  end

  assign det_valid = det_valid_reg;
  assign det_code  = det_code_reg;
  assign done      = done_reg;

endmodule
