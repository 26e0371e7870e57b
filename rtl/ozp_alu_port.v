// Store port of the ALU: read issue, write pass and the port register.
`include "ozp_defs.vh"

module ozp_alu_port (
    input  wire                      clk,
    input  wire                      rst_n,
    input  wire                      wipe,
    input  wire                      abort,
    // request, for the first read
    input  wire                      accept,
    input  wire                      req_supported,
    input  wire [ `OZP_ALU_OP_W-1:0] req_op,
    input  wire [    `OZP_CTX_W-1:0] req_ctx,
    input  wire [    `OZP_LEN_W-1:0] req_len,
    input  wire [              11:0] req_x,          // word offsets, the context is req_ctx
    input  wire [              11:0] req_m,
    // accepted operation
    input  wire [ `OZP_ALU_OP_W-1:0] op,
    input  wire                      op_fold,
    input  wire [    `OZP_CTX_W-1:0] ctx,
    input  wire [    `OZP_LEN_W-1:0] len,
    input  wire [              11:0] x_base,
    input  wire [              11:0] y_base,
    input  wire [              11:0] m_base,
    input  wire [              11:0] dst_base,
    input  wire [              11:0] fold_y_base,    // Y - 2 len
    input  wire [               7:0] fold_x_words,   // 2 len, then c and k
    input  wire [               7:0] out_words,
    input  wire                      sel,            // result from region B
    // control
    input  wire                      read_state,
    input  wire                      write_state,
    input  wire                      pass_restart,
    output wire                      read_fire,
    output wire                      read_end,       // the read in the port register ends the pass
    output reg  [               1:0] slot_role,
    output wire                      slot_last,
    output wire [               7:0] read_word,
    output wire [               7:0] read_words,
    output wire                      write_rd_en,
    output wire [               7:0] write_rd_addr,
    input  wire [   `OZP_WORD_W-1:0] buf_rd_data,
    output wire                      write_fire,
    output wire                      write_done,
    // store port
    output wire                      sreq_valid,
    input  wire                      sreq_ready,
    output wire                      sreq_write,
    output wire [  `OZP_SADDR_W-1:0] sreq_addr,
    output wire [   `OZP_WORD_W-1:0] sreq_wdata
);

  localparam WW = `OZP_WORD_W;
  localparam LW = `OZP_LEN_W;
  localparam CW = `OZP_CTX_W;
  localparam OW = `OZP_ALU_OP_W;
  localparam SADDR_W = `OZP_SADDR_W;
  localparam OFFSET_W = SADDR_W - CW;  // {bank, word}
  localparam CNT_W = 8;  // word counts up to 2 len + 2
  localparam BUF_AW = 8;
  localparam [BUF_AW-1:0] REGION_B = 8'd65;

  // OUTPUT QUEUE
  localparam OUT_DEPTH = 4;
  localparam OUT_AW = 2;

  // OPERAND ROLES
  localparam ROLE_W = 2;
  localparam [ROLE_W-1:0] ROLE_X = 2'd0;
  localparam [ROLE_W-1:0] ROLE_Y = 2'd1;
  localparam [ROLE_W-1:0] ROLE_M = 2'd2;

  // OPERATION DECODE
  // Used on op and, for the first read of an operation, on req_op.
  function [1:0] op_slots;
    input [OW-1:0] code;
    begin
      case (code)
        `OZP_ALU_CMP, `OZP_ALU_FINSUB:                   op_slots = 2'd1;
        `OZP_ALU_MODADD, `OZP_ALU_MODSUB, `OZP_ALU_RADD: op_slots = 2'd2;
        default:                                         op_slots = 2'd0;
      endcase
    end
  endfunction

  function [ROLE_W-1:0] op_first_role;
    input [OW-1:0] code;
    begin
      case (code)
        `OZP_ALU_NPRIME, `OZP_ALU_RDBL, `OZP_ALU_FPREP: op_first_role = ROLE_M;
        default:                                        op_first_role = ROLE_X;
      endcase
    end
  endfunction

  // FOLD reads X (2 len words) and then c and k from Y
  function [CNT_W-1:0] op_read_words;
    input [OW-1:0] code;
    input [LW-1:0] length;
    begin
      case (code)
        `OZP_ALU_NPRIME: op_read_words = 8'd1;
        `OZP_ALU_FOLD:   op_read_words = {length, 1'b0} + 8'd2;
        default:         op_read_words = {1'b0, length};
      endcase
    end
  endfunction

  // roles of the reads of a word
  reg  [         1:0] slots;  // store reads per word, minus one
  reg  [  ROLE_W-1:0] role_0;
  reg  [  ROLE_W-1:0] role_1;
  reg  [  ROLE_W-1:0] role_2;

  // read pass
  reg  [         1:0] slot_reg;
  reg  [   CNT_W-1:0] word_reg;
  reg                 word_last_reg;  // word_reg is the last word of the pass
  wire                read_valid;
  wire [  ROLE_W-1:0] req_role;
  wire [OFFSET_W-1:0] req_base;
  wire [         1:0] next_slot;
  wire [   CNT_W-1:0] next_word;
  wire                next_word_last;
  wire                next_fold_y;
  reg  [  ROLE_W-1:0] next_role;
  reg  [OFFSET_W-1:0] next_base;

  // write pass
  reg  [   CNT_W-1:0] wr_issue_reg;
  reg  [   CNT_W-1:0] wr_load_reg;  // words moved to the port register
  reg  [   CNT_W-1:0] wr_done_reg;
  reg                 rd_pending_reg;
  wire                out_unused_ready;  // the read credit keeps the queue from filling
  wire                out_valid;
  wire [      WW-1:0] out_data;
  wire [    OUT_AW:0] out_count;
  wire                head_free;
  wire                head_bypass;
  wire                head_load;
  wire [    OUT_AW:0] queued;

  // store port register
  reg                 port_valid_reg;
  reg                 port_write_reg;
  reg  [ SADDR_W-1:0] port_addr_reg;
  reg  [      WW-1:0] port_wdata_reg;

  // ROLES
  always @(*) begin
    slots  = op_slots(op);
    role_0 = op_first_role(op);
    role_1 = ROLE_M;
    role_2 = ROLE_M;
    case (op)
      `OZP_ALU_MODADD, `OZP_ALU_MODSUB, `OZP_ALU_RADD: role_1 = ROLE_Y;
      default: ;
    endcase
  end

  assign read_words = op_read_words(op, len);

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
      ROLE_X:  next_base = x_base;
      ROLE_Y:  next_base = op_fold ? fold_y_base : y_base;
      default: next_base = m_base;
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
      if (!read_state) begin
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


  // buffer reads of the write pass
  assign write_rd_en = write_state && (wr_issue_reg != out_words)
      && ({1'b0, queued} + {2'b0, rd_pending_reg} < OUT_DEPTH);
  assign write_rd_addr = (sel ? REGION_B : {BUF_AW{1'b0}}) + wr_issue_reg;
  assign write_done = (wr_done_reg == out_words);

  // WRITE PASS
  // The port register is the head of the output queue. A word read from the
  // buffer goes straight into it when it is free and the queue is empty, so
  // the first write leaves two cycles after the first buffer read.
  assign head_free   = write_state && (!port_valid_reg || write_fire);
  assign head_bypass = head_free && !out_valid && rd_pending_reg;
  assign head_load   = head_free && (out_valid || rd_pending_reg);
  assign queued      = out_count + {{OUT_AW{1'b0}}, port_valid_reg && port_write_reg};

  always @(posedge clk) begin
    if (!rst_n) begin
      wr_issue_reg   <= {CNT_W{1'b0}};
      wr_load_reg    <= {CNT_W{1'b0}};
      wr_done_reg    <= {CNT_W{1'b0}};
      rd_pending_reg <= 1'b0;
    end else if (!write_state) begin
      wr_issue_reg   <= {CNT_W{1'b0}};
      wr_load_reg    <= {CNT_W{1'b0}};
      wr_done_reg    <= {CNT_W{1'b0}};
      rd_pending_reg <= 1'b0;
    end else begin
      rd_pending_reg <= write_rd_en;
      if (write_rd_en) wr_issue_reg <= wr_issue_reg + 1'b1;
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
      port_addr_reg  <= {ctx, m_base};
    end else if (read_fire) begin
      port_valid_reg <= !read_end;
      port_addr_reg  <= {ctx, next_base + {{(OFFSET_W - CNT_W) {1'b0}}, next_word}};
    end else if (head_free) begin
      port_valid_reg <= head_load;
      port_write_reg <= head_load;
      port_addr_reg  <= {ctx, dst_base + {{(OFFSET_W - CNT_W) {1'b0}}, wr_load_reg}};
      if (out_valid) port_wdata_reg <= out_data;
      else if (rd_pending_reg) port_wdata_reg <= buf_rd_data;
      else port_wdata_reg <= {WW{1'b0}};
    end
  end

  assign sreq_valid = port_valid_reg;
  assign sreq_write = port_write_reg;
  assign sreq_addr  = port_addr_reg;
  assign sreq_wdata = port_wdata_reg;

  assign read_word = word_reg;

endmodule
