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
  localparam CHECK_W = 3;
  localparam [CHECK_W-1:0] CHECK_LAST = 3'd5;
  localparam [LW-1:0] RDBL_LEN_MIN = 2;
  localparam [LW-1:0] BUF_LEN_MAX = `OZP_MAX_SM;

  // WORKING BUFFER
  // Region A holds the plain result, region B the corrected one. The write
  // pass copies one of them, so the choice costs no time.
  localparam BUF_AW = 8;
  localparam [BUF_AW-1:0] REGION_B = 8'd65;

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

  // OPERATION DECODE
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
  reg                 writes_result;
  reg                 supported_reg;  // op defined and len in its range
  wire                req_supported;
  wire                op_check;
  wire                op_cmp;
  wire                op_nprime;
  wire                op_rdbl;
  wire                op_fprep;
  wire                op_fold;
  wire [   CNT_W-1:0] read_words;
  wire [   CNT_W-1:0] out_words;
  wire [   CNT_W-1:0] fold_x_words;  // 2 len, then c and k

  // read pass
  reg  [         7:0] pass_reg;
  reg  [ DRAIN_W-1:0] drain_reg;
  wire                final_pass;
  wire                pass_restart;
  wire                read_fire;
  wire                read_end;
  wire [  ROLE_W-1:0] slot_role;
  wire                slot_last;
  wire [   CNT_W-1:0] word_reg;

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

  // operand path
  wire                tuple_valid;
  wire [   CNT_W-1:0] tuple_word;
  wire                tuple_first;
  wire [      WW-1:0] tuple_m;
  wire [         5:0] flags;
  wire                carry1;
  wire [        25:0] acc_in;
  wire [        25:0] acc_m;
  wire                sb_valid;
  wire [   CNT_W-1:0] sb_word;
  wire [      WW-1:0] sb_a;
  wire                hold_valid;
  wire [   CNT_W-1:0] hold_word;
  wire [      WW-1:0] hold;
  wire                sel;
  wire                sel_prev;

  // working buffer
  reg                 buf_wr_en;
  reg  [  BUF_AW-1:0] buf_wr_addr;
  reg  [      WW-1:0] buf_wr_data;
  reg                 buf_rd_en;
  reg  [  BUF_AW-1:0] buf_rd_addr;
  wire [      WW-1:0] buf_rd_data;
  wire                wipe_done;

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
  wire [        31:0] fold_c;
  wire [      KW-1:0] fold_k;
  wire                fold_arg_bad;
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
  wire                write_rd_en;
  wire [  BUF_AW-1:0] write_rd_addr;
  wire                write_fire;
  wire                write_done;

  reg  [ CHECK_W-1:0] check_reg;

  // residue checks
  wire                pass_end;
  wire [   RES_W-1:0] expected;
  wire                det;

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
  assign op_fprep = op_hot_reg[`OZP_ALU_FPREP];
  assign op_fold = op_hot_reg[`OZP_ALU_FOLD];
  assign fold_x_words = {len_reg, 1'b0};

  assign out_words = op_nprime ? 8'd1 : op_fprep ? 8'd2 : {1'b0, len_reg};

  // CHECK, CMP and undefined opcodes write nothing
  always @(*) begin
    case (op_reg)
      `OZP_ALU_CHECK, `OZP_ALU_CMP: writes_result = 1'b0;
      default:                      writes_result = (op_reg <= `OZP_ALU_FPREP);
    endcase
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
      ST_WRITE:  if (write_done) state_next = ST_CHECK;
      ST_CHECK:  if (check_reg == CHECK_LAST) state_next = ST_RESP;
      ST_RESP:   state_next = ST_ZERO;
      ST_ZERO:   if (wipe_done) state_next = ST_IDLE;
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
  assign abort = stuck && (!sreq_valid || sreq_ready);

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
      state_reg <= ST_ZERO;
      drain_reg <= {DRAIN_W{1'b0}};
      pass_reg  <= 8'd0;
      check_reg <= {CHECK_W{1'b0}};
    end else begin
      state_reg <= state_next;
      drain_reg <= (state_reg == ST_DRAIN) ? drain_reg + 1'b1 : {DRAIN_W{1'b0}};
      check_reg <= (state_reg == ST_CHECK) ? check_reg + 1'b1 : {CHECK_W{1'b0}};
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

  // STORE PORT
  ozp_alu_port u_port (
      .clk          (clk),
      .rst_n        (rst_n),
      .wipe         (wipe),
      .abort        (abort),
      .accept       (accept),
      .req_supported(req_supported),
      .req_op       (req_op),
      .req_ctx      (req_ctx),
      .req_len      (req_len),
      .req_x        (req_x[OFFSET_W-1:0]),
      .req_m        (req_m[OFFSET_W-1:0]),
      .op           (op_reg),
      .op_fold      (op_fold),
      .ctx          (ctx_reg),
      .len          (len_reg),
      .x_base       (x_reg),
      .y_base       (y_reg),
      .m_base       (m_reg),
      .dst_base     (dst_reg),
      .fold_y_base  (fold_y_base_reg),
      .fold_x_words (fold_x_words),
      .out_words    (out_words),
      .sel          (sel),
      .read_state   (state_reg == ST_READ),
      .write_state  (state_reg == ST_WRITE),
      .pass_restart (pass_restart),
      .read_fire    (read_fire),
      .read_end     (read_end),
      .slot_role    (slot_role),
      .slot_last    (slot_last),
      .read_word    (word_reg),
      .read_words   (read_words),
      .write_rd_en  (write_rd_en),
      .write_rd_addr(write_rd_addr),
      .buf_rd_data  (buf_rd_data),
      .write_fire   (write_fire),
      .write_done   (write_done),
      .sreq_valid   (sreq_valid),
      .sreq_ready   (sreq_ready),
      .sreq_write   (sreq_write),
      .sreq_addr    (sreq_addr),
      .sreq_wdata   (sreq_wdata)
  );

  // RESPONSE TAGS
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

  // OPERAND PATH
  ozp_alu_datapath u_datapath (
      .clk          (clk),
      .rst_n        (rst_n),
      .wipe         (wipe),
      .op_hot       (op_hot_reg),
      .writes_result(writes_result),
      .len          (len_reg),
      .read_words   (read_words),
      .fold_x_words (fold_x_words),
      .top_mask     (top_mask_reg),
      .first_pass   (pass_reg == 8'd0),
      .final_pass   (final_pass),
      .drain_end    ((state_reg == ST_DRAIN) && (drain_reg == DRAIN_LAST)),
      .srsp_valid   (srsp_valid),
      .srsp_data    (srsp_data),
      .tag_role     (tag2_role_reg),
      .tag_last     (tag2_last_reg),
      .tag_word     (tag2_word_reg),
      .buf_rd_data  (buf_rd_data),
      .tuple_valid  (tuple_valid),
      .tuple_word   (tuple_word),
      .tuple_first  (tuple_first),
      .tuple_m      (tuple_m),
      .flags        (flags),
      .carry1       (carry1),
      .acc_in       (acc_in),
      .acc_m        (acc_m),
      .sb_valid     (sb_valid),
      .sb_word      (sb_word),
      .sb_a         (sb_a),
      .hold_valid   (hold_valid),
      .hold_word    (hold_word),
      .hold         (hold),
      .sel          (sel),
      .sel_prev     (sel_prev),
      .fold_c       (fold_c),
      .fold_k       (fold_k),
      .fold_arg_bad (fold_arg_bad)
  );

  // NEWTON ITERATION
  assign np_run = (state_reg == ST_NEWTON);

  ozp_alu_nprime u_nprime (
      .clk        (clk),
      .rst_n      (rst_n),
      .wipe       (wipe),
      .run        (np_run),
      .m          (tuple_m),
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
      .word_valid(tuple_valid && op_fprep),
      .word_index(tuple_word),
      .word_first(tuple_first),
      .m_word    (tuple_m),
      .k         (fp_k),
      .c         (fp_c),
      .foldok    (fp_foldok)
  );

  // FOLD
  assign fold_start = (state_reg == ST_DRAIN) && (drain_reg == DRAIN_LAST) && op_fold;

  ozp_alu_fold u_fold (
      .clk        (clk),
      .rst_n      (rst_n),
      .wipe       (wipe),
      .start      (fold_start),
      .len        (len_reg),
      .c          (fold_c),
      .k          (fold_k),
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
    if ((state_reg == ST_NEWTON) && np_done) begin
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
    end else if (sb_valid) begin
      buf_wr_en   = 1'b1;
      buf_wr_addr = sb_word;
      buf_wr_data = sb_a;
    end else if (hold_valid) begin
      buf_wr_en   = 1'b1;
      buf_wr_addr = REGION_B + hold_word;
      buf_wr_data = hold;
    end
  end

  always @(*) begin
    buf_rd_en   = 1'b0;
    buf_rd_addr = {BUF_AW{1'b0}};
    if (state_reg == ST_WRITE) begin
      buf_rd_en   = write_rd_en;
      buf_rd_addr = write_rd_addr;
    end else if (state_reg == ST_FOLD) begin
      buf_rd_en   = fold_rd_en;
      buf_rd_addr = fold_rd_addr;
    end else begin
      buf_rd_en   = tag1_valid_reg && op_rdbl;
      buf_rd_addr = tag1_word_reg;
    end
  end

  ozp_alu_buffer u_buffer (
      .clk      (clk),
      .rst_n    (rst_n),
      .wipe     (wipe),
      .accept   (accept),
      .abort    (abort),
      .wipe_done(wipe_done),
      .wr_en    (buf_wr_en),
      .wr_addr  (buf_wr_addr),
      .wr_data  (buf_wr_data),
      .rd_en    (buf_rd_en),
      .rd_addr  (buf_rd_addr),
      .rd_data  (buf_rd_data)
  );

  // RESIDUE CHECKS
  assign pass_end = op_rdbl && (state_reg == ST_DRAIN) && (drain_reg == DRAIN_LAST);

  ozp_alu_residue u_residue (
      .clk        (clk),
      .rst_n      (rst_n),
      .wipe       (wipe),
      .accept     (accept),
      .op_hot     (op_hot_reg),
      .sel        (sel),
      .sel_prev   (sel_prev),
      .final_pass (final_pass),
      .pass_end   (pass_end),
      .check_state(state_reg == ST_CHECK),
      .check_count(check_reg),
      .acc_in     (acc_in),
      .acc_m      (acc_m),
      .write_fire (write_fire),
      .write_data (sreq_wdata),
      .fold_qm_res(fold_qm_res),
      .expected   (expected),
      .det        (det)
  );

  // RESPONSE
  assign rsp_valid = (state_reg == ST_RESP);
  assign rsp_ctx = ctx_reg;

  // A folded value at or above 2M is a range detection. A residue mismatch in
  // the same operation takes precedence, as in the array.
  assign rsp_det = det || abort_reg || !supported_reg || (op_fold && (fold_range_bad || fold_arg_bad));
  assign rsp_det_range = op_fold && fold_range_bad && !det && !abort_reg;
  assign rsp_res = expected;

  assign rsp_flags[`OZP_AF_ZERO] = op_check && flags[0];
  assign rsp_flags[`OZP_AF_ODD] = op_check && flags[1];
  assign rsp_flags[`OZP_AF_TOPNZ] = op_check && flags[2];
  assign rsp_flags[`OZP_AF_SMALL] = op_check && flags[3] && flags[4];
  assign rsp_flags[`OZP_AF_LT] = op_cmp && supported_reg && !carry1;
  assign rsp_flags[`OZP_AF_EQ] = op_cmp && flags[5];
  assign rsp_flags[`OZP_AF_FOLDOK] = op_fprep && fp_foldok;

  assign rsp_flags[`OZP_AF_W-1:`OZP_AF_FOLDOK+1] = {(`OZP_AF_W - `OZP_AF_FOLDOK - 1) {1'b0}};

endmodule
