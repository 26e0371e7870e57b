// Auxiliary ALU, word-serial on operand-store values through one store port.
`include "ozp_defs.vh"

module ozp_aux_alu (
    input  wire                      clk,
    input  wire                      rst_n,
    // operation request
    input  wire                      req_valid,
    output wire                      req_ready,
    input  wire [ `OZP_ALU_OP_W-1:0] req_op,
    input  wire [    `OZP_CTX_W-1:0] req_ctx,
    input  wire [    `OZP_LEN_W-1:0] req_len,
    input  wire [`OZP_ALU_ARG_W-1:0] req_arg,
    input  wire [  `OZP_SADDR_W-1:0] req_x,
    input  wire [  `OZP_SADDR_W-1:0] req_y,
    input  wire [  `OZP_SADDR_W-1:0] req_m,
    input  wire [  `OZP_SADDR_W-1:0] req_dst,
    input  wire [  `OZP_NUM_CTX-1:0] ctx_stop,       // fm_stop of every context
    // response
    output wire                      rsp_valid,
    output wire [    `OZP_CTX_W-1:0] rsp_ctx,
    output wire [     `OZP_AF_W-1:0] rsp_flags,
    output wire                      rsp_det,
    output wire                      rsp_det_range,  // the detection is the FOLD range check
    output wire [    `OZP_RES_W-1:0] rsp_res,        // checked residue of the written result
    // store port
    output wire                      sreq_valid,
    input  wire                      sreq_ready,
    output wire                      sreq_write,
    output wire [  `OZP_SADDR_W-1:0] sreq_addr,
    output wire [   `OZP_WORD_W-1:0] sreq_wdata,
    input  wire                      srsp_valid,
    input  wire [   `OZP_WORD_W-1:0] srsp_data,
    input  wire                      srsp_ded
);

  localparam WW = `OZP_WORD_W;
  localparam LW = `OZP_LEN_W;
  localparam CW = `OZP_CTX_W;
  localparam OW = `OZP_ALU_OP_W;
  localparam AW = `OZP_ALU_ARG_W;
  localparam OPS = `OZP_ALU_FPREP + 1;  // defined operations
  localparam SADDR_W = `OZP_SADDR_W;
  localparam OFFSET_W = SADDR_W - CW;  // {bank, word}
  localparam CNT_W = 8;  // word counts up to 2 len + 2
  localparam KW = 14;  // fold bit position
  localparam RES_W = 16;  // residues mod 2^16 - 1
  localparam DIGIT_W = 18;  // sum of four 16-bit digits
  localparam ACC_W = 26;  // digit sums of 2 x 65 words
  localparam DIGIT_PAD = ACC_W - DIGIT_W;
  localparam CHECK_W = 3;
  localparam [CHECK_W-1:0] CHECK_FOLD = 3'd2;  // last result word accumulated
  localparam [CHECK_W-1:0] CHECK_LAST = 3'd5;
  localparam [LW-1:0] RDBL_SEED_OFFSET = 2;  // seed word is len-2
  localparam [LW-1:0] RDBL_LEN_MIN = 2;
  localparam [LW-1:0] BUF_LEN_MAX = `OZP_MAX_SM;

  // WORKING BUFFER
  // Region A holds the plain result, region B the corrected one. The write
  // pass copies one of them, so the choice costs no time.
  localparam BUF_DEPTH = `OZP_PLAIN_WORDS;
  localparam BUF_AW = 8;
  localparam [BUF_AW-1:0] REGION_B = 8'd65;
  localparam [BUF_AW-1:0] BUF_LAST = BUF_DEPTH - 1;
  localparam [BUF_AW-1:0] BUF_DONE = BUF_DEPTH;

  // OUTPUT QUEUE
  localparam OUT_DEPTH = 4;
  localparam OUT_AW = 2;

  // Eight cycles from the last read handshake until its tuple has left the
  // pipeline (store latency, tuple, two adder stages, second buffer write).
  // FPREP writes c and k in the last two.
  localparam DRAIN_W = 3;
  localparam [DRAIN_W-1:0] DRAIN_LAST = 3'd7;
  localparam [DRAIN_W-1:0] DRAIN_FPREP_C = 3'd6;

  // STATES
  localparam ST_W = 4;
  localparam [ST_W-1:0] ST_IDLE = 4'd0;
  localparam [ST_W-1:0] ST_READ = 4'd1;  // operand pass
  localparam [ST_W-1:0] ST_DRAIN = 4'd2;
  localparam [ST_W-1:0] ST_NEWTON = 4'd3;
  localparam [ST_W-1:0] ST_WRITE = 4'd4;  // buffer to store
  localparam [ST_W-1:0] ST_CHECK = 4'd5;  // residue compare
  localparam [ST_W-1:0] ST_RESP = 4'd6;
  localparam [ST_W-1:0] ST_ZERO = 4'd7;  // buffer and registers wiped
  localparam [ST_W-1:0] ST_FOLD = 4'd8;  // three folds in the buffer

  // No state but IDLE is held this long by a healthy operation, even with
  // every store access waiting its five cycles (CMP of 127 words, 1,524).
  localparam DWELL_W = 12;
  localparam [DWELL_W-1:0] DWELL_LIMIT = {DWELL_W{1'b1}};

  // OPERAND ROLES
  localparam ROLE_W = 2;
  localparam [ROLE_W-1:0] ROLE_X = 2'd0;
  localparam [ROLE_W-1:0] ROLE_Y = 2'd1;
  localparam [ROLE_W-1:0] ROLE_M = 2'd2;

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

  // OPERATION DECODE
  // Used on op_reg and, for the first read of an operation, on req_op.
  function [1:0] op_slots;
    input [OW-1:0] op;
    begin
      case (op)
        `OZP_ALU_CMP, `OZP_ALU_FINSUB:                   op_slots = 2'd1;
        `OZP_ALU_MODADD, `OZP_ALU_MODSUB, `OZP_ALU_RADD: op_slots = 2'd2;
        default:                                         op_slots = 2'd0;
      endcase
    end
  endfunction

  function [ROLE_W-1:0] op_first_role;
    input [OW-1:0] op;
    begin
      case (op)
        `OZP_ALU_NPRIME, `OZP_ALU_RDBL, `OZP_ALU_FPREP: op_first_role = ROLE_M;
        default:                                        op_first_role = ROLE_X;
      endcase
    end
  endfunction

  // FOLD reads X (2 len words) and then c and k from Y
  function [CNT_W-1:0] op_read_words;
    input [OW-1:0] op;
    input [LW-1:0] len;
    begin
      case (op)
        `OZP_ALU_NPRIME: op_read_words = 8'd1;
        `OZP_ALU_FOLD:   op_read_words = {len, 1'b0} + 8'd2;
        default:         op_read_words = {1'b0, len};
      endcase
    end
  endfunction

  // len 1 to 127, at most 65 where the result or its operand goes through the
  // buffer, at least 2 for RDBL, and any for NPRIME
  function op_supported;
    input [OW-1:0] op;
    input [LW-1:0] len;
    begin
      case (op)
        `OZP_ALU_NPRIME: op_supported = 1'b1;
        `OZP_ALU_CHECK, `OZP_ALU_CMP, `OZP_ALU_FPREP: op_supported = (len != {LW{1'b0}});
        `OZP_ALU_RDBL: op_supported = (len >= RDBL_LEN_MIN) && (len <= BUF_LEN_MAX);
        // An undefined opcode answers at once with rsp_det set, so a job that
        // reaches it fails instead of releasing a wrong value.
        default:
        op_supported = (op <= `OZP_ALU_FPREP) && (len != {LW{1'b0}}) && (len <= BUF_LEN_MAX);
      endcase
    end
  endfunction

  // REQUEST
  reg  [    ST_W-1:0] state_reg;
  reg  [      OW-1:0] op_reg;
  reg  [      CW-1:0] ctx_reg;
  reg  [      LW-1:0] len_reg;
  reg  [      AW-1:0] arg_reg;
  reg  [OFFSET_W-1:0] x_reg;
  reg  [OFFSET_W-1:0] y_reg;
  reg  [OFFSET_W-1:0] m_reg;
  reg  [OFFSET_W-1:0] dst_reg;
  reg  [      WW-1:0] top_mask_reg;  // live bits of word len-1 for CHECK

  // op decode
  reg  [     OPS-1:0] op_hot_reg;
  reg  [         1:0] slots;  // store reads per word, minus one
  reg  [  ROLE_W-1:0] role_0;
  reg  [  ROLE_W-1:0] role_1;
  reg  [  ROLE_W-1:0] role_2;
  reg                 writes_result;
  reg                 supported_reg;  // op defined and len in its range
  wire                req_supported;
  wire                op_check;
  wire                op_cmp;
  wire                op_nprime;
  wire                op_rdbl;
  wire                op_finsub;
  wire                op_modadd;
  wire                op_modsub;
  wire                op_copy;
  wire                op_radd;
  wire                op_fprep;
  wire                op_fold;
  wire [   CNT_W-1:0] read_words;
  wire [   CNT_W-1:0] out_words;
  wire [   CNT_W-1:0] fold_x_words;  // 2 len, then c and k

  // read pass
  reg  [         1:0] slot_reg;
  reg  [   CNT_W-1:0] word_reg;
  reg                 word_last_reg;  // word_reg is the last word of the pass
  reg  [         7:0] pass_reg;
  reg  [ DRAIN_W-1:0] drain_reg;
  reg  [  ROLE_W-1:0] slot_role;
  wire                read_valid;
  wire                read_fire;
  wire                read_end;
  wire                slot_last;
  wire                final_pass;
  wire                pass_restart;
  wire [  ROLE_W-1:0] req_role;
  wire [OFFSET_W-1:0] req_base;
  wire [         1:0] next_slot;
  wire [   CNT_W-1:0] next_word;
  wire                next_word_last;
  wire                next_fold_y;
  reg  [  ROLE_W-1:0] next_role;
  reg  [OFFSET_W-1:0] next_base;

  // response tags, aligned with the store latency
  reg                 tag0_valid_reg;
  reg  [  ROLE_W-1:0] tag0_role_reg;
  reg                 tag0_last_reg;
  reg  [   CNT_W-1:0] tag0_word_reg;
  reg                 tag1_valid_reg;
  reg  [  ROLE_W-1:0] tag1_role_reg;
  reg                 tag1_last_reg;
  reg  [   CNT_W-1:0] tag1_word_reg;
  reg  [  ROLE_W-1:0] tag2_role_reg;
  reg                 tag2_last_reg;
  reg  [   CNT_W-1:0] tag2_word_reg;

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

  // stage B and buffer writes
  reg                 sb_valid_reg;
  reg  [   CNT_W-1:0] sb_word_reg;
  reg  [      WW-1:0] sb_a_reg;
  reg  [      WW-1:0] sb_b_reg;
  reg                 sb_two_reg;
  reg                 hold_valid_reg;
  reg  [   CNT_W-1:0] hold_word_reg;
  reg  [      WW-1:0] hold_reg;
  reg                 buf_wr_en;
  reg  [  BUF_AW-1:0] buf_wr_addr;
  reg  [      WW-1:0] buf_wr_data;
  reg                 buf_rd_en;
  reg  [  BUF_AW-1:0] buf_rd_addr;
  wire [      WW-1:0] buf_rd_data;
  reg  [  BUF_AW-1:0] zero_reg;
  reg                 dirty_reg;  // a buffer word may be nonzero
  reg  [  BUF_AW-1:0] dirty_top_reg;  // highest word written since the request
  reg                 dirty_copy_reg;  // second copies of the wipe state
  reg  [  BUF_AW-1:0] dirty_top_copy_reg;
  reg  [  BUF_AW-1:0] zero_copy_reg;
  wire                wipe_dirty;
  wire [  BUF_AW-1:0] wipe_top;
  wire                wipe_slip;
  reg                 buf_wr_en_reg;
  reg  [  BUF_AW-1:0] buf_wr_addr_reg;
  reg  [      WW-1:0] buf_wr_data_reg;

  // Newton iteration
  wire                np_run;
  wire                np_done;
  wire [      WW-1:0] np_result;
  reg                 np_written_reg;
  wire [      WW-1:0] np_mul_a;
  wire [        31:0] np_mul_b;

  // shared multiplier
  wire [      WW-1:0] mul_a;
  wire [        31:0] mul_b;
  wire [        95:0] mul_product;
  wire [      WW-1:0] mul_a_held;

  // FPREP
  wire [      KW-1:0] fp_k;
  wire [      WW-1:0] fp_c;
  wire                fp_foldok;

  // FOLD
  reg  [OFFSET_W-1:0] fold_y_base_reg;  // Y - 2 len
  reg  [        31:0] fold_c_reg;
  reg  [      KW-1:0] fold_k_reg;
  reg                 fold_arg_bad_reg;
  wire                fold_start;
  wire                fold_done;
  wire                fold_rd_en;
  wire [  BUF_AW-1:0] fold_rd_addr;
  wire                fold_wr_en;
  wire [  BUF_AW-1:0] fold_wr_addr;
  wire [      WW-1:0] fold_wr_data;
  wire [      WW-1:0] fold_mul_a;
  wire [        31:0] fold_mul_b;
  wire [   RES_W-1:0] fold_qm_res;
  wire                fold_range_bad;

  // write pass
  reg                 sel_reg;
  reg  [   CNT_W-1:0] wr_issue_reg;
  reg  [   CNT_W-1:0] wr_load_reg;  // words moved to the port register
  reg  [   CNT_W-1:0] wr_done_reg;
  reg                 rd_pending_reg;
  wire                out_unused_ready;  // the read credit keeps the queue from filling
  wire                out_valid;
  wire [      WW-1:0] out_data;
  wire [    OUT_AW:0] out_count;
  wire                write_fire;
  wire                head_free;
  wire                head_bypass;
  wire                head_load;
  wire [    OUT_AW:0] queued;

  // store port register
  reg                 port_valid_reg;
  reg                 port_write_reg;
  reg  [ SADDR_W-1:0] port_addr_reg;
  reg  [      WW-1:0] port_wdata_reg;
  reg                 out_word_valid_reg;
  reg  [      WW-1:0] out_word_reg;
  reg                 out_digits_valid_reg;
  reg  [ DIGIT_W-1:0] out_digits_reg;
  reg  [   ACC_W-1:0] acc_out_reg;
  reg  [ CHECK_W-1:0] check_reg;
  reg  [   RES_W+1:0] fold_in_reg;
  reg  [   RES_W+1:0] fold_m_reg;
  reg  [   RES_W+1:0] fold_out_reg;
  reg  [   RES_W-1:0] expected_reg;
  reg                 det_reg;

  // RDBL pass check
  wire                pass_end;
  reg  [         2:0] pass_step_reg;  // fold, fold, compare
  reg                 pass_q_reg;  // M subtracted in the pass
  reg                 pass_final_reg;
  reg  [   RES_W-1:0] pass_diff_reg;
  reg  [   RES_W-1:0] pass_expected_reg;  // next pass input, or the result after the last
  reg                 pass_det_reg;

  wire [         7:0] addr_unused_ctx;  // replaced by req_ctx
  wire                ded_unused;  // the store reports it to the fault manager as ded_ctx
  wire                accept;
  wire                wipe;
  reg  [    ST_W-1:0] state_next;

  // stuck state
  reg  [    ST_W-1:0] state_last_reg;
  reg  [ DWELL_W-1:0] dwell_reg;
  reg                 owned_reg;  // an accepted operation is not yet answered
  reg                 abort_reg;  // the operation was ended as stuck
  wire                illegal_state;
  wire                owner_stopped;
  wire                ownership_lost;
  wire                stuck;
  wire                abort;

  assign addr_unused_ctx = {
    req_x[`OZP_SADDR_W-1:OFFSET_W],
    req_y[`OZP_SADDR_W-1:OFFSET_W],
    req_m[`OZP_SADDR_W-1:OFFSET_W],
    req_dst[`OZP_SADDR_W-1:OFFSET_W]
  };
  assign ded_unused = srsp_ded;
  assign accept = req_valid && req_ready;
  assign wipe = (state_reg == ST_ZERO);

  // OP DECODE
  // The adders select on these one-hot bits straight from flops.
  assign op_check = op_hot_reg[`OZP_ALU_CHECK];
  assign op_cmp = op_hot_reg[`OZP_ALU_CMP];
  assign op_nprime = op_hot_reg[`OZP_ALU_NPRIME];
  assign op_rdbl = op_hot_reg[`OZP_ALU_RDBL];
  assign op_finsub = op_hot_reg[`OZP_ALU_FINSUB];
  assign op_modadd = op_hot_reg[`OZP_ALU_MODADD];
  assign op_modsub = op_hot_reg[`OZP_ALU_MODSUB];
  assign op_copy = op_hot_reg[`OZP_ALU_COPY];
  assign op_radd = op_hot_reg[`OZP_ALU_RADD];
  assign op_fprep = op_hot_reg[`OZP_ALU_FPREP];
  assign op_fold = op_hot_reg[`OZP_ALU_FOLD];
  assign fold_x_words = {len_reg, 1'b0};

  assign read_words = op_read_words(op_reg, len_reg);
  assign out_words = op_nprime ? 8'd1 : op_fprep ? 8'd2 : {1'b0, len_reg};

  always @(*) begin
    slots         = op_slots(op_reg);
    role_0        = op_first_role(op_reg);
    role_1        = ROLE_M;
    role_2        = ROLE_M;
    writes_result = 1'b1;
    case (op_reg)
      `OZP_ALU_CHECK, `OZP_ALU_CMP: writes_result = 1'b0;
      `OZP_ALU_MODADD, `OZP_ALU_MODSUB, `OZP_ALU_RADD: role_1 = ROLE_Y;
      default: ;
    endcase
    // undefined opcodes
    if (op_reg > `OZP_ALU_FPREP) writes_result = 1'b0;
  end

  // REQUEST CAPTURE
  // The buffer RAM keeps its words through a reset. Reset starts in ST_ZERO
  // with op_reg at COPY, so the whole buffer is wiped before the first request.
  always @(posedge clk) begin
    if (!rst_n) begin
      op_reg       <= `OZP_ALU_COPY;
      ctx_reg      <= {CW{1'b0}};
      len_reg      <= {LW{1'b0}};
      arg_reg      <= {AW{1'b0}};
      x_reg        <= {OFFSET_W{1'b0}};
      y_reg        <= {OFFSET_W{1'b0}};
      m_reg        <= {OFFSET_W{1'b0}};
      dst_reg      <= {OFFSET_W{1'b0}};
      top_mask_reg <= {WW{1'b1}};
    end else if (accept) begin
      op_reg  <= req_op;
      ctx_reg <= req_ctx;
      len_reg <= req_len;
      arg_reg <= req_arg;
      // The context field comes from req_ctx, so an operation never reaches
      // another context's words.
      x_reg   <= req_x[OFFSET_W-1:0];
      y_reg   <= req_y[OFFSET_W-1:0];
      m_reg   <= req_m[OFFSET_W-1:0];
      dst_reg <= req_dst[OFFSET_W-1:0];
      if ((req_arg[5:0] == 6'd0) || (req_arg[AW-1:6] != {(AW - 6) {1'b0}})) begin
        top_mask_reg <= {WW{1'b1}};
      end else begin
        top_mask_reg <= ~({WW{1'b1}} << req_arg[5:0]);
      end
    end
  end

  assign req_supported = op_supported(req_op, req_len);

  always @(posedge clk) begin
    if (!rst_n) begin
      op_hot_reg      <= {{(OPS - 1) {1'b0}}, 1'b1} << `OZP_ALU_COPY;
      supported_reg   <= 1'b0;
      fold_y_base_reg <= {OFFSET_W{1'b0}};
    end else if (accept) begin
      op_hot_reg      <= {{(OPS - 1) {1'b0}}, 1'b1} << req_op;
      supported_reg   <= req_supported;
      fold_y_base_reg <= req_y[OFFSET_W-1:0] - {{(OFFSET_W - LW - 1) {1'b0}}, req_len, 1'b0};
    end
  end

  // CONTROL
  // The end of a read pass is the handshake of a read flagged as last one
  // cycle ahead, so no count compare sits in front of the state register.
  assign final_pass = (pass_reg == arg_reg);
  assign pass_restart = op_rdbl && !final_pass && (state_reg == ST_DRAIN)
      && (drain_reg == DRAIN_LAST);

  always @(*) begin
    state_next = state_reg;
    case (state_reg)
      ST_IDLE:   if (req_valid) state_next = ST_READ;
      ST_READ: begin
        if (!supported_reg) state_next = ST_RESP;
        else if (read_fire && read_end) state_next = ST_DRAIN;
      end
      ST_DRAIN: begin
        if (drain_reg == DRAIN_LAST) begin
          if (!writes_result) state_next = ST_RESP;
          else if (op_nprime) state_next = ST_NEWTON;
          else if (op_fold) state_next = ST_FOLD;
          else if (pass_restart) state_next = ST_READ;
          else state_next = ST_WRITE;
        end
      end
      ST_NEWTON: if (np_done && np_written_reg) state_next = ST_WRITE;
      ST_FOLD:   if (fold_done) state_next = ST_WRITE;
      ST_WRITE:  if (wr_done_reg == out_words) state_next = ST_CHECK;
      ST_CHECK:  if (check_reg == CHECK_LAST) state_next = ST_RESP;
      ST_RESP:   state_next = ST_ZERO;
      // one cycle past the last word written, for the write register
      ST_ZERO: begin
        if (!wipe_slip && (!wipe_dirty || (zero_reg > wipe_top) || (zero_reg == BUF_DONE)))
          state_next = ST_IDLE;
      end
      default:   ;
    endcase

    // A stuck operation is answered with a detection, so its owner retries
    // or fails it and the other contexts get the ALU back.
    if (abort) state_next = ST_RESP;
  end

  // STUCK STATE
  // A state code outside the set, or any state but IDLE and ZERO held for
  // DWELL_LIMIT cycles, ends the operation and runs the full wipe. So does a
  // stop of the owner's context, because its drain waits for the answer. A
  // store request already presented is first let through its handshake.
  // A busy state without an accepted operation, or an accepted one in IDLE
  // or ZERO, comes from a flip. It is answered with a detection to ctx_reg
  // as well, so that context retries whatever the spurious state touched.
  assign illegal_state = (state_reg > ST_FOLD);
  assign owner_stopped = owned_reg && ctx_stop[ctx_reg] && (state_reg != ST_RESP);
  assign ownership_lost = owned_reg ? ((state_reg == ST_IDLE) || (state_reg == ST_ZERO))
      : ((state_reg != ST_IDLE) && (state_reg != ST_ZERO) && (state_reg != ST_RESP));
  assign stuck = illegal_state || owner_stopped || ownership_lost
      || ((dwell_reg == DWELL_LIMIT) && (state_reg == state_last_reg)
      && (state_reg != ST_IDLE) && (state_reg != ST_ZERO));
  assign abort = stuck && (!port_valid_reg || sreq_ready);

  always @(posedge clk) begin
    if (!rst_n) begin
      state_last_reg <= ST_ZERO;
      dwell_reg      <= {DWELL_W{1'b0}};
      owned_reg      <= 1'b0;
      abort_reg      <= 1'b0;
    end else begin
      state_last_reg <= state_reg;
      if ((state_reg != state_last_reg) || (state_reg == ST_IDLE)) dwell_reg <= {DWELL_W{1'b0}};
      else if (dwell_reg != DWELL_LIMIT) dwell_reg <= dwell_reg + 1'b1;
      if (accept) owned_reg <= 1'b1;
      else if (state_reg == ST_RESP) owned_reg <= 1'b0;
      if (accept) abort_reg <= 1'b0;
      else if (abort) abort_reg <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      zero_copy_reg <= {BUF_AW{1'b0}};
    end else begin
      zero_copy_reg <= (wipe && !wipe_slip) ? zero_copy_reg + 1'b1 : {BUF_AW{1'b0}};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= ST_ZERO;
      drain_reg <= {DRAIN_W{1'b0}};
      pass_reg  <= 8'd0;
      check_reg <= {CHECK_W{1'b0}};
      zero_reg  <= {BUF_AW{1'b0}};
    end else begin
      state_reg <= state_next;
      drain_reg <= (state_reg == ST_DRAIN) ? drain_reg + 1'b1 : {DRAIN_W{1'b0}};
      check_reg <= (state_reg == ST_CHECK) ? check_reg + 1'b1 : {CHECK_W{1'b0}};
      zero_reg  <= (wipe && !wipe_slip) ? zero_reg + 1'b1 : {BUF_AW{1'b0}};
      if (accept) begin
        pass_reg <= 8'd0;
      end else if (pass_restart) begin
        pass_reg <= pass_reg + 1'b1;
      end
    end
  end

  // An operation left owned in IDLE is answered first, so no request is
  // taken in its place.
  assign req_ready = (state_reg == ST_IDLE) && !owned_reg;

  // READ ISSUE
  // Reads go out back to back and their words come back in order, so the
  // tags only have to follow the fixed store latency. slot_reg and word_reg
  // name the read in the port register, and the read after it is formed
  // here and loaded at its handshake.
  always @(*) begin
    case (slot_reg)
      2'd0:    slot_role = (op_fold && (word_reg >= fold_x_words)) ? ROLE_Y : role_0;
      2'd1:    slot_role = role_1;
      default: slot_role = role_2;
    endcase
  end

  assign slot_last = (slot_reg == slots);
  assign read_end = slot_last && word_last_reg;
  assign read_valid = port_valid_reg && !port_write_reg;
  assign read_fire = read_valid && sreq_ready;

  // next read
  assign next_slot = slot_last ? 2'd0 : slot_reg + 1'b1;
  assign next_word = slot_last ? word_reg + 1'b1 : word_reg;
  assign next_word_last = slot_last ? (word_reg + 8'd2 == read_words) : word_last_reg;
  assign next_fold_y = op_fold && (next_word >= fold_x_words);

  always @(*) begin
    case (next_slot)
      2'd0:    next_role = next_fold_y ? ROLE_Y : role_0;
      2'd1:    next_role = role_1;
      default: next_role = role_2;
    endcase
    case (next_role)
      ROLE_X:  next_base = x_reg;
      ROLE_Y:  next_base = op_fold ? fold_y_base_reg : y_reg;
      default: next_base = m_reg;
    endcase
  end

  // first read of an operation, decoded from the request
  assign req_role = op_first_role(req_op);
  assign req_base = (req_role == ROLE_M) ? req_m[OFFSET_W-1:0] : req_x[OFFSET_W-1:0];

  always @(posedge clk) begin
    if (!rst_n) begin
      slot_reg      <= 2'd0;
      word_reg      <= {CNT_W{1'b0}};
      word_last_reg <= 1'b0;
    end else begin
      if (state_reg != ST_READ) begin
        slot_reg <= 2'd0;
        word_reg <= {CNT_W{1'b0}};
      end else if (read_fire) begin
        slot_reg <= next_slot;
        word_reg <= next_word;
      end
      if (accept) word_last_reg <= (op_read_words(req_op, req_len) == 8'd1);
      else if (pass_restart) word_last_reg <= (read_words == 8'd1);
      else if (read_fire) word_last_reg <= next_word_last;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      tag0_valid_reg <= 1'b0;
      tag1_valid_reg <= 1'b0;
    end else begin
      tag0_valid_reg <= read_fire;
      tag1_valid_reg <= tag0_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || wipe) begin
      tag0_role_reg <= ROLE_X;
      tag0_last_reg <= 1'b0;
      tag0_word_reg <= {CNT_W{1'b0}};
      tag1_role_reg <= ROLE_X;
      tag1_last_reg <= 1'b0;
      tag1_word_reg <= {CNT_W{1'b0}};
      tag2_role_reg <= ROLE_X;
      tag2_last_reg <= 1'b0;
      tag2_word_reg <= {CNT_W{1'b0}};
    end else begin
      tag0_role_reg <= slot_role;
      tag0_last_reg <= slot_last;
      tag0_word_reg <= word_reg;
      tag1_role_reg <= tag0_role_reg;
      tag1_last_reg <= tag0_last_reg;
      tag1_word_reg <= tag0_word_reg;
      tag2_role_reg <= tag1_role_reg;
      tag2_last_reg <= tag1_last_reg;
      tag2_word_reg <= tag1_word_reg;
    end
  end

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
      tup_valid_reg <= srsp_valid && tag2_last_reg;
      if (srsp_valid) begin
        tup_word_reg  <= tag2_word_reg;
        tup_first_reg <= (tag2_word_reg == {CNT_W{1'b0}});
        case (tag2_role_reg)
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
        end else if (tag2_role_reg == ROLE_X) begin
          tup_a_reg <= srsp_data;
        end

        if (tag2_role_reg == ROLE_Y) begin
          if (op_modadd || op_radd) tup_b_reg <= srsp_data;
          else if (op_modsub) tup_b_reg <= ~srsp_data;
        end else if (tag2_role_reg == ROLE_M) begin
          if (op_cmp || op_finsub || (op_rdbl && sel_prev_reg)) tup_b_reg <= ~srsp_data;
          else if (op_rdbl) tup_b_reg <= {WW{1'b1}};
        end
      end
    end
  end

  assign rdbl_in = (pass_reg != 8'd0) ? buf_rd_data
      : {{(WW - 1) {1'b0}}, (tag2_word_reg == {1'b0, len_reg - RDBL_SEED_OFFSET})};
  assign tup_first = tup_first_reg;
  assign tup_last = (tup_word_reg == read_words - 1'b1);
  assign check_word = tup_last ? (tup_x_reg & top_mask_reg) : tup_x_reg;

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
    end else if ((state_reg == ST_DRAIN) && (drain_reg == DRAIN_LAST)) begin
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

  // NEWTON ITERATION
  assign np_run = (state_reg == ST_NEWTON);

  ozp_alu_nprime u_nprime (
      .clk        (clk),
      .rst_n      (rst_n),
      .wipe       (wipe),
      .run        (np_run),
      .m          (tup_m_reg),
      .done       (np_done),
      .nprime     (np_result),
      .mul_a      (np_mul_a),
      .mul_b      (np_mul_b),
      .mul_product(mul_product)
  );

  // n' goes through the buffer write register, so the write pass waits a cycle.
  always @(posedge clk) begin
    if (!rst_n || wipe) begin
      np_written_reg <= 1'b0;
    end else begin
      np_written_reg <= np_run && np_done;
    end
  end

  // FPREP
  ozp_alu_fprep u_fprep (
      .clk       (clk),
      .rst_n     (rst_n),
      .wipe      (wipe),
      .enable    (op_fprep),
      .word_valid(tup_valid_reg && op_fprep),
      .word_index(tup_word_reg),
      .word_first(tup_first),
      .m_word    (tup_m_reg),
      .k         (fp_k),
      .c         (fp_c),
      .foldok    (fp_foldok)
  );

  // FOLD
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

  assign fold_start = (state_reg == ST_DRAIN) && (drain_reg == DRAIN_LAST) && op_fold;

  ozp_alu_fold u_fold (
      .clk        (clk),
      .rst_n      (rst_n),
      .wipe       (wipe),
      .start      (fold_start),
      .len        (len_reg),
      .c          (fold_c_reg),
      .k          (fold_k_reg),
      .done       (fold_done),
      .buf_rd_en  (fold_rd_en),
      .buf_rd_addr(fold_rd_addr),
      .buf_rd_data(buf_rd_data),
      .buf_wr_en  (fold_wr_en),
      .buf_wr_addr(fold_wr_addr),
      .buf_wr_data(fold_wr_data),
      .mul_a      (fold_mul_a),
      .mul_b      (fold_mul_b),
      .mul_product(mul_product),
      .mul_a_held (mul_a_held),
      .qm_res     (fold_qm_res),
      .range_bad  (fold_range_bad)
  );

  // MULTIPLIER
  assign mul_a = op_fold ? fold_mul_a : np_mul_a;
  assign mul_b = op_fold ? fold_mul_b : np_mul_b;

  ozp_alu_mul u_mul (
      .clk    (clk),
      .rst_n  (rst_n),
      .a      (mul_a),
      .b      (mul_b),
      .product(mul_product),
      .a_held (mul_a_held)
  );

  // WORKING BUFFER
  always @(*) begin
    buf_wr_en   = 1'b0;
    buf_wr_addr = {BUF_AW{1'b0}};
    buf_wr_data = {WW{1'b0}};
    if (wipe) begin
      buf_wr_en   = wipe_dirty && (zero_reg <= wipe_top) && (zero_reg <= BUF_LAST);
      buf_wr_addr = zero_reg;
    end else if ((state_reg == ST_NEWTON) && np_done) begin
      buf_wr_en   = !np_written_reg;
      buf_wr_data = np_result;
    end else if (state_reg == ST_FOLD) begin
      buf_wr_en   = fold_wr_en;
      buf_wr_addr = fold_wr_addr;
      buf_wr_data = fold_wr_data;
    end else if (op_fprep && (state_reg == ST_DRAIN) && (drain_reg >= DRAIN_FPREP_C)) begin
      buf_wr_en   = 1'b1;
      buf_wr_addr = {{(BUF_AW - 1) {1'b0}}, (drain_reg == DRAIN_LAST)};
      buf_wr_data = (drain_reg == DRAIN_LAST) ? {{(WW - KW) {1'b0}}, fp_k} : fp_c;
    end else if (sb_valid_reg) begin
      buf_wr_en   = 1'b1;
      buf_wr_addr = sb_word_reg;
      buf_wr_data = sb_a_reg;
    end else if (hold_valid_reg) begin
      buf_wr_en   = 1'b1;
      buf_wr_addr = REGION_B + hold_word_reg;
      buf_wr_data = hold_reg;
    end
  end

  always @(*) begin
    buf_rd_en   = 1'b0;
    buf_rd_addr = {BUF_AW{1'b0}};
    if (state_reg == ST_WRITE) begin
      buf_rd_en   = (wr_issue_reg != out_words)
          && ({1'b0, queued} + {2'b0, rd_pending_reg} < OUT_DEPTH);
      buf_rd_addr = (sel_reg ? REGION_B : {BUF_AW{1'b0}}) + wr_issue_reg;
    end else if (state_reg == ST_FOLD) begin
      buf_rd_en   = fold_rd_en;
      buf_rd_addr = fold_rd_addr;
    end else begin
      buf_rd_en   = tag1_valid_reg && op_rdbl;
      buf_rd_addr = tag1_word_reg;
    end
  end

  // The write port is registered to take the buffer's write fan-out off the
  // paths that produce the data. Every read of a word follows its write by at
  // least two cycles.
  always @(posedge clk) begin
    if (!rst_n) begin
      buf_wr_en_reg   <= 1'b0;
      buf_wr_addr_reg <= {BUF_AW{1'b0}};
      buf_wr_data_reg <= {WW{1'b0}};
    end else begin
      buf_wr_en_reg   <= buf_wr_en;
      buf_wr_addr_reg <= buf_wr_addr;
      buf_wr_data_reg <= buf_wr_data;
    end
  end

  // WRITTEN WORDS
  // The wipe covers words 0 to the highest one written, taken from the
  // address that reaches the RAM. Reset and a stuck operation mark the whole
  // buffer, because the RAM keeps its words through a reset. The range and
  // the wipe counter are kept twice. Copies of the range that disagree wipe
  // the whole buffer, and counters that disagree restart the wipe over the
  // whole buffer, so no single flip leaves a word unwiped.
  assign wipe_dirty = dirty_reg || dirty_copy_reg;
  assign wipe_top = (dirty_top_reg == dirty_top_copy_reg) ? dirty_top_reg : BUF_LAST;
  assign wipe_slip = wipe && (zero_reg != zero_copy_reg);

  always @(posedge clk) begin
    if (!rst_n || abort || wipe_slip) begin
      dirty_reg     <= 1'b1;
      dirty_top_reg <= BUF_LAST;
    end else if (accept) begin
      dirty_reg     <= 1'b0;
      dirty_top_reg <= {BUF_AW{1'b0}};
    end else if (buf_wr_en_reg) begin
      dirty_reg <= 1'b1;
      if (!dirty_reg || (buf_wr_addr_reg > dirty_top_reg)) dirty_top_reg <= buf_wr_addr_reg;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || abort || wipe_slip) begin
      dirty_copy_reg     <= 1'b1;
      dirty_top_copy_reg <= BUF_LAST;
    end else if (accept) begin
      dirty_copy_reg     <= 1'b0;
      dirty_top_copy_reg <= {BUF_AW{1'b0}};
    end else if (buf_wr_en_reg) begin
      dirty_copy_reg <= 1'b1;
      if (!dirty_copy_reg || (buf_wr_addr_reg > dirty_top_copy_reg)) begin
        dirty_top_copy_reg <= buf_wr_addr_reg;
      end
    end
  end

  ozp_ram_2p #(
      .DEPTH(BUF_DEPTH),
      .WIDTH(WW),
      .AW   (BUF_AW)
  ) u_buffer (
      .clk    (clk),
      .wr_en  (buf_wr_en_reg),
      .wr_addr(buf_wr_addr_reg),
      .wr_data(buf_wr_data_reg),
      .rd_en  (buf_rd_en),
      .rd_addr(buf_rd_addr),
      .rd_data(buf_rd_data)
  );

  // WRITE PASS
  // The port register is the head of the output queue. A word read from the
  // buffer goes straight into it when it is free and the queue is empty, so
  // the first write leaves two cycles after the first buffer read.
  assign head_free   = (state_reg == ST_WRITE) && (!port_valid_reg || write_fire);
  assign head_bypass = head_free && !out_valid && rd_pending_reg;
  assign head_load   = head_free && (out_valid || rd_pending_reg);
  assign queued      = out_count + {{OUT_AW{1'b0}}, port_valid_reg && port_write_reg};

  always @(posedge clk) begin
    if (!rst_n) begin
      wr_issue_reg   <= {CNT_W{1'b0}};
      wr_load_reg    <= {CNT_W{1'b0}};
      wr_done_reg    <= {CNT_W{1'b0}};
      rd_pending_reg <= 1'b0;
    end else if (state_reg != ST_WRITE) begin
      wr_issue_reg   <= {CNT_W{1'b0}};
      wr_load_reg    <= {CNT_W{1'b0}};
      wr_done_reg    <= {CNT_W{1'b0}};
      rd_pending_reg <= 1'b0;
    end else begin
      rd_pending_reg <= buf_rd_en;
      if (buf_rd_en) wr_issue_reg <= wr_issue_reg + 1'b1;
      if (head_load) wr_load_reg <= wr_load_reg + 1'b1;
      if (write_fire) wr_done_reg <= wr_done_reg + 1'b1;
    end
  end

  ozp_fifo #(
      .WIDTH(WW),
      .DEPTH(OUT_DEPTH),
      .AW   (OUT_AW)
  ) u_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (wipe),
      .in_valid (rd_pending_reg && !head_bypass),
      .in_ready (out_unused_ready),
      .in_data  (buf_rd_data),
      .out_valid(out_valid),
      .out_ready(head_free),
      .out_data (out_data),
      .count    (out_count)
  );

  assign write_fire = port_valid_reg && port_write_reg && sreq_ready;

  // STORE PORT
  // Valid, write, address and data come straight from this register, because
  // the store's bank arbiters, and through them the other ports' ready, sit
  // behind them in the same cycle.
  always @(posedge clk) begin
    if (!rst_n || wipe || abort) begin
      port_valid_reg <= 1'b0;
      port_write_reg <= 1'b0;
      port_addr_reg  <= {SADDR_W{1'b0}};
      port_wdata_reg <= {WW{1'b0}};
    end else if (accept) begin
      port_valid_reg <= req_supported;
      port_write_reg <= 1'b0;
      port_addr_reg  <= {req_ctx, req_base};
      port_wdata_reg <= {WW{1'b0}};
    end else if (pass_restart) begin
      port_valid_reg <= 1'b1;
      port_write_reg <= 1'b0;
      port_addr_reg  <= {ctx_reg, m_reg};
    end else if (read_fire) begin
      port_valid_reg <= !read_end;
      port_addr_reg  <= {ctx_reg, next_base + {{(OFFSET_W - CNT_W) {1'b0}}, next_word}};
    end else if (head_free) begin
      port_valid_reg <= head_load;
      port_write_reg <= head_load;
      port_addr_reg  <= {ctx_reg, dst_reg + {{(OFFSET_W - CNT_W) {1'b0}}, wr_load_reg}};
      if (out_valid) port_wdata_reg <= out_data;
      else if (rd_pending_reg) port_wdata_reg <= buf_rd_data;
      else port_wdata_reg <= {WW{1'b0}};
    end
  end

  assign sreq_valid = port_valid_reg;
  assign sreq_write = port_write_reg;
  assign sreq_addr  = port_addr_reg;
  assign sreq_wdata = port_wdata_reg;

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
      out_word_reg         <= port_wdata_reg;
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
  assign pass_end = op_rdbl && (state_reg == ST_DRAIN) && (drain_reg == DRAIN_LAST);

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
        pass_q_reg     <= sel_prev_reg;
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
  always @(posedge clk) begin
    if (!rst_n || wipe) begin
      fold_in_reg  <= {(RES_W + 2) {1'b0}};
      fold_m_reg   <= {(RES_W + 2) {1'b0}};
      fold_out_reg <= {(RES_W + 2) {1'b0}};
    end else if (pass_end || ((state_reg == ST_CHECK) && (check_reg == CHECK_FOLD))) begin
      fold_in_reg  <= {2'b00, acc_in_reg[15:0]} + {8'd0, acc_in_reg[ACC_W-1:16]};
      fold_m_reg   <= {2'b00, acc_m_reg[15:0]} + {8'd0, acc_m_reg[ACC_W-1:16]};
      fold_out_reg <= {2'b00, acc_out_reg[15:0]} + {8'd0, acc_out_reg[ACC_W-1:16]};
    end else if (pass_step_reg[0] || ((state_reg == ST_CHECK) && (check_reg == CHECK_FOLD + 1'b1))) begin
      fold_in_reg  <= {2'b00, fold_in_reg[15:0]} + {16'd0, fold_in_reg[RES_W+1:RES_W]};
      fold_m_reg   <= {2'b00, fold_m_reg[15:0]} + {16'd0, fold_m_reg[RES_W+1:RES_W]};
      fold_out_reg <= {2'b00, fold_out_reg[15:0]} + {16'd0, fold_out_reg[RES_W+1:RES_W]};
    end
  end

  always @(posedge clk) begin
    if (!rst_n || wipe) begin
      expected_reg <= {RES_W{1'b0}};
      det_reg      <= 1'b0;
    end else if (state_reg == ST_CHECK) begin
      // 2M is M rotated by one bit, because 2^16 = 1 here
      if (op_fold) expected_reg <= res_add(fold_in_reg[RES_W-1:0], ~fold_qm_res);
      else if (op_rdbl) expected_reg <= pass_expected_reg;
      else if (!sel_reg) expected_reg <= fold_in_reg[RES_W-1:0];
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

  // RESPONSE
  assign rsp_valid = (state_reg == ST_RESP);
  assign rsp_ctx = ctx_reg;

  // A folded value at or above 2M is a range detection. A residue mismatch in
  // the same operation takes precedence, as in the array.
  assign rsp_det = det_reg || abort_reg || !supported_reg
      || (op_fold && (fold_range_bad || fold_arg_bad_reg));
  assign rsp_det_range = op_fold && fold_range_bad && !det_reg && !abort_reg;
  assign rsp_res = expected_reg;

  assign rsp_flags[`OZP_AF_ZERO] = op_check && flag_zero_reg;
  assign rsp_flags[`OZP_AF_ODD] = op_check && flag_odd_reg;
  assign rsp_flags[`OZP_AF_TOPNZ] = op_check && flag_topnz_reg;
  assign rsp_flags[`OZP_AF_SMALL] = op_check && flag_low_small_reg && flag_high_zero_reg;
  assign rsp_flags[`OZP_AF_LT] = op_cmp && supported_reg && !carry1_reg;
  assign rsp_flags[`OZP_AF_EQ] = op_cmp && flag_eq_reg;
  assign rsp_flags[`OZP_AF_FOLDOK] = op_fprep && fp_foldok;

  assign rsp_flags[`OZP_AF_W-1:`OZP_AF_FOLDOK+1] = {(`OZP_AF_W - `OZP_AF_FOLDOK - 1) {1'b0}};

endmodule
