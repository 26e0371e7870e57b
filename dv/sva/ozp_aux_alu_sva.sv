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
    input logic        sb_valid_reg,
    input logic        hold_valid_reg,
    input logic        rd_pending_reg,
    input logic        out_unused_ready,
    input logic [2:0]  state_reg,
    input logic        doubling,
    input logic        sa_valid_reg,
    input logic [6:0]  sa_word_reg,
    input logic [6:0]  len_reg,
    input logic [63:0] sa_r1_reg
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // STORE PORT HANDSHAKE
  a_sreq_stable: assert property (sreq_valid && !sreq_ready |=> sreq_valid && $stable(sreq_write)
                                  && $stable(sreq_addr) && (!sreq_write || $stable(sreq_wdata)));
  a_srsp_latency: assert property (srsp_valid |-> $past(sreq_valid && sreq_ready && !sreq_write, 3));
  a_read_answered: assert property (sreq_valid && sreq_ready && !sreq_write |-> ##3 srsp_valid);

  // REQUEST AND RESPONSE
  a_rsp_pulse: assert property (rsp_valid |=> !rsp_valid);
  a_busy_after_accept: assert property (req_valid && req_ready |=> !req_ready);
  a_no_store_idle: assert property (req_ready |-> !sreq_valid);

  // BUFFER AND OUTPUT QUEUE
  a_write_port: assert property (!(sb_valid_reg && hold_valid_reg));
  a_queue_room: assert property (rd_pending_reg |-> out_unused_ready);

  // RDBL: the doubled value fits len words
  a_rdbl_top: assert property (doubling && sa_valid_reg && (sa_word_reg == len_reg - 7'd1) |-> !sa_r1_reg[63]);

endmodule

bind ozp_aux_alu ozp_aux_alu_sva u_sva (.*);
