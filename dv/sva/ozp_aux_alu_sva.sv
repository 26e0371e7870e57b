// Bound checker for ozp_aux_alu.
module ozp_aux_alu_sva (
    input logic        clk,
    input logic        rst_n,
    input logic        req_valid,
    input logic        req_ready,
    input logic        rsp_valid,
    input logic        sreq_valid,
    input logic        sreq_ready,
    input logic        sreq_write,
    input logic [13:0] sreq_addr,
    input logic [63:0] sreq_wdata,
    input logic        srsp_valid,
    input logic [3:0]  state_reg,
    input logic [6:0]  len_reg,
    input logic [1:0]  ctx_reg,
    input logic [11:0] x_reg,
    input logic [11:0] y_reg,
    input logic [11:0] m_reg,
    input logic [11:0] dst_reg,
    input logic [11:0] fold_y_base_reg,
    input logic        op_fold,
    input logic [1:0]  slot_role,
    input logic [7:0]  word_reg,
    input logic [7:0]  read_words,
    input logic [3:0]  ctx_stop,
    input logic        owned_reg
);

  localparam logic [3:0] ST_IDLE = 4'd0;
  localparam logic [3:0] ST_READ = 4'd1;
  localparam logic [3:0] ST_CHECK = 4'd5;
  localparam logic [3:0] ST_WRITE = 4'd4;
  localparam logic [3:0] ST_RESP = 4'd6;
  localparam logic [3:0] ST_ZERO = 4'd7;
  localparam int STOP_ANSWER = 16;  // a presented store request waits for its grant first
  localparam logic [1:0] ROLE_X = 2'd0;
  localparam logic [1:0] ROLE_Y = 2'd1;

  logic [11:0] read_base;

  // SUBMODULE STATE
  // Read through the submodule instances of the bound ALU.
  logic rd_pending_reg;
  logic out_unused_ready;
  logic word_last_reg;
  logic [7:0] wr_done_reg;
  logic sb_valid_reg;
  logic hold_valid_reg;
  logic doubling;
  logic sa_valid_reg;
  logic [7:0] sa_word_reg;
  logic [63:0] sa_r1_reg;
  logic [63:0] sa_x_reg;
  logic [63:0] sa_m_reg;
  logic [63:0] tup_x_reg;
  logic [63:0] tup_y_reg;
  logic [63:0] tup_m_reg;
  logic [63:0] tup_a_reg;
  logic [63:0] tup_b_reg;
  logic [63:0] sb_a_reg;
  logic [63:0] sb_b_reg;
  logic [63:0] hold_reg;
  logic [2:0] pass_step_reg;
  assign sb_valid_reg = u_datapath.sb_valid_reg;
  assign hold_valid_reg = u_datapath.hold_valid_reg;
  assign doubling = u_datapath.doubling;
  assign sa_valid_reg = u_datapath.sa_valid_reg;
  assign sa_word_reg = u_datapath.sa_word_reg;
  assign sa_r1_reg = u_datapath.sa_r1_reg;
  assign sa_x_reg = u_datapath.sa_x_reg;
  assign sa_m_reg = u_datapath.sa_m_reg;
  assign tup_x_reg = u_datapath.tup_x_reg;
  assign tup_y_reg = u_datapath.tup_y_reg;
  assign tup_m_reg = u_datapath.tup_m_reg;
  assign tup_a_reg = u_datapath.tup_a_reg;
  assign tup_b_reg = u_datapath.tup_b_reg;
  assign sb_a_reg = u_datapath.sb_a_reg;
  assign sb_b_reg = u_datapath.sb_b_reg;
  assign hold_reg = u_datapath.hold_reg;
  assign pass_step_reg = u_residue.pass_step_reg;
  assign rd_pending_reg = u_port.rd_pending_reg;
  assign out_unused_ready = u_port.out_unused_ready;
  assign word_last_reg = u_port.word_last_reg;
  assign wr_done_reg = u_port.wr_done_reg;

  assign read_base = (slot_role == ROLE_X) ? x_reg
      : (slot_role == ROLE_Y) ? (op_fold ? fold_y_base_reg : y_reg) : m_reg;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // STORE PORT HANDSHAKE
  a_sreq_stable: assert property (sreq_valid && !sreq_ready |=> sreq_valid && $stable(sreq_write)
                                  && $stable(sreq_addr) && (!sreq_write || $stable(sreq_wdata)));
  a_srsp_latency: assert property (srsp_valid |-> $past(sreq_valid && sreq_ready && !sreq_write, 3));
  a_read_answered: assert property (sreq_valid && sreq_ready && !sreq_write |-> ##3 srsp_valid);

  // STORE PORT REGISTER AGAINST THE PASS COUNTERS
  a_port_read: assert property (sreq_valid && !sreq_write |-> state_reg == ST_READ
                                && sreq_addr == {ctx_reg, read_base + 12'(word_reg)}
                                && sreq_wdata == '0);
  a_port_write: assert property (sreq_valid && sreq_write |-> state_reg == ST_WRITE
                                 && sreq_addr == {ctx_reg, dst_reg + 12'(wr_done_reg)});
  a_last_word: assert property (sreq_valid && !sreq_write
                                |-> word_last_reg == (word_reg == read_words - 8'd1));

  // OWNERSHIP AND STOP
  // An operation is owned from its accept to its answer, and the answer to a
  // stopped owner comes within STOP_ANSWER cycles.
  logic [4:0] stop_wait_reg;

  always_ff @(posedge clk) begin
    if (!rst_n || rsp_valid || !(owned_reg && ctx_stop[ctx_reg])) stop_wait_reg <= '0;
    else if (stop_wait_reg != 5'h1f) stop_wait_reg <= stop_wait_reg + 5'd1;
  end

  a_owned_busy: assert property (owned_reg |-> state_reg != ST_IDLE && state_reg != ST_ZERO);
  a_busy_owned: assert property (state_reg != ST_IDLE && state_reg != ST_ZERO && state_reg != ST_RESP
                                 |-> owned_reg);
  a_stop_answered: assert property (stop_wait_reg < 5'(STOP_ANSWER));

  // REQUEST AND RESPONSE
  a_rsp_pulse: assert property (rsp_valid |=> !rsp_valid);
  a_busy_after_accept: assert property (req_valid && req_ready |=> !req_ready);
  a_no_store_idle: assert property (req_ready |-> !sreq_valid);

  // BUFFER AND OUTPUT QUEUE
  a_write_port: assert property (!(sb_valid_reg && hold_valid_reg));
  a_queue_room: assert property (rd_pending_reg |-> out_unused_ready);

  // OPERAND REGISTERS WIPED BEFORE THE NEXT REQUEST
  a_idle_wiped: assert property (state_reg == ST_IDLE |-> tup_x_reg == '0 && tup_y_reg == '0
                                 && tup_m_reg == '0 && tup_a_reg == '0 && tup_b_reg == '0
                                 && sa_r1_reg == '0 && sa_x_reg == '0 && sa_m_reg == '0
                                 && sb_a_reg == '0 && sb_b_reg == '0 && hold_reg == '0);

  // RDBL: the doubled value fits len words
  // RDBL: the pass check is done with the shared fold registers before CHECK
  a_rdbl_pass_fold: assert property (pass_step_reg != 3'd0 |-> state_reg != ST_CHECK);
  a_rdbl_top: assert property (doubling && sa_valid_reg && (sa_word_reg == {1'b0, len_reg} - 8'd1) |-> !sa_r1_reg[63]);

endmodule

bind ozp_aux_alu ozp_aux_alu_sva u_sva (.*);
