// Port-only copies of the job context's stateful submodules for the context
// mutant proofs. Each packs its inputs into ins and drives its outputs from outs,
// which is left undriven and so becomes a free input. The miter assumes outs
// equal in both copies while it asserts ins equal.
`include "ozp_defs.vh"

module ozp_exp_bound #(
    parameter BOUND_W = 32,
    parameter POS_W   = 12
) (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire                   start,
    input  wire                   run,
    input  wire                   modexp,
    input  wire                   multi,
    input  wire                   fold,
    input  wire                   crt,
    input  wire                   r2n,
    input  wire                   r2p,
    input  wire                   r2q,
    input  wire [ `OZP_WIN_W-1:0] window,
    input  wire [`OZP_BITS_W-1:0] x_bits,
    input  wire [`OZP_BITS_W-1:0] e_bits,
    input  wire [`OZP_BITS_W-1:0] y_bits,
    input  wire [ `OZP_LEN_W-1:0] words,
    input  wire [ `OZP_LEN_W-1:0] p_words,
    input  wire [ `OZP_LEN_W-1:0] q_words,
    input  wire [            3:0] squares_n,
    input  wire [            3:0] squares_p,
    input  wire [            3:0] squares_q,
    input  wire [ `OZP_LEN_W-1:0] odd_n,
    input  wire [ `OZP_LEN_W-1:0] odd_p,
    input  wire [ `OZP_LEN_W-1:0] odd_q,
    output wire                   done,
    output wire [    BOUND_W-1:0] bound,
    output wire [      POS_W-1:0] top_index,
    output wire [      POS_W-1:0] top_pos,
    output wire [      POS_W-1:0] top_index_q,
    output wire [      POS_W-1:0] top_pos_q,
    output wire [      POS_W-1:0] top_index_e,
    output wire [      POS_W-1:0] top_pos_e,
    output wire [            6:0] chunks_p,
    output wire [            6:0] chunks_q,
    output wire [            6:0] chunks_g
);

`define STUB_INS \
    start, run, modexp, multi, fold, crt, \
    r2n, r2p, r2q, window, x_bits, e_bits, \
    y_bits, words, p_words, q_words, squares_n, squares_p, \
    squares_q, odd_n, odd_p, odd_q
`define STUB_OUTS \
    done, bound, top_index, top_pos, top_index_q, top_pos_q, \
    top_index_e, top_pos_e, chunks_p, chunks_q, chunks_g

  wire [$bits({`STUB_INS})-1:0] ins;
  wire [$bits({`STUB_OUTS})-1:0] outs;

  assign ins = {`STUB_INS};
  assign {`STUB_OUTS} = outs;

`undef STUB_INS
`undef STUB_OUTS

endmodule

module ozp_exp_crt #(
    parameter POS_W = 12
) (
    input wire clk,
    input wire rst_n,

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

    output wire                      alu_req,
    output wire  [ `OZP_ALU_OP_W-1:0] alu_op,
    output wire  [    `OZP_LEN_W-1:0] alu_len,
    output wire  [`OZP_ALU_ARG_W-1:0] alu_arg,
    output wire  [  `OZP_BANK_AW:0]   alu_x,
    output wire  [  `OZP_BANK_AW:0]   alu_y,
    output wire  [  `OZP_BANK_AW:0]   alu_m,
    output wire  [  `OZP_BANK_AW:0]   alu_dst,
    input  wire                      alu_taken,
    input  wire                      alu_rsp,
    input  wire [     `OZP_AF_W-1:0] alu_rsp_flags,

    output wire [            1:0] eng_go,
    input  wire [            1:0] eng_busy,
    output wire  [            2:0] kind,
    output wire                    r2n_chain,
    output wire  [ `OZP_WIN_W-1:0] chain_window,
    output wire  [ `OZP_LEN_W-1:0] len,
    output wire  [            3:0] squares,
    output wire  [`OZP_BITS_W-1:0] x_bits,
    output wire  [      POS_W-1:0] top_index,
    output wire  [      POS_W-1:0] top_pos,
    output wire  [ `OZP_BANK_AW:0] mod_addr,
    output wire  [ `OZP_BANK_AW:0] np_addr,
    output wire  [ `OZP_BANK_AW:0] seed_addr,
    output wire  [ `OZP_BANK_AW:0] rsq_addr,
    output wire  [ `OZP_BANK_AW:0] base_addr,
    output wire  [ `OZP_BANK_AW:0] conv_addr,
    output wire                    conv_keep,
    output wire                    table_bank,
    output wire  [ `OZP_BANK_AW:0] exp_addr,
    output wire  [ `OZP_BANK_AW:0] prod_a0,
    output wire  [ `OZP_BANK_AW:0] prod_b0,
    output wire  [ `OZP_BANK_AW:0] prod_d0,
    output wire  [ `OZP_BANK_AW:0] prod_a1,
    output wire  [ `OZP_BANK_AW:0] prod_b1,
    output wire  [ `OZP_BANK_AW:0] prod_d1,
    output wire                    prod_two,
    output wire                    prod_plain,
    output wire [`OZP_BITS_W-1:0] q_x_bits,
    output wire [      POS_W-1:0] q_top_index,
    output wire [      POS_W-1:0] q_top_pos
);

`define STUB_INS \
    go, stop, r2n, r2p, r2q, window, \
    len_n, len_p, len_q, squares_n, squares_p, squares_q, \
    odd_n, odd_p, odd_q, chunks_p, chunks_q, chunks_g, \
    e_bits, top_index_p, top_pos_p, top_index_q, top_pos_q, top_index_e, \
    top_pos_e, alu_taken, alu_rsp, alu_rsp_flags, eng_busy
`define STUB_OUTS \
    done, verified, alu_req, alu_op, alu_len, alu_arg, \
    alu_x, alu_y, alu_m, alu_dst, eng_go, kind, \
    r2n_chain, chain_window, len, squares, x_bits, top_index, \
    top_pos, mod_addr, np_addr, seed_addr, rsq_addr, base_addr, \
    conv_addr, conv_keep, table_bank, exp_addr, prod_a0, prod_b0, \
    prod_d0, prod_a1, prod_b1, prod_d1, prod_two, prod_plain, \
    q_x_bits, q_top_index, q_top_pos

  wire [$bits({`STUB_INS})-1:0] ins;
  wire [$bits({`STUB_OUTS})-1:0] outs;

  assign ins = {`STUB_INS};
  assign {`STUB_OUTS} = outs;

`undef STUB_INS
`undef STUB_OUTS

endmodule

module ozp_exp_fold #(
    parameter POS_W = 12
) (
    input wire clk,
    input wire rst_n,

    input  wire                  go,
    input  wire                  stop,
    output wire                  done,
    input  wire                  modmul,
    input  wire                  multi,
    input  wire [`OZP_WIN_W-1:0] window,
    input  wire [`OZP_LEN_W-1:0] len,
    input  wire                  table_bank,
    input  wire                  table_split,
    input  wire [     POS_W-1:0] top_index,
    input  wire [     POS_W-1:0] top_pos,

    output wire                      alu_req,
    output wire [ `OZP_ALU_OP_W-1:0] alu_op,
    output wire [    `OZP_LEN_W-1:0] alu_len,
    output wire [`OZP_ALU_ARG_W-1:0] alu_arg,
    output wire [    `OZP_BANK_AW:0] alu_x,
    output wire [    `OZP_BANK_AW:0] alu_y,
    output wire [    `OZP_BANK_AW:0] alu_m,
    output wire  [    `OZP_BANK_AW:0] alu_dst,
    input  wire                      alu_taken,
    input  wire                      alu_rsp,

    output wire                  eng_go,
    input  wire                  eng_busy,
    output wire [           2:0] kind,
    output wire [     POS_W-1:0] win_index,
    output wire [     POS_W-1:0] win_pos,
    output wire  [`OZP_BANK_AW:0] prod_a0,
    output wire  [`OZP_BANK_AW:0] prod_b0,
    output wire [`OZP_BANK_AW:0] prod_d0,
    output wire                   prod_a_one,
    output wire                   prod_b_one
);

