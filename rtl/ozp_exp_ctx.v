// Job program engine of one context: checks, loads, chain issue, result store and drain.
`include "ozp_defs.vh"

module ozp_exp_ctx #(
    parameter [`OZP_CTX_W-1:0] CTX = 2'd0,
    parameter POS_W = 12
) (
    input wire clk,
    input wire rst_n,

    // JOB
    input  wire                   job_start,
    input  wire [`OZP_DESC_W-1:0] job_desc,
    output wire                   idle,
    output wire                   done_req,
    output wire [            7:0] done_status,
    input  wire                   done_taken,

    // WATCHDOG
    output wire        wd_req,
    output wire [31:0] wd_bound,
    input  wire        wd_taken,
    output wire        wd_count_en,

    // OPERAND LOADS
    output wire                    ld_req,
    output reg  [ `OZP_AXI_AW-1:0] ld_haddr,
    output reg  [             9:0] ld_bytes,
    output reg  [`OZP_SADDR_W-1:0] ld_dst,
    output reg  [  `OZP_LEN_W-1:0] ld_words,
    input  wire                    ld_taken,
    input  wire                    ld_rsp,
    input  wire                    ld_rsp_err,

    // RESULT STORE
    output wire                    st_req,
    output wire [`OZP_SADDR_W-1:0] st_src,
    output wire [  `OZP_LEN_W-1:0] st_words,
    output wire [ `OZP_AXI_AW-1:0] st_haddr,
    output wire [             9:0] st_bytes,
    input  wire                    st_taken,
    input  wire                    st_rsp,
    input  wire [             1:0] st_rsp_status,
    input  wire                    dma_busy,

    // ALU
    output wire                      alu_req,
    output reg  [ `OZP_ALU_OP_W-1:0] alu_op,
    output reg  [    `OZP_LEN_W-1:0] alu_len,
    output reg  [`OZP_ALU_ARG_W-1:0] alu_arg,
    output reg  [  `OZP_SADDR_W-1:0] alu_x,
    output reg  [  `OZP_SADDR_W-1:0] alu_m,
    output reg  [  `OZP_SADDR_W-1:0] alu_dst,
    input  wire                      alu_taken,
    input  wire                      alu_accept,
    input  wire                      alu_rsp,
    input  wire [     `OZP_AF_W-1:0] alu_rsp_flags,

    // ARRAY SLOT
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

    // EXPONENT WINDOWS
    output wire                    win_req,
    output wire [       POS_W-1:0] win_pos,
    input  wire                    win_taken,
    input  wire                    win_rsp,
    input  wire [`OZP_MAX_WIN-1:0] win_bits,

    // FAULT MANAGER
    input  wire       fm_stop,
    input  wire       fm_end,
    input  wire [7:0] fm_end_status,
    output wire       seq_drained,
    output wire       rel_req,
    input  wire       rel_grant
);

  localparam LW = `OZP_LEN_W;
  localparam SW = `OZP_SADDR_W;

  // JOB STATES
  localparam S_IDLE = 5'd0;
  localparam S_DECODE = 5'd1;
  localparam S_PREP = 5'd2;
  localparam S_BOUND = 5'd3;
  localparam S_WDOG = 5'd4;
  localparam S_LOAD = 5'd5;
  localparam S_LOAD_WAIT = 5'd6;
  localparam S_CHECK = 5'd7;
  localparam S_EVAL = 5'd8;
  localparam S_RDBL = 5'd9;
  localparam S_SLOT = 5'd10;
  localparam S_CHAIN = 5'd11;
  localparam S_CHAIN_WAIT = 5'd12;
  localparam S_FINSUB = 5'd13;
  localparam S_RELEASE = 5'd14;
  localparam S_STORE = 5'd15;
  localparam S_HOLD = 5'd16;
  localparam S_DONE = 5'd17;
  localparam S_STOP = 5'd18;
  localparam S_DRAINED = 5'd19;

  // STORE ADDRESSES
  localparam [SW-1:0] A_MOD = {CTX, 1'b0, `OZP_RG_MOD};
  localparam [SW-1:0] A_NPRIME = {CTX, 1'b0, `OZP_RG_NPRIME};
  localparam [SW-1:0] A_EXP = {CTX, 1'b0, `OZP_RG_EXP};
  localparam [SW-1:0] A_RSQ = {CTX, 1'b0, `OZP_RG_RSQ};
  localparam [SW-1:0] A_BASE_A = {CTX, 1'b0, `OZP_RG_BASE};
  localparam [SW-1:0] A_BASE_B = {CTX, 1'b1, `OZP_RG_BASE};
  localparam [SW-1:0] A_TMP0 = {CTX, 1'b0, `OZP_RG_TMP0};
  localparam [SW-1:0] A_TMP1 = {CTX, 1'b0, `OZP_RG_TMP1};
  localparam [SW-1:0] A_TMP2 = {CTX, 1'b0, `OZP_RG_TMP2};

  reg [4:0] state_reg;
  reg [7:0] status_reg;

  // descriptor fields
  reg [7:0] opcode_reg;
  reg [7:0] flags_reg;
  reg [7:0] window_field_reg;
  reg [15:0] n_words_reg;
  reg [15:0] p_words_reg;
  reg [15:0] q_words_reg;
  reg [15:0] x_bits_reg;
  reg [15:0] y_bits_reg;
  reg [15:0] e_bits_reg;
  reg reserved_reg;  // a reserved byte or field is nonzero
  reg [`OZP_AXI_AW-1:0] ptr_result_reg;
  reg [`OZP_AXI_AW-1:0] ptr_n_reg;
  reg [`OZP_AXI_AW-1:0] ptr_a_reg;
  reg [`OZP_AXI_AW-1:0] ptr_b_reg;
  reg [`OZP_AXI_AW-1:0] ptr_x_reg;
  reg [`OZP_AXI_AW-1:0] ptr_r2n_reg;

  // job parameters
  reg run_reg;
  reg modexp_reg;
  reg r2n_reg;
  reg [`OZP_WIN_W-1:0] window_reg;
  reg [LW-1:0] words_reg;  // s
  reg [LW-1:0] len_reg;  // L = s + 1
  reg [`OZP_BITS_W-1:0] x_len_reg;  // X_BITS
  reg [LW-1:0] x_words_reg;
  reg [9:0] x_bytes_reg;
  reg [3:0] squares_reg;  // m = 6 + v
  reg [LW-1:0] odd_part_reg;  // t

  // outstanding work
  reg [2:0] ld_count_reg;
  reg ld_err_reg;
  reg [1:0] ld_index_reg;
  reg st_out_reg;
  reg alu_sent_reg;
  reg alu_wait_reg;  // taken, not yet accepted by the ALU
  reg [1:0] alu_index_reg;
  reg n_size_bad_reg;
  reg n_even_reg;
  reg x_zero_reg;
  reg base_bad_reg;
  reg slot_own_reg;
  reg slot_id_reg;
  reg flushed_reg;
  reg slot_clear_reg;
  reg chain_end_reg;

  reg [7:0] check_status;
  reg run_check;
  reg size_bad;
  reg opcode_bad;
  reg window_bad;
  reg [2:0] trailing;
  reg [LW-1:0] odd_part;

  wire bound_done;
  wire [31:0] bound_value;
  wire program_end;
  wire win_busy;
  wire [POS_W-1:0] top_index;
  wire [POS_W-1:0] top_pos;
  wire alu_state;
  wire running;
  wire drain_clear;

  // The tag goes back through the ring manager, and the other pointers belong
  // to CRT and MULTIEXP.
  wire unused_desc = ^{job_desc[`OZP_D_TAG], job_desc[`OZP_D_PTR_Y], job_desc[`OZP_D_PTR_P],
                       job_desc[`OZP_D_PTR_Q], job_desc[`OZP_D_PTR_QINV], job_desc[`OZP_D_PTR_E],
                       job_desc[`OZP_D_PTR_R2P], job_desc[`OZP_D_PTR_R2Q],
                       alu_rsp_flags[`OZP_AF_W-1:`OZP_AF_LT+1]};

  // DESCRIPTOR CHECKS 1 AND 2
  always @(*) begin
    opcode_bad = (opcode_reg == 8'd0) || (opcode_reg > `OZP_OP_MODMUL) ||
        ((flags_reg & ~`OZP_FLAG_MASK) != 8'd0) ||
        ((opcode_reg == `OZP_OP_CRT) && flags_reg[`OZP_FLAG_FOLD]) || reserved_reg;
    window_bad = (window_field_reg == 8'd0) || (window_field_reg > `OZP_MAX_WIN);
    case (opcode_reg)
      `OZP_OP_MODEXP: begin
        size_bad = (n_words_reg == 16'd0) || (n_words_reg > `OZP_MAX_S) ||
            (x_bits_reg == 16'd0) || (x_bits_reg > `OZP_MAX_BITS);
      end
      `OZP_OP_MULTIEXP: begin
        size_bad = (n_words_reg == 16'd0) || (n_words_reg > `OZP_MAX_S) ||
            (x_bits_reg == 16'd0) || (x_bits_reg > `OZP_MAX_BITS) ||
            (y_bits_reg == 16'd0) || (y_bits_reg > `OZP_MAX_BITS);
      end
      `OZP_OP_MODMUL: begin
        size_bad = (n_words_reg == 16'd0) || (n_words_reg > `OZP_MAX_S);
      end
      default: begin
        size_bad = (p_words_reg == 16'd0) || (p_words_reg > `OZP_MAX_HALF) ||
            (q_words_reg == 16'd0) || (q_words_reg > `OZP_MAX_HALF) ||
            ((n_words_reg != p_words_reg + q_words_reg) &&
             (n_words_reg != p_words_reg + q_words_reg - 16'd1)) ||
            (e_bits_reg == 16'd0) || (e_bits_reg > `OZP_MAX_BITS);
      end
    endcase

    // CRT, MULTIEXP and FOLD pass checks 1 and 2 but have no program yet
    run_check = 1'b0;
    if (opcode_bad) begin
      check_status = `OZP_ST_BAD_OPCODE;
    end else if (window_bad || size_bad) begin
      check_status = `OZP_ST_BAD_SIZE;
    end else if (((opcode_reg != `OZP_OP_MODEXP) && (opcode_reg != `OZP_OP_MODMUL)) ||
                 flags_reg[`OZP_FLAG_FOLD]) begin
      check_status = `OZP_ST_BAD_OPCODE;
    end else begin
      check_status = `OZP_ST_OK;
      run_check    = 1'b1;
    end
  end

  // L = t 2^v with t odd
  always @(*) begin
    casez (n_words_reg[LW-1:0] + 1'b1)
      7'b??????1: trailing = 3'd0;
      7'b?????10: trailing = 3'd1;
      7'b????100: trailing = 3'd2;
      7'b???1000: trailing = 3'd3;
      7'b??10000: trailing = 3'd4;
      7'b?100000: trailing = 3'd5;
      default: trailing = 3'd6;
    endcase
    odd_part = (n_words_reg[LW-1:0] + 1'b1) >> trailing;
  end

  // WATCHDOG BOUND
  ozp_exp_bound #(
      .BOUND_W(32),
      .POS_W  (POS_W)
  ) u_bound (
      .clk      (clk),
      .rst_n    (rst_n),
      .start    (state_reg == S_PREP),
      .run      (run_reg),
      .modexp   (modexp_reg),
      .r2n      (r2n_reg),
      .window   (window_reg),
      .x_bits   (x_len_reg),
      .words    (words_reg),
      .squares  (squares_reg),
      .odd_part (odd_part_reg),
      .done     (bound_done),
      .bound    (bound_value),
      .top_index(top_index),
      .top_pos  (top_pos)
  );

  // LOAD REQUESTS
  always @(*) begin
    ld_haddr = ptr_n_reg;
    ld_bytes = {words_reg, 3'd0};
    ld_dst   = A_MOD;
    ld_words = len_reg;
    case (ld_index_reg)
      2'd1: begin
        ld_haddr = ptr_a_reg;
        ld_dst   = A_BASE_A;
      end
      2'd2: begin
        if (modexp_reg) begin
          ld_haddr = ptr_x_reg;
          ld_bytes = x_bytes_reg;
          ld_dst   = A_EXP;
          ld_words = x_words_reg;
        end else begin
          ld_haddr = ptr_b_reg;
          ld_dst   = A_BASE_B;
        end
      end
      2'd3: begin
        ld_haddr = ptr_r2n_reg;
        ld_dst   = A_RSQ;
      end
      default: begin
        ld_haddr = ptr_n_reg;
      end
    endcase
  end

  assign ld_req = (state_reg == S_LOAD) & ~fm_stop;

  // ALU REQUESTS
  always @(*) begin
    alu_op  = `OZP_ALU_CHECK;
    alu_len = len_reg;
    alu_arg = {`OZP_ALU_ARG_W{1'b0}};
    alu_x   = A_MOD;
    alu_m   = A_MOD;
    alu_dst = A_TMP0;
    case (state_reg)
      S_RDBL: begin
        alu_op  = `OZP_ALU_RDBL;
        alu_arg = 8'd128 + {1'b0, odd_part_reg};
      end
      S_FINSUB: begin
        alu_op  = `OZP_ALU_FINSUB;
        alu_x   = A_TMP1;
        alu_dst = A_TMP2;
      end
      default: begin
        case (alu_index_reg)
          2'd0: begin
            alu_len = words_reg;
          end
          2'd1: begin
            if (modexp_reg) begin
              alu_len = x_words_reg;
              alu_arg = {2'd0, x_len_reg[5:0]};
              alu_x   = A_EXP;
            end else begin
              alu_op = `OZP_ALU_CMP;
              alu_x  = A_BASE_B;
            end
          end
          2'd2: begin
            alu_op = `OZP_ALU_CMP;
            alu_x  = A_BASE_A;
          end
          default: begin
            alu_op  = `OZP_ALU_NPRIME;
            alu_dst = A_NPRIME;
          end
        endcase
      end
    endcase
  end

  assign alu_state = (state_reg == S_CHECK) | (state_reg == S_RDBL) | (state_reg == S_FINSUB);
  assign alu_req = alu_state & ~alu_sent_reg & ~fm_stop;

  // RESULT STORE
  assign st_req = (state_reg == S_STORE) & ~st_out_reg & ~fm_stop;
  assign st_src = A_TMP2;
  assign st_words = words_reg;
  assign st_haddr = ptr_result_reg;
  assign st_bytes = {words_reg, 3'd0};
  assign rel_req = (state_reg == S_RELEASE) & ~fm_stop;

  // CHAIN PROGRAM
  ozp_exp_prog #(
      .CTX  (CTX),
      .POS_W(POS_W)
  ) u_prog (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (slot_req & slot_grant),
      .active     (state_reg == S_CHAIN),
      .stop       (fm_stop),
      .modexp     (modexp_reg),
      .r2n        (r2n_reg),
      .window     (window_reg),
      .len        (len_reg),
      .squares    (squares_reg),
      .x_bits     (x_len_reg),
      .top_index  (top_index),
      .top_pos    (top_pos),
      .cmd_req    (cmd_req),
      .cmd_data   (cmd_data),
      .cmd_taken  (cmd_taken),
      .program_end(program_end),
      .win_req    (win_req),
      .win_pos    (win_pos),
      .win_taken  (win_taken),
      .win_rsp    (win_rsp),
      .win_bits   (win_bits),
      .win_busy   (win_busy)
  );

  // SLOT AND DRAIN
  assign slot_req = (state_reg == S_SLOT) & ~fm_stop;
  assign flush_req = (state_reg == S_STOP) & slot_own_reg;
  assign drain_clear = (ld_count_reg == 3'd0) & ~st_out_reg & ~alu_sent_reg &
      ~win_busy & ~dma_busy & ~slot_own_reg &
      (~flushed_reg | slot_clear_reg | slot_idle[slot_id_reg]);

  // WATCHDOG AND STATUS OUTPUTS
  assign running = (state_reg >= S_LOAD) && (state_reg <= S_HOLD);
  assign wd_count_en = running & (state_reg != S_SLOT) & ~(alu_state & ~alu_sent_reg) &
      ~alu_wait_reg & ~fm_stop;
  assign wd_req = (state_reg == S_WDOG) & ~fm_stop;
  assign wd_bound = bound_value;
  assign idle = (state_reg == S_IDLE);
  assign done_req = (state_reg == S_DONE);
  assign done_status = status_reg;
  assign seq_drained = (state_reg == S_DRAINED) |
      (fm_stop & ((state_reg == S_IDLE) | (state_reg == S_DONE)));

  // JOB STATE
  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg      <= S_IDLE;
      status_reg     <= `OZP_ST_OK;
      ld_index_reg   <= 2'd0;
      alu_index_reg  <= 2'd0;
      n_size_bad_reg <= 1'b0;
      n_even_reg     <= 1'b0;
      x_zero_reg     <= 1'b0;
      base_bad_reg   <= 1'b0;
    end else begin
      case (state_reg)
        S_IDLE: begin
          if (job_start) begin
            state_reg <= S_DECODE;
          end
        end
        S_DECODE: begin
          status_reg <= check_status;
          state_reg  <= S_PREP;
        end
        S_PREP: begin
          state_reg <= S_BOUND;
        end
        S_BOUND: begin
          if (bound_done) begin
            state_reg <= S_WDOG;
          end
        end
        S_WDOG: begin
          if (wd_taken) begin
            ld_index_reg <= 2'd0;
            state_reg    <= run_reg ? S_LOAD : S_DONE;
          end
        end
        S_LOAD: begin
          if (ld_taken) begin
            ld_index_reg <= ld_index_reg + 1'b1;
            if (ld_index_reg == {1'b1, r2n_reg}) begin
              state_reg <= S_LOAD_WAIT;
            end
          end
        end
        S_LOAD_WAIT: begin
          if ((ld_count_reg == 3'd0) && !ld_taken) begin
            alu_index_reg <= 2'd0;
            if (ld_err_reg) begin
              status_reg <= `OZP_ST_BUS_ERROR;
              state_reg  <= S_DONE;
            end else begin
              state_reg <= S_CHECK;
            end
          end
        end
        S_CHECK: begin
          if (alu_rsp) begin
            alu_index_reg <= alu_index_reg + 1'b1;
            case (alu_index_reg)
              2'd0: begin
                n_size_bad_reg <= ~alu_rsp_flags[`OZP_AF_TOPNZ] | alu_rsp_flags[`OZP_AF_SMALL];
                n_even_reg     <= ~alu_rsp_flags[`OZP_AF_ODD];
              end
              2'd1: begin
                x_zero_reg   <= modexp_reg & alu_rsp_flags[`OZP_AF_ZERO];
                base_bad_reg <= ~modexp_reg & ~alu_rsp_flags[`OZP_AF_LT];
              end
              2'd2: begin
                base_bad_reg <= base_bad_reg | ~alu_rsp_flags[`OZP_AF_LT];
              end
              default: begin
                state_reg <= S_EVAL;
              end
            endcase
          end
        end
        S_EVAL: begin
          // every check has run; the first failure in order gives the status
          if (n_size_bad_reg) begin
            status_reg <= `OZP_ST_BAD_SIZE;
            state_reg  <= S_DONE;
          end else if (n_even_reg) begin
            status_reg <= `OZP_ST_EVEN_MODULUS;
            state_reg  <= S_DONE;
          end else if (x_zero_reg) begin
            status_reg <= `OZP_ST_ZERO_EXPONENT;
            state_reg  <= S_DONE;
          end else if (base_bad_reg) begin
            status_reg <= `OZP_ST_BASE_RANGE;
            state_reg  <= S_DONE;
          end else begin
            state_reg <= r2n_reg ? S_SLOT : S_RDBL;
          end
        end
        S_RDBL: begin
          if (alu_rsp) begin
            state_reg <= S_SLOT;
          end
        end
        S_SLOT: begin
          if (slot_grant) begin
            state_reg <= S_CHAIN;
          end
        end
        S_CHAIN: begin
          if (program_end) begin
            state_reg <= S_CHAIN_WAIT;
          end
        end
        S_CHAIN_WAIT: begin
          if (chain_end_reg) begin
            state_reg <= S_FINSUB;
          end
        end
        S_FINSUB: begin
          if (alu_rsp) begin
            state_reg <= S_RELEASE;
          end
        end
        S_RELEASE: begin
          if (rel_grant) begin
            state_reg <= S_STORE;
          end
        end
        S_STORE: begin
          if (st_rsp) begin
            if (st_rsp_status == `OZP_DST_OK) begin
              status_reg <= `OZP_ST_OK;
              state_reg  <= S_DONE;
            end else if (st_rsp_status == `OZP_DST_BUS) begin
              status_reg <= `OZP_ST_BUS_ERROR;
              state_reg  <= S_DONE;
            end else begin
              // ECC or DROP: the fault manager stops the context and ends the job
              state_reg <= S_HOLD;
            end
          end
        end
        S_HOLD: begin
          // The watchdog still counts here, so a stop that never comes ends the job.
          state_reg <= S_HOLD;
        end
        S_DONE: begin
          if (done_taken) begin
            state_reg <= S_IDLE;
          end
        end
        S_STOP: begin
          if (drain_clear) begin
            state_reg <= S_DRAINED;
          end
        end
        S_DRAINED: begin
          if (fm_end) begin
            status_reg <= fm_end_status;
            state_reg  <= S_DONE;
          end
        end
        default: begin
          state_reg <= S_IDLE;
        end
      endcase

      // stop overrides every state of a job in progress
      if (fm_stop && (state_reg != S_IDLE) && (state_reg != S_DONE) &&
          (state_reg != S_STOP) && (state_reg != S_DRAINED)) begin
        state_reg <= S_STOP;
      end
    end
  end

  // DESCRIPTOR CAPTURE
  always @(posedge clk) begin
    if (!rst_n) begin
      opcode_reg       <= 8'd0;
      flags_reg        <= 8'd0;
      window_field_reg <= 8'd0;
      n_words_reg      <= 16'd0;
      p_words_reg      <= 16'd0;
      q_words_reg      <= 16'd0;
      x_bits_reg       <= 16'd0;
      y_bits_reg       <= 16'd0;
      e_bits_reg       <= 16'd0;
      reserved_reg     <= 1'b0;
      ptr_result_reg   <= {`OZP_AXI_AW{1'b0}};
      ptr_n_reg        <= {`OZP_AXI_AW{1'b0}};
      ptr_a_reg        <= {`OZP_AXI_AW{1'b0}};
      ptr_b_reg        <= {`OZP_AXI_AW{1'b0}};
      ptr_x_reg        <= {`OZP_AXI_AW{1'b0}};
      ptr_r2n_reg      <= {`OZP_AXI_AW{1'b0}};
    end else if (job_start && (state_reg == S_IDLE)) begin
      opcode_reg <= job_desc[`OZP_D_OPCODE];
      flags_reg <= job_desc[`OZP_D_FLAGS];
      window_field_reg <= job_desc[`OZP_D_WINDOW];
      n_words_reg <= job_desc[`OZP_D_NWORDS];
      p_words_reg <= job_desc[`OZP_D_PWORDS];
      q_words_reg <= job_desc[`OZP_D_QWORDS];
      x_bits_reg <= job_desc[`OZP_D_XBITS];
      y_bits_reg <= job_desc[`OZP_D_YBITS];
      e_bits_reg <= job_desc[`OZP_D_EBITS];
      reserved_reg     <= (job_desc[`OZP_D_RSVD0] != 8'd0) ||
          (job_desc[`OZP_D_RSVD1] != 16'd0) || (job_desc[`OZP_D_RSVD2] != 16'd0);
      ptr_result_reg <= job_desc[`OZP_D_PTR_RES];
      ptr_n_reg <= job_desc[`OZP_D_PTR_N];
      ptr_a_reg <= job_desc[`OZP_D_PTR_A];
      ptr_b_reg <= job_desc[`OZP_D_PTR_B];
      ptr_x_reg <= job_desc[`OZP_D_PTR_X];
      ptr_r2n_reg <= job_desc[`OZP_D_PTR_R2N];
    end
  end

  // JOB PARAMETERS
  always @(posedge clk) begin
    if (!rst_n) begin
      run_reg      <= 1'b0;
      modexp_reg   <= 1'b0;
      r2n_reg      <= 1'b0;
      window_reg   <= 3'd1;
      words_reg    <= {LW{1'b0}};
      len_reg      <= {LW{1'b0}};
      x_len_reg    <= {`OZP_BITS_W{1'b0}};
      x_words_reg  <= {LW{1'b0}};
      x_bytes_reg  <= 10'd0;
      squares_reg  <= 4'd0;
      odd_part_reg <= {LW{1'b0}};
    end else if (state_reg == S_DECODE) begin
      // sizes are clamped so that a rejected job still gives a small bound
      run_reg <= run_check;
      modexp_reg <= (opcode_reg == `OZP_OP_MODEXP);
      r2n_reg <= flags_reg[`OZP_FLAG_R2N];
      window_reg <= window_bad ? 3'd1 : window_field_reg[`OZP_WIN_W-1:0];
      words_reg <= run_check ? n_words_reg[LW-1:0] : 7'd1;
      len_reg <= run_check ? n_words_reg[LW-1:0] + 1'b1 : 7'd2;
      x_len_reg    <= (run_check && (opcode_reg == `OZP_OP_MODEXP)) ?
          x_bits_reg[`OZP_BITS_W-1:0] : 13'd1;
      x_words_reg <= x_bits_reg[`OZP_BITS_W-1:6] + {6'd0, (x_bits_reg[5:0] != 6'd0)};
      x_bytes_reg <= x_bits_reg[12:3] + {9'd0, (x_bits_reg[2:0] != 3'd0)};
      squares_reg <= 4'd6 + {1'b0, trailing};
      odd_part_reg <= odd_part;
    end
  end

  // LOADS OUTSTANDING
  always @(posedge clk) begin
    if (!rst_n) begin
      ld_count_reg <= 3'd0;
      ld_err_reg   <= 1'b0;
    end else begin
      if (job_start && (state_reg == S_IDLE)) begin
        ld_err_reg <= 1'b0;
      end else if (ld_rsp && ld_rsp_err) begin
        ld_err_reg <= 1'b1;
      end
      ld_count_reg <= ld_count_reg + {2'd0, (ld_req & ld_taken)} - {2'd0, ld_rsp};
    end
  end

  // ALU AND STORE OUTSTANDING
  always @(posedge clk) begin
    if (!rst_n) begin
      alu_sent_reg <= 1'b0;
      alu_wait_reg <= 1'b0;
      st_out_reg   <= 1'b0;
    end else begin
      if (alu_req && alu_taken) begin
        alu_sent_reg <= 1'b1;
      end else if (alu_rsp) begin
        alu_sent_reg <= 1'b0;
      end
      if (alu_req && alu_taken) begin
        alu_wait_reg <= 1'b1;
      end else if (alu_accept) begin
        alu_wait_reg <= 1'b0;
      end
      if (st_req && st_taken) begin
        st_out_reg <= 1'b1;
      end else if (st_rsp) begin
        st_out_reg <= 1'b0;
      end
    end
  end

  // SLOT OWNERSHIP
  always @(posedge clk) begin
    if (!rst_n) begin
      slot_own_reg   <= 1'b0;
      slot_id_reg    <= 1'b0;
      flushed_reg    <= 1'b0;
      slot_clear_reg <= 1'b0;
      chain_end_reg  <= 1'b0;
    end else begin
      if (slot_req && slot_grant) begin
        slot_own_reg   <= 1'b1;
        slot_id_reg    <= slot_grant_id;
        flushed_reg    <= 1'b0;
        slot_clear_reg <= 1'b0;
        chain_end_reg  <= 1'b0;
      end else if (chain_done) begin
        slot_own_reg  <= 1'b0;
        chain_end_reg <= 1'b1;
      end else if (flush_req && flush_taken) begin
        slot_own_reg <= 1'b0;
        flushed_reg  <= 1'b1;
      end
      // the slot can be handed to another context once clear, so remember it
      if (flushed_reg && !slot_own_reg && slot_idle[slot_id_reg]) begin
        slot_clear_reg <= 1'b1;
      end
      if (job_start && (state_reg == S_IDLE)) begin
        flushed_reg    <= 1'b0;
        slot_clear_reg <= 1'b0;
        chain_end_reg  <= 1'b0;
      end
    end
  end

endmodule
