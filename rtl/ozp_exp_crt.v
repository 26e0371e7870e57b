// CRT program of a context: R^2 of the halves, Horner steps, both exponent chains, Garner and verification.
`include "ozp_defs.vh"

module ozp_exp_crt #(
    parameter POS_W = 12
) (
    input wire clk,
    input wire rst_n,

    // JOB
    input  wire                   go,
    input  wire                   stop,
    output wire                   done,
    output wire                   verified,
    input  wire                   r2n,
    input  wire                   r2p,
    input  wire                   r2q,
    input  wire [ `OZP_WIN_W-1:0] window,
    input  wire [ `OZP_LEN_W-1:0] len_n,
    input  wire [ `OZP_LEN_W-1:0] len_p,
    input  wire [ `OZP_LEN_W-1:0] len_q,
    input  wire [            3:0] squares_n,
    input  wire [            3:0] squares_p,
    input  wire [            3:0] squares_q,
    input  wire [ `OZP_LEN_W-1:0] odd_n,
    input  wire [ `OZP_LEN_W-1:0] odd_p,
    input  wire [ `OZP_LEN_W-1:0] odd_q,
    input  wire [            6:0] chunks_p,
    input  wire [            6:0] chunks_q,
    input  wire [            6:0] chunks_g,
    input  wire [`OZP_BITS_W-1:0] e_bits,
    input  wire [      POS_W-1:0] top_index_p,
    input  wire [      POS_W-1:0] top_pos_p,
    input  wire [      POS_W-1:0] top_index_q,
    input  wire [      POS_W-1:0] top_pos_q,
    input  wire [      POS_W-1:0] top_index_e,
    input  wire [      POS_W-1:0] top_pos_e,

    // ALU
    output wire                      alu_req,
    output reg  [ `OZP_ALU_OP_W-1:0] alu_op,
    output reg  [    `OZP_LEN_W-1:0] alu_len,
    output reg  [`OZP_ALU_ARG_W-1:0] alu_arg,
    output reg  [    `OZP_BANK_AW:0] alu_x,
    output reg  [    `OZP_BANK_AW:0] alu_y,
    output reg  [    `OZP_BANK_AW:0] alu_m,
    output reg  [    `OZP_BANK_AW:0] alu_dst,
    input  wire                      alu_taken,
    input  wire                      alu_rsp,
    input  wire [     `OZP_AF_W-1:0] alu_rsp_flags,

    // CHAIN ENGINES
    output wire [            1:0] eng_go,
    input  wire [            1:0] eng_busy,
    output wire [            2:0] kind,
    output wire                   r2n_chain,
    output wire [ `OZP_WIN_W-1:0] chain_window,
    output wire [ `OZP_LEN_W-1:0] len,
    output wire [            3:0] squares,
    output wire [`OZP_BITS_W-1:0] x_bits,
    output wire [      POS_W-1:0] top_index,
    output wire [      POS_W-1:0] top_pos,
    output wire [ `OZP_BANK_AW:0] mod_addr,
    output wire [ `OZP_BANK_AW:0] np_addr,
    output wire [ `OZP_BANK_AW:0] seed_addr,
    output wire [ `OZP_BANK_AW:0] rsq_addr,
    output wire [ `OZP_BANK_AW:0] base_addr,
    output wire [ `OZP_BANK_AW:0] conv_addr,
    output wire                   conv_base,
    output wire                   table_bank,
    output wire [ `OZP_BANK_AW:0] exp_addr,
    output wire [ `OZP_BANK_AW:0] prod_a0,
    output wire [ `OZP_BANK_AW:0] prod_b0,
    output wire [ `OZP_BANK_AW:0] prod_d0,
    output wire [ `OZP_BANK_AW:0] prod_a1,
    output wire [ `OZP_BANK_AW:0] prod_b1,
    output wire [ `OZP_BANK_AW:0] prod_d1,
    output wire                   prod_two,
    output wire                   prod_mid,
    output wire [ `OZP_BANK_AW:0] prod_a_mid,
    output wire [ `OZP_BANK_AW:0] prod_d_mid,
    output wire                   prod_plain,
    // the q chains on the second engine
    output wire [            2:0] q_kind,
    output wire [ `OZP_BANK_AW:0] q_prod_a0,
    output wire [ `OZP_BANK_AW:0] q_prod_b0,
    output wire [ `OZP_BANK_AW:0] q_prod_d0,
    output wire [ `OZP_BANK_AW:0] q_prod_a1,
    output wire                   q_prod_two,
    output wire                   q_prod_mid,
    output wire [`OZP_BITS_W-1:0] q_x_bits,
    output wire [      POS_W-1:0] q_top_index,
    output wire [      POS_W-1:0] q_top_pos,
    output wire [ `OZP_LEN_W-1:0] q_len,
    output wire [            3:0] q_squares,
    output wire [ `OZP_BANK_AW:0] q_mod_addr,
    output wire [ `OZP_BANK_AW:0] q_np_addr,
    output wire [ `OZP_BANK_AW:0] q_seed_addr,
    output wire [ `OZP_BANK_AW:0] q_rsq_addr,
    output wire                   q_b_one
);

  localparam BW = `OZP_BANK_AW;
  localparam AW = `OZP_BANK_AW + 1;

  // CHAIN KINDS
  localparam [2:0] K_HALF = 3'd2;
  localparam [2:0] K_RSQ = 3'd3;
  localparam [2:0] K_PROD = 3'd4;
  localparam [2:0] K_VERIFY = 3'd7;

  // PROGRAM STEPS
  localparam C_IDLE = 5'd0;
  localparam C_NP_N = 5'd3;
  localparam C_RDBL = 5'd4;
  localparam C_RSQ = 5'd5;
  localparam C_RFIN = 5'd6;
  localparam C_HINIT = 5'd7;
  localparam C_HTOP = 5'd8;
  localparam C_HSTEP = 5'd9;
  localparam C_HADD = 5'd10;
  localparam C_EXP = 5'd11;
  localparam C_FIN_P = 5'd12;
  localparam C_FIN_Q = 5'd13;
  localparam C_FIN_G = 5'd14;
  localparam C_SUB = 5'd15;
  localparam C_MUL_H = 5'd16;
  localparam C_MUL_HQ = 5'd18;
  localparam C_ADD_M = 5'd19;
  localparam C_RDBL_N = 5'd20;
  localparam C_VERIFY = 5'd21;
  localparam C_FIN_V = 5'd22;
  localparam C_CMP = 5'd23;
  localparam C_END = 5'd24;
  localparam C_HADD_Q = 5'd25;
  localparam C_FIN_C = 5'd26;

  // VERIFICATION SET-UP STEPS
  localparam V_IDLE = 3'd0;
  localparam V_RSQ = 3'd1;
  localparam V_RSQ_WAIT = 3'd2;
  localparam V_PROD = 3'd3;
  localparam V_PROD_WAIT = 3'd4;
  localparam V_DONE = 3'd5;

  // STEP PHASES
  localparam PH_ISSUE = 1'b0;
  localparam PH_WAIT = 1'b1;

  // REGION ADDRESSES ({bank, word})
  localparam [AW-1:0] P_MOD = {1'b0, `OZP_RG_MOD};
  localparam [AW-1:0] Q_MOD = {1'b1, `OZP_RG_MOD};
  localparam [AW-1:0] P_NP = {1'b0, `OZP_RG_NPRIME};
  localparam [AW-1:0] Q_NP = {1'b1, `OZP_RG_NPRIME};
  localparam [AW-1:0] N_NP = {1'b0, 11'h421};
  localparam [AW-1:0] P_EXP = {1'b0, `OZP_RG_EXP};
  localparam [AW-1:0] N_MOD = {1'b0, `OZP_RG_BASE};
  localparam [AW-1:0] E_EXP = {1'b1, `OZP_RG_BASE};
  localparam [AW-1:0] C_VAL = {1'b0, `OZP_RG_TMP0};
  localparam [AW-1:0] N_RSQ = {1'b1, `OZP_RG_TMP0};
  localparam [AW-1:0] H_VAL = {1'b0, `OZP_RG_TMP1};
  localparam [AW-1:0] M_VAL = {1'b1, `OZP_RG_TMP1};
  localparam [AW-1:0] QINV = {1'b0, `OZP_RG_TMP2};
  localparam [AW-1:0] MQ_VAL = {1'b1, `OZP_RG_TMP2};
  localparam [BW-1:0] W_X = 11'h200;  // Horner M(acc, R^2)
  localparam [BW-1:0] W_Y = 11'h280;  // Horner M(chunk, R^2)
  localparam [BW-1:0] W_ACC = 11'h300;
  localparam [BW-1:0] W_SEED = 11'h380;
  localparam [BW-1:0] W_RAW = 11'h3c0;
  localparam [BW-1:0] W_CONV = 11'h440;
  localparam [AW-1:0] MPR_VAL = {1'b0, 11'h380};
  localparam [AW-1:0] MQR_VAL = {1'b0, 11'h3c0};
  localparam [AW-1:0] H_RAW = {1'b0, 11'h200};
  localparam [AW-1:0] N_SEED = {1'b1, 11'h000};
  localparam [AW-1:0] Q_RSQ = {1'b1, `OZP_RG_RSQ};
  localparam [AW-1:0] HQ_VAL = {1'b1, 11'h100};
  localparam [AW-1:0] V_RAW = {1'b1, 11'h180};
  localparam [AW-1:0] V_VAL = {1'b1, 11'h200};
  localparam [AW-1:0] V_T0 = {1'b0, 11'h000};
  localparam [AW-1:0] CR_RAW = {1'b1, 11'h280};
  localparam [AW-1:0] CR_VAL = {1'b1, 11'h300};

  reg [4:0] step_reg;
  reg phase_reg;
  reg half_reg;  // 0 p, 1 q
  reg garner_reg;  // Horner steps of m_q over p
  reg [BW-1:0] offset_reg;  // chunk offset
  reg [6:0] left_reg;  // chunks still to add
  reg [BW-1:0] offset_q_reg;  // q half, beside the p half
  reg [6:0] left_q_reg;
  reg run_p_reg;  // half takes part in the next Horner chain
  reg run_q_reg;
  reg add_q_reg;  // q has X and Y to add after p
  reg equal_reg;
  reg done_reg;

  // ALU operations run under the chains: n' of N, FINSUB of m_p R and of c R
  reg np_n_wait_reg;
  reg fin_p_wait_reg;
  reg fin_c_wait_reg;
  reg side_busy_reg;
  reg [4:0] side_step_reg;
  reg [4:0] side_step;
  reg [4:0] alu_sel;
  wire side_pick;
  wire side_req;
  wire side_room;
  wire hold;
  wire main_alu_req;
  wire np_n_ready;
  wire fin_p_ready;
  wire fin_c_ready;

  // T0 = R mod N and c R mod N on the second engine while Garner runs
  reg [2:0] setup_reg;
  wire garner_start;
  wire setup_start;
  wire setup_go;
  wire setup_ready;
  wire main_idle;
  wire unused_flags = ^{alu_rsp_flags[`OZP_AF_W-1:`OZP_AF_EQ+1], alu_rsp_flags[`OZP_AF_EQ-1:0]};

  // chain shape, registered one cycle ahead of the engine's go
  localparam SHAPE_W = 3 + 1 + `OZP_WIN_W + `OZP_LEN_W + 4 + `OZP_BITS_W + 2 * POS_W + 6 * AW +
      2 + 9 * AW + 3;
  reg [            2:0] kind_next;
  reg                   r2n_chain_next;
  reg [ `OZP_WIN_W-1:0] chain_window_next;
  reg [ `OZP_LEN_W-1:0] len_next;
  reg [            3:0] squares_next;
  reg [`OZP_BITS_W-1:0] x_bits_next;
  reg [      POS_W-1:0] top_index_next;
  reg [      POS_W-1:0] top_pos_next;
  reg [         AW-1:0] mod_addr_next;
  reg [         AW-1:0] np_addr_next;
  reg [         AW-1:0] seed_addr_next;
  reg [         AW-1:0] rsq_addr_next;
  reg [         AW-1:0] base_addr_next;
  reg [         AW-1:0] conv_addr_next;
  reg                   conv_base_next;
  reg                   table_bank_next;
  reg [         AW-1:0] exp_addr_next;
  reg [         AW-1:0] prod_a0_next;
  reg [         AW-1:0] prod_b0_next;
  reg [         AW-1:0] prod_d0_next;
  reg [         AW-1:0] prod_a1_next;
  reg [         AW-1:0] prod_b1_next;
  reg [         AW-1:0] prod_d1_next;
  reg                   prod_two_next;
  reg                   prod_mid_next;
  reg [         AW-1:0] prod_a_mid_next;
  reg [         AW-1:0] prod_d_mid_next;
  reg                   prod_plain_next;
  reg [    SHAPE_W-1:0] shape_reg;
  localparam Q_SHAPE_W = 3 + 4 * AW + 3 + `OZP_LEN_W + 4 + 4 * AW;
  reg  [           2:0] q_kind_next;
  reg  [        AW-1:0] q_prod_a0_next;
  reg  [        AW-1:0] q_prod_b0_next;
  reg  [        AW-1:0] q_prod_d0_next;
  reg  [        AW-1:0] q_prod_a1_next;
  reg                   q_prod_two_next;
  reg                   q_prod_mid_next;
  reg                   q_n_domain_next;  // second engine on N for the verification set-up
  reg                   q_b_one_next;
  reg  [ Q_SHAPE_W-1:0] q_shape_reg;
  wire                  horner_chain;
  wire                  p_goes;
  reg  [           1:0] go_reg;
  wire [           1:0] go_next;

  // Horner operands of the current reduction
  wire                  bank;
  wire [`OZP_LEN_W-1:0] hlen;
  wire [        AW-1:0] h_mod;
  wire [        AW-1:0] h_np;
  wire [        AW-1:0] h_rsq;
  wire [        AW-1:0] h_src;
  wire [        AW-1:0] h_final;
  wire [           6:0] h_chunks;
  wire                  chain_step;
  wire                  alu_step;
  wire                  skip;

  // The R^2 steps run for one half at a time, and the Horner chains of both
  // halves run together with p on the first engine and q on the second.
  assign bank = (half_reg & ~garner_reg & ((step_reg == C_RDBL) | (step_reg == C_RSQ) |
      (step_reg == C_RFIN))) | (step_reg == C_HADD_Q);
  assign hlen = bank ? len_q : len_p;
  assign h_mod = bank ? Q_MOD : P_MOD;
  assign h_np = bank ? Q_NP : P_NP;
  assign h_rsq = {bank, `OZP_RG_RSQ};
  assign h_src = garner_reg ? MQ_VAL : C_VAL;
  assign h_final = garner_reg ? {1'b0, W_ACC} : {bank, 4'd0, hlen};
  assign h_chunks = garner_reg ? chunks_g : chunks_p;
  assign horner_chain = (step_reg == C_HTOP) | (step_reg == C_HSTEP);
  assign p_goes = ~((step_reg == C_HSTEP) & ~run_p_reg);

  assign chain_step = (step_reg == C_RSQ) | (step_reg == C_HTOP) | (step_reg == C_HSTEP) |
      (step_reg == C_EXP) | (step_reg == C_MUL_H) | (step_reg == C_MUL_HQ) |
      (step_reg == C_VERIFY);
  assign alu_step = ~chain_step & (step_reg != C_IDLE) & (step_reg != C_HINIT) &
      (step_reg != C_END) & ~skip;

  // R^2 steps whose value was supplied are skipped
  assign skip = (((step_reg == C_RDBL) | (step_reg == C_RSQ) | (step_reg == C_RFIN)) &
                 (half_reg ? r2q : r2p)) | ((step_reg == C_RDBL_N) & r2n);

  // SIDE OPERATIONS
  // An operation whose result only a later step reads runs while a chain of
  // this context owns the array. A step that reads it holds in its issue
  // phase until it is back, and the side operation may then run in that step.
  assign np_n_ready = ~np_n_wait_reg & ~(side_busy_reg & (side_step_reg == C_NP_N));
  assign fin_p_ready = ~fin_p_wait_reg & ~(side_busy_reg & (side_step_reg == C_FIN_P));
  assign fin_c_ready = ~fin_c_wait_reg & ~(side_busy_reg & (side_step_reg == C_FIN_C));
  assign hold = (phase_reg == PH_ISSUE) & ~skip & (
      ((step_reg == C_VERIFY) & (~np_n_ready | ~setup_ready)) |
      ((step_reg == C_SUB) & ~fin_p_ready) | ((step_reg == C_CMP) & ~fin_c_ready));
  assign side_room = ((chain_step & ~skip) | hold) & ~side_busy_reg;
  // The operands are chosen without stop, which gates only the request, so
  // that the fault manager's stop stays off the ALU operand outputs.
  assign side_pick = (np_n_wait_reg | fin_p_wait_reg | fin_c_wait_reg) & side_room;
  assign side_req = side_pick & ~stop;

  always @(*) begin
    if (np_n_wait_reg) begin
      side_step = C_NP_N;
    end else if (fin_p_wait_reg) begin
      side_step = C_FIN_P;
    end else begin
      side_step = C_FIN_C;
    end
    alu_sel = side_pick ? side_step : step_reg;
  end

  // VERIFICATION SET-UP
  // It starts when both exponent chains have ended and the second engine is
  // free, with R^2 of N at hand, and needs n' of N from the side operations.
  // Its FINSUB runs under the verification chain, because only CMP reads it.
  assign garner_start = (step_reg == C_RDBL_N) & (skip | ((phase_reg == PH_WAIT) & alu_rsp));
  assign setup_start = r2n ? (step_reg == C_FIN_Q) : garner_start;
  assign setup_go = (((setup_reg == V_RSQ) & ~r2n) | (setup_reg == V_PROD)) & np_n_ready & ~stop;
  assign setup_ready = (setup_reg == V_DONE);
  assign main_idle = ~eng_busy[0] & ~go_reg[0] &
      ((setup_reg != V_IDLE) | (~eng_busy[1] & ~go_reg[1]));

  assign main_alu_req = alu_step & (phase_reg == PH_ISSUE) & ~hold & ~side_busy_reg & ~stop;
  assign alu_req = main_alu_req | side_req;
  assign go_next = ({(step_reg == C_EXP) | (horner_chain & run_q_reg), chain_step & p_goes} &
      {2{(phase_reg == PH_ISSUE) & ~stop & ~skip & ~hold}}) | {setup_go, 1'b0};
  assign eng_go = go_reg & {2{~stop}};
  assign done = done_reg;
  assign verified = equal_reg;
  assign q_x_bits = {len_q - 1'b1, 6'd0};
  assign q_top_index = top_index_q;
  assign q_top_pos = top_pos_q;

  // ALU OPERATIONS
  always @(*) begin
    alu_op  = `OZP_ALU_FINSUB;
    alu_len = len_p;
    alu_arg = {`OZP_ALU_ARG_W{1'b0}};
    alu_x   = P_MOD;
    alu_y   = P_MOD;
    alu_m   = P_MOD;
    alu_dst = P_NP;
    case (alu_sel)
      C_NP_N: begin
        alu_op  = `OZP_ALU_NPRIME;
        alu_len = len_n;
        alu_m   = N_MOD;
        alu_dst = N_NP;
      end
      C_RDBL: begin
        alu_op  = `OZP_ALU_RDBL;
        alu_len = hlen;
        alu_arg = 8'd128 + {1'b0, half_reg ? odd_q : odd_p};
        alu_m   = h_mod;
        alu_dst = {bank, W_SEED};
      end
      C_RFIN: begin
        alu_len = hlen;
        alu_x   = {bank, W_RAW};
        alu_m   = h_mod;
        alu_dst = h_rsq;
      end
      C_HADD, C_HADD_Q: begin
        alu_op  = `OZP_ALU_RADD;
        alu_len = hlen;
        alu_x   = {bank, W_X};
        alu_y   = {bank, W_Y};
        alu_m   = h_mod;
        alu_dst = (bank ? (left_q_reg == 7'd1) : (left_reg == 7'd1)) ? h_final : {bank, W_ACC};
      end
      C_FIN_P: begin
        alu_x   = {1'b0, W_CONV};
        alu_dst = MPR_VAL;
      end
      C_FIN_Q: begin
        alu_len = len_q;
        alu_x   = {1'b1, W_CONV};
        alu_m   = Q_MOD;
        alu_dst = MQ_VAL;
      end
      C_FIN_G: begin
        alu_x   = H_RAW;
        alu_dst = MQR_VAL;
      end
      C_FIN_C: begin
        alu_len = len_n;
        alu_x   = CR_RAW;
        alu_m   = N_MOD;
        alu_dst = CR_VAL;
      end
      C_SUB: begin
        alu_op  = `OZP_ALU_MODSUB;
        alu_x   = MPR_VAL;
        alu_y   = MQR_VAL;
        alu_dst = H_VAL;
      end
      C_ADD_M: begin
        alu_op  = `OZP_ALU_MODADD;
        alu_len = len_n;
        alu_x   = MQ_VAL;
        alu_y   = HQ_VAL;
        alu_m   = N_MOD;
        alu_dst = M_VAL;
      end
      C_RDBL_N: begin
        alu_op  = `OZP_ALU_RDBL;
        alu_len = len_n;
        alu_arg = 8'd128 + {1'b0, odd_n};
        alu_m   = N_MOD;
        alu_dst = N_SEED;
      end
      C_FIN_V: begin
        alu_len = len_n;
        alu_x   = V_RAW;
        alu_m   = N_MOD;
        alu_dst = V_VAL;
      end
      C_CMP: begin
        // With one window of e the chain converts and is compared with c.
        alu_op  = `OZP_ALU_CMP;
        alu_len = len_n;
        alu_x   = V_VAL;
        alu_m   = (top_index_e == {POS_W{1'b0}}) ? C_VAL : CR_VAL;
      end
      default: begin
        alu_op = `OZP_ALU_FINSUB;
      end
    endcase
  end

  // CHAIN SHAPE OF THE FIRST ENGINE
  always @(*) begin
    kind_next         = K_PROD;
    r2n_chain_next    = 1'b1;
    chain_window_next = window;
    len_next          = hlen;
    squares_next      = half_reg ? squares_q : squares_p;
    x_bits_next       = {len_p - 1'b1, 6'd0};
    top_index_next    = top_index_p;
    top_pos_next      = top_pos_p;
    mod_addr_next     = h_mod;
    np_addr_next      = h_np;
    seed_addr_next    = {bank, W_SEED};
    rsq_addr_next     = h_rsq;
    base_addr_next    = M_VAL;
    conv_addr_next    = {1'b0, W_CONV};
    conv_base_next    = 1'b1;
    table_bank_next   = 1'b0;
    exp_addr_next     = P_EXP;
    prod_a0_next      = {h_src[AW-1], h_src[BW-1:0] + offset_reg};
    prod_b0_next      = h_rsq;
    prod_d0_next      = (h_chunks == 7'd1) ? h_final : {bank, W_ACC};
    prod_a1_next      = {h_src[AW-1], h_src[BW-1:0] + offset_reg};
    prod_b1_next      = h_rsq;
    prod_d1_next      = {bank, W_Y};
    prod_two_next     = 1'b0;
    prod_plain_next   = 1'b0;
    prod_mid_next     = 1'b0;
    prod_a_mid_next   = h_rsq;
    prod_d_mid_next   = {bank, W_X};
    case (step_reg)
      C_RSQ: begin
        kind_next     = K_RSQ;
        rsq_addr_next = {bank, W_RAW};
      end
      C_HTOP: begin
        // With a second chunk the chain goes on with the first Horner step,
        // M(R^2, PREV) into X and M(c_j, R^2) into Y. A Garner reduction of
        // one chunk goes on with M(qinv, PREV) = qinv m_q mod p instead.
        if (h_chunks != 7'd1) begin
          prod_mid_next = 1'b1;
          prod_two_next = 1'b1;
          prod_a1_next  = {h_src[AW-1], h_src[BW-1:0] + offset_reg - {4'd0, hlen}};
        end else if (garner_reg) begin
          prod_mid_next   = 1'b1;
          prod_a_mid_next = QINV;
          prod_d_mid_next = H_RAW;
        end
      end
      C_HSTEP: begin
        prod_a0_next  = h_rsq;
        prod_b0_next  = {bank, W_ACC};
        prod_d0_next  = {bank, W_X};
        prod_two_next = 1'b1;
      end
      C_EXP: begin
        kind_next       = K_HALF;
        len_next        = len_p;
        mod_addr_next   = P_MOD;
        np_addr_next    = P_NP;
        rsq_addr_next   = {1'b0, `OZP_RG_RSQ};
        base_addr_next  = QINV;
        table_bank_next = 1'b0;
      end
      C_MUL_H: begin
        prod_a0_next = QINV;
        prod_b0_next = {1'b0, W_ACC};
        prod_d0_next = H_RAW;
      end
      C_MUL_HQ: begin
        // the plain product covers h and q at the longer half length
        len_next        = (len_p > len_q) ? len_p : len_q;
        mod_addr_next   = Q_MOD;
        np_addr_next    = Q_NP;
        prod_a0_next    = H_VAL;
        prod_b0_next    = Q_MOD;
        prod_d0_next    = HQ_VAL;
        prod_plain_next = 1'b1;
      end
      C_VERIFY: begin
        kind_next         = K_VERIFY;
        r2n_chain_next    = 1'b1;
        chain_window_next = 3'd2;
        len_next          = len_n;
        squares_next      = squares_n;
        x_bits_next       = e_bits;
        top_index_next    = top_index_e;
        top_pos_next      = top_pos_e;
        mod_addr_next     = N_MOD;
        np_addr_next      = N_NP;
        seed_addr_next    = N_SEED;
        rsq_addr_next     = N_RSQ;
        conv_addr_next    = V_RAW;
        conv_base_next    = 1'b0;
        exp_addr_next     = E_EXP;
      end
      default: begin
        kind_next = K_PROD;
      end
    endcase
  end

  // CHAIN SHAPE OF THE SECOND ENGINE
  // The q Horner chains read c from bank 0 and keep X, Y and acc in bank 1.
  always @(*) begin
    q_kind_next     = horner_chain ? K_PROD : K_HALF;
    q_prod_a0_next  = {C_VAL[AW-1], C_VAL[BW-1:0] + offset_q_reg};
    q_prod_b0_next  = {1'b1, `OZP_RG_RSQ};
    q_prod_d0_next  = (chunks_q == 7'd1) ? {1'b1, 4'd0, len_q} : {1'b1, W_ACC};
    q_prod_a1_next  = {C_VAL[AW-1], C_VAL[BW-1:0] + offset_q_reg - {4'd0, len_q}};
    q_prod_two_next = (chunks_q != 7'd1);
    q_prod_mid_next = (chunks_q != 7'd1);
    q_n_domain_next = 1'b0;
    q_b_one_next    = 1'b0;
    if (setup_reg != V_IDLE) begin
      // R^2 squarings, then M(R^2, 1) into T0 and M(c, R^2) into c R
      q_kind_next     = ((setup_reg == V_RSQ) | (setup_reg == V_RSQ_WAIT)) ? K_RSQ : K_PROD;
      q_prod_a0_next  = N_RSQ;
      q_prod_b0_next  = N_RSQ;
      q_prod_d0_next  = V_T0;
      q_prod_a1_next  = C_VAL;
      q_prod_two_next = 1'b1;
      q_prod_mid_next = 1'b0;
      q_n_domain_next = 1'b1;
      q_b_one_next    = 1'b1;
    end else if (step_reg == C_HSTEP) begin
      q_prod_a0_next  = {1'b1, `OZP_RG_RSQ};
      q_prod_b0_next  = {1'b1, W_ACC};
      q_prod_d0_next  = {1'b1, W_X};
      q_prod_a1_next  = {C_VAL[AW-1], C_VAL[BW-1:0] + offset_q_reg};
      q_prod_two_next = 1'b1;
      q_prod_mid_next = 1'b0;
    end
  end

  assign {q_kind, q_prod_a0, q_prod_b0, q_prod_d0, q_prod_a1, q_prod_two, q_prod_mid, q_b_one, q_len,
          q_squares, q_mod_addr, q_np_addr, q_seed_addr, q_rsq_addr} = q_shape_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      q_shape_reg <= {Q_SHAPE_W{1'b0}};
    end else begin
      q_shape_reg <= {
        q_kind_next,
        q_prod_a0_next,
        q_prod_b0_next,
        q_prod_d0_next,
        q_prod_a1_next,
        q_prod_two_next,
        q_prod_mid_next,
        q_b_one_next,
        q_n_domain_next ? len_n : len_q,
        q_n_domain_next ? squares_n : squares_q,
        q_n_domain_next ? N_MOD : Q_MOD,
        q_n_domain_next ? N_NP : Q_NP,
        q_n_domain_next ? N_SEED : N_RSQ,
        q_n_domain_next ? N_RSQ : Q_RSQ
      };
    end
  end

  // SHAPE AND GO REGISTERS
  // The engines see the shape and the go one cycle after the step asks, so
  // the step decode and the Horner offset add stay out of the command path.
  assign {kind, r2n_chain, chain_window, len, squares, x_bits, top_index, top_pos, mod_addr,
          np_addr, seed_addr, rsq_addr, base_addr, conv_addr, conv_base, table_bank, exp_addr,
          prod_a0, prod_b0, prod_d0, prod_a1, prod_b1, prod_d1, prod_two, prod_plain, prod_mid,
          prod_a_mid, prod_d_mid} = shape_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      shape_reg <= {SHAPE_W{1'b0}};
      go_reg    <= 2'b00;
    end else begin
      shape_reg <= {
        kind_next,
        r2n_chain_next,
        chain_window_next,
        len_next,
        squares_next,
        x_bits_next,
        top_index_next,
        top_pos_next,
        mod_addr_next,
        np_addr_next,
        seed_addr_next,
        rsq_addr_next,
        base_addr_next,
        conv_addr_next,
        conv_base_next,
        table_bank_next,
        exp_addr_next,
        prod_a0_next,
        prod_b0_next,
        prod_d0_next,
        prod_a1_next,
        prod_b1_next,
        prod_d1_next,
        prod_two_next,
        prod_plain_next,
        prod_mid_next,
        prod_a_mid_next,
        prod_d_mid_next
      };
      go_reg <= stop ? 2'b00 : go_next;
    end
  end

  // SIDE OPERATION STATE
  always @(posedge clk) begin
    if (!rst_n) begin
      np_n_wait_reg  <= 1'b0;
      fin_p_wait_reg <= 1'b0;
      fin_c_wait_reg <= 1'b0;
      side_busy_reg  <= 1'b0;
      side_step_reg  <= C_NP_N;
    end else if (stop) begin
      np_n_wait_reg  <= 1'b0;
      fin_p_wait_reg <= 1'b0;
      fin_c_wait_reg <= 1'b0;
      side_busy_reg  <= 1'b0;
    end else begin
      if ((step_reg == C_IDLE) && go) begin
        np_n_wait_reg <= 1'b1;
      end else if (side_req && alu_taken) begin
        side_busy_reg <= 1'b1;
        side_step_reg <= side_step;
        case (side_step)
          C_NP_N:  np_n_wait_reg <= 1'b0;
          C_FIN_P: fin_p_wait_reg <= 1'b0;
          default: fin_c_wait_reg <= 1'b0;
        endcase
      end else if (side_busy_reg && alu_rsp) begin
        side_busy_reg <= 1'b0;
      end

      // m_p R is in the store once both exponent chains have ended
      if ((step_reg == C_EXP) && (phase_reg == PH_WAIT) && (eng_busy == 2'b00) &&
          (go_reg == 2'b00) && !side_busy_reg) begin
        fin_p_wait_reg <= 1'b1;
      end
      if ((setup_reg == V_PROD_WAIT) && !eng_busy[1] && !go_reg[1]) begin
        fin_c_wait_reg <= 1'b1;
      end
    end
  end

  // VERIFICATION SET-UP STATE
  always @(posedge clk) begin
    if (!rst_n) begin
      setup_reg <= V_IDLE;
    end else if (stop || ((step_reg == C_IDLE) && go)) begin
      setup_reg <= V_IDLE;
    end else begin
      case (setup_reg)
        V_IDLE: begin
          if (setup_start) begin
            setup_reg <= r2n ? V_PROD : V_RSQ;
          end
        end
        V_RSQ: begin
          if (setup_go) begin
            setup_reg <= V_RSQ_WAIT;
          end
        end
        V_RSQ_WAIT: begin
          if (!eng_busy[1] && !go_reg[1]) begin
            setup_reg <= V_PROD;
          end
        end
        V_PROD: begin
          if (setup_go) begin
            setup_reg <= V_PROD_WAIT;
          end
        end
        V_PROD_WAIT: begin
          if (!eng_busy[1] && !go_reg[1]) begin
            setup_reg <= V_DONE;
          end
        end
        default: begin
          setup_reg <= setup_reg;
        end
      endcase
    end
  end

  // PROGRAM
  always @(posedge clk) begin
    if (!rst_n) begin
      step_reg <= C_IDLE;
      phase_reg <= PH_ISSUE;
      half_reg <= 1'b0;
      garner_reg <= 1'b0;
      offset_reg <= {BW{1'b0}};
      left_reg <= 7'd0;
      offset_q_reg <= {BW{1'b0}};
      left_q_reg <= 7'd0;
      run_p_reg <= 1'b0;
      run_q_reg <= 1'b0;
      add_q_reg <= 1'b0;
      equal_reg <= 1'b0;
      done_reg <= 1'b0;
    end else if (stop) begin
      step_reg  <= C_IDLE;
      phase_reg <= PH_ISSUE;
      done_reg  <= 1'b0;
    end else begin
      done_reg <= 1'b0;
      if (step_reg == C_IDLE) begin
        if (go) begin
          step_reg   <= C_RDBL;
          phase_reg  <= PH_ISSUE;
          half_reg   <= 1'b0;
          garner_reg <= 1'b0;
          equal_reg  <= 1'b0;
        end
      end else if (step_reg == C_HINIT) begin
        // offsets of the top chunks, (chunks - 1) L
        if ((left_reg == h_chunks) && (!run_q_reg || (left_q_reg == chunks_q))) begin
          step_reg <= C_HTOP;
        end
        if (left_reg != h_chunks) begin
          offset_reg <= offset_reg + {4'd0, hlen};
          left_reg   <= left_reg + 1'b1;
        end
        if (run_q_reg && (left_q_reg != chunks_q)) begin
          offset_q_reg <= offset_q_reg + {4'd0, len_q};
          left_q_reg   <= left_q_reg + 1'b1;
        end
      end else if (step_reg == C_END) begin
        done_reg <= 1'b1;
        step_reg <= C_IDLE;
      end else if (skip) begin
        step_reg <= step_reg + 1'b1;
      end else if (phase_reg == PH_ISSUE) begin
        if ((main_alu_req && alu_taken) || (chain_step && !hold)) begin
          phase_reg <= PH_WAIT;
        end
      end else if ((alu_step && alu_rsp) || (chain_step && main_idle && !side_busy_reg)) begin
        phase_reg <= PH_ISSUE;
        step_reg  <= step_reg + 1'b1;
        case (step_reg)
          C_EXP: begin
            step_reg <= C_FIN_Q;
          end
          C_FIN_Q: begin
            step_reg <= C_RDBL_N;
          end
          C_ADD_M: begin
            step_reg <= C_VERIFY;
          end
          C_RFIN: begin
            half_reg <= 1'b1;
            if (half_reg) begin
              step_reg <= C_HINIT;
            end else begin
              step_reg <= C_RDBL;
            end
          end
          C_HTOP: begin
            // a half with one chunk has written its result, the others add
            if (left_reg == 7'd1) begin
              run_p_reg <= 1'b0;
            end else begin
              offset_reg <= offset_reg - {4'd0, hlen};
              left_reg   <= left_reg - 1'b1;
            end
            if (run_q_reg && (left_q_reg == 7'd1)) begin
              run_q_reg <= 1'b0;
            end else if (run_q_reg) begin
              offset_q_reg <= offset_q_reg - {4'd0, len_q};
              left_q_reg   <= left_q_reg - 1'b1;
              add_q_reg    <= 1'b1;
            end
            if (left_reg != 7'd1) begin
              step_reg <= C_HADD;
            end else if (run_q_reg && (left_q_reg != 7'd1)) begin
              step_reg <= C_HADD_Q;
            end else begin
              step_reg <= garner_reg ? C_FIN_G : C_EXP;
            end
          end
          C_HSTEP: begin
            add_q_reg <= run_q_reg;
            step_reg  <= run_p_reg ? C_HADD : C_HADD_Q;
          end
          C_HADD: begin
            if (left_reg == 7'd1) begin
              run_p_reg <= 1'b0;
            end else begin
              offset_reg <= offset_reg - {4'd0, hlen};
              left_reg   <= left_reg - 1'b1;
            end
            if (add_q_reg) begin
              step_reg <= C_HADD_Q;
            end else if (left_reg != 7'd1) begin
              step_reg <= C_HSTEP;
            end else begin
              step_reg <= garner_reg ? C_MUL_H : C_EXP;
            end
          end
          C_MUL_H: begin
            step_reg <= C_FIN_G;
          end
          C_SUB: begin
            step_reg <= C_MUL_HQ;
          end
          C_HADD_Q: begin
            add_q_reg <= 1'b0;
            if (left_q_reg == 7'd1) begin
              run_q_reg <= 1'b0;
            end else begin
              offset_q_reg <= offset_q_reg - {4'd0, len_q};
              left_q_reg   <= left_q_reg - 1'b1;
            end
            if (run_p_reg || (left_q_reg != 7'd1)) begin
              step_reg <= C_HSTEP;
            end else begin
              step_reg <= C_EXP;
            end
          end
          C_RDBL_N: begin
            step_reg <= C_HINIT;
          end
          C_CMP: begin
            equal_reg <= alu_rsp_flags[`OZP_AF_EQ];
          end
          default: begin
            step_reg <= step_reg + 1'b1;
          end
        endcase
      end

      // Garner's Horner steps start after RDBL of N, run or skipped
      if (garner_start) begin
        garner_reg <= 1'b1;
        offset_reg <= {BW{1'b0}};
        left_reg   <= 7'd1;
        run_p_reg  <= 1'b1;
        run_q_reg  <= 1'b0;
        add_q_reg  <= 1'b0;
        step_reg   <= C_HINIT;
      end

      // after the R^2 steps of q, both Horner reductions start from chunk 0
      if (skip && (step_reg == C_RFIN)) begin
        half_reg <= 1'b1;
        step_reg <= half_reg ? C_HINIT : C_RDBL;
      end
      if ((step_reg == C_RFIN) && half_reg && (skip || ((phase_reg == PH_WAIT) && alu_rsp))) begin
        offset_reg   <= {BW{1'b0}};
        left_reg     <= 7'd1;
        offset_q_reg <= {BW{1'b0}};
        left_q_reg   <= 7'd1;
        run_p_reg    <= 1'b1;
        run_q_reg    <= 1'b1;
        add_q_reg    <= 1'b0;
      end
    end
  end

endmodule