`define STUB_INS \
    go, stop, modmul, multi, window, len, \
    table_bank, table_split, top_index, top_pos, alu_taken, alu_rsp, \
    eng_busy
`define STUB_OUTS \
    done, alu_req, alu_op, alu_len, alu_arg, alu_x, \
    alu_y, alu_m, alu_dst, eng_go, kind, win_index, \
    win_pos, prod_a0, prod_b0, prod_d0, prod_a_one, prod_b_one

  wire [$bits({`STUB_INS})-1:0] ins;
  wire [$bits({`STUB_OUTS})-1:0] outs;

  assign ins = {`STUB_INS};
  assign {`STUB_OUTS} = outs;

`undef STUB_INS
`undef STUB_OUTS

endmodule

module ozp_exp_engine #(
    parameter [`OZP_CTX_W-1:0] CTX = 2'd0,
    parameter POS_W = 12
) (
    input wire clk,
    input wire rst_n,

    input  wire go,
    input  wire stop,
    output wire busy,
    output wire slot_wait,
    output wire drained,

    input wire [            2:0] kind,
    input wire                   r2n,
    input wire [ `OZP_WIN_W-1:0] window,
    input wire [ `OZP_LEN_W-1:0] len,
    input wire [            3:0] squares,
    input wire [`OZP_BITS_W-1:0] x_bits,
    input wire [`OZP_BITS_W-1:0] y_bits,
    input wire [      POS_W-1:0] top_index,
    input wire [      POS_W-1:0] top_pos,
    input wire [ `OZP_BANK_AW:0] mod_addr,
    input wire [ `OZP_BANK_AW:0] np_addr,
    input wire [ `OZP_BANK_AW:0] seed_addr,
    input wire [ `OZP_BANK_AW:0] rsq_addr,
    input wire [ `OZP_BANK_AW:0] base_addr,
    input wire [ `OZP_BANK_AW:0] base_b_addr,
    input wire [ `OZP_BANK_AW:0] conv_addr,
    input wire                   conv_keep,
    input wire                   table_bank,
    input wire                   table_split,
    input wire [ `OZP_BANK_AW:0] exp_addr,
    input wire [ `OZP_BANK_AW:0] exp_b_addr,
    input wire [ `OZP_BANK_AW:0] prod_a0,
    input wire [ `OZP_BANK_AW:0] prod_b0,
    input wire [ `OZP_BANK_AW:0] prod_d0,
    input wire [ `OZP_BANK_AW:0] prod_a1,
    input wire [ `OZP_BANK_AW:0] prod_b1,
    input wire [ `OZP_BANK_AW:0] prod_d1,
    input wire                   prod_two,
    input wire                   prod_plain,
    input wire                   prod_a_one,
    input wire                   prod_b_one,
    input wire                   joint,

    output wire                     slot_req,
    input  wire                     slot_grant,
    input  wire                     slot_grant_id,
    input  wire [`OZP_NUM_SLOT-1:0] slot_idle,
    output wire                     cmd_req,
    output wire [  `OZP_ACMD_W-1:0] cmd_data,
    input  wire                     cmd_taken,
    input  wire                     chain_done,
    output wire                     flush_req,
    input  wire                     flush_taken,

    output wire                    win_req,
    output wire [       POS_W-1:0] win_pos,
    output wire [ `OZP_BANK_AW:0]  win_base,
    input  wire                    win_taken,
    input  wire                    win_rsp,
    input  wire [`OZP_MAX_WIN-1:0] win_bits
);

`define STUB_INS \
    go, stop, kind, r2n, window, len, \
    squares, x_bits, y_bits, top_index, top_pos, mod_addr, \
    np_addr, seed_addr, rsq_addr, base_addr, base_b_addr, conv_addr, \
    conv_keep, table_bank, table_split, exp_addr, exp_b_addr, prod_a0, \
    prod_b0, prod_d0, prod_a1, prod_b1, prod_d1, prod_two, \
    prod_plain, prod_a_one, prod_b_one, joint, slot_grant, slot_grant_id, \
    slot_idle, cmd_taken, chain_done, flush_taken, win_taken, win_rsp, \
    win_bits
`define STUB_OUTS \
    busy, slot_wait, drained, slot_req, cmd_req, cmd_data, \
    flush_req, win_req, win_pos, win_base

  wire [$bits({`STUB_INS})-1:0] ins;
  wire [$bits({`STUB_OUTS})-1:0] outs;

  assign ins = {`STUB_INS};
  assign {`STUB_OUTS} = outs;

`undef STUB_INS
`undef STUB_OUTS

endmodule
