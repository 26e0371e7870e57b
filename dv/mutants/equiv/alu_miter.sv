`include "ozp_defs.vh"

// ALU against its mutant. MUTANT names the row: 21 (len_reg reset value) or 22
// (tag0_last_reg reset value, with the store answering each read exactly three
// cycles after its handshake and at no other time).
module alu_miter #(
    parameter MUTANT = 21
) (
    input wire clk,
    input wire rst_n,
    input wire req_valid,
    input wire [`OZP_ALU_OP_W-1:0] req_op,
    input wire [`OZP_CTX_W-1:0] req_ctx,
    input wire [`OZP_LEN_W-1:0] req_len,
    input wire [`OZP_ALU_ARG_W-1:0] req_arg,
    input wire [`OZP_SADDR_W-1:0] req_x,
    input wire [`OZP_SADDR_W-1:0] req_y,
    input wire [`OZP_SADDR_W-1:0] req_m,
    input wire [`OZP_SADDR_W-1:0] req_dst,
    input wire sreq_ready,
    input wire srsp_valid,
    input wire [`OZP_WORD_W-1:0] srsp_data,
    input wire srsp_ded,
    input wire [`OZP_NUM_CTX-1:0] ctx_stop
);

  reg first_reg = 1'b1;
  reg accepted_reg = 1'b0;  // a request was accepted since the last reset
  reg [2:0] pending_reg = 3'd0;  // read handshakes of the last three cycles

  wire gold_req_ready;
  wire gold_rsp_valid;
  wire [`OZP_CTX_W-1:0] gold_rsp_ctx;
  wire [`OZP_AF_W-1:0] gold_rsp_flags;
  wire gold_rsp_det;
  wire gold_sreq_valid;
  wire gold_sreq_write;
  wire [`OZP_SADDR_W-1:0] gold_sreq_addr;
  wire [`OZP_WORD_W-1:0] gold_sreq_wdata;
  wire gate_req_ready;
  wire gate_rsp_valid;
  wire [`OZP_CTX_W-1:0] gate_rsp_ctx;
  wire [`OZP_AF_W-1:0] gate_rsp_flags;
  wire gate_rsp_det;
  wire gate_sreq_valid;
  wire gate_sreq_write;
  wire [`OZP_SADDR_W-1:0] gate_sreq_addr;
  wire [`OZP_WORD_W-1:0] gate_sreq_wdata;
  wire gold_read;
  wire store_valid;

  always @(posedge clk) begin
    first_reg <= 1'b0;
    accepted_reg <= rst_n && (accepted_reg || (req_valid && gold_req_ready));
    pending_reg <= rst_n ? {pending_reg[1:0], gold_read} : 3'd0;
  end

  always @(*) begin
    if (first_reg) begin
      assume (!rst_n);
    end
  end

  // STORE PORT
  assign gold_read   = gold_sreq_valid && sreq_ready && !gold_sreq_write;
  assign store_valid = (MUTANT == 22) ? pending_reg[2] : srsp_valid;

  ozp_aux_alu u_gold (
      .clk       (clk),
      .rst_n     (rst_n),
      .req_valid (req_valid),
      .req_ready (gold_req_ready),
      .req_op    (req_op),
      .req_ctx   (req_ctx),
      .req_len   (req_len),
      .req_arg   (req_arg),
      .req_x     (req_x),
      .req_y     (req_y),
      .req_m     (req_m),
      .req_dst   (req_dst),
      .ctx_stop  (ctx_stop),
      .rsp_valid (gold_rsp_valid),
      .rsp_ctx   (gold_rsp_ctx),
      .rsp_flags (gold_rsp_flags),
      .rsp_det   (gold_rsp_det),
      .sreq_valid(gold_sreq_valid),
      .sreq_ready(sreq_ready),
      .sreq_write(gold_sreq_write),
      .sreq_addr (gold_sreq_addr),
      .sreq_wdata(gold_sreq_wdata),
      .srsp_valid(store_valid),
      .srsp_data (srsp_data),
      .srsp_ded  (srsp_ded)
  );

  ozp_aux_alu_mutant u_gate (
      .clk       (clk),
      .rst_n     (rst_n),
      .req_valid (req_valid),
      .req_ready (gate_req_ready),
      .req_op    (req_op),
      .req_ctx   (req_ctx),
      .req_len   (req_len),
      .req_arg   (req_arg),
      .req_x     (req_x),
      .req_y     (req_y),
      .req_m     (req_m),
      .req_dst   (req_dst),
      .ctx_stop  (ctx_stop),
      .rsp_valid (gate_rsp_valid),
      .rsp_ctx   (gate_rsp_ctx),
      .rsp_flags (gate_rsp_flags),
      .rsp_det   (gate_rsp_det),
      .sreq_valid(gate_sreq_valid),
      .sreq_ready(sreq_ready),
      .sreq_write(gate_sreq_write),
      .sreq_addr (gate_sreq_addr),
      .sreq_wdata(gate_sreq_wdata),
      .srsp_valid(store_valid),
      .srsp_data (srsp_data),
      .srsp_ded  (srsp_ded)
  );

  // SUBMODULE OUTPUTS
  // The arithmetic units, the RAM and the FIFO are port-only stubs, and the
  // other submodules are read as they are. The stub outputs are equal in
  // both copies as long as their inputs are, which is asserted below.
  always @(*) begin
    assume (u_gold.buf_rd_data == u_gate.buf_rd_data);
    assume (u_gold.u_port.out_unused_ready == u_gate.u_port.out_unused_ready);
    assume (u_gold.u_port.out_valid == u_gate.u_port.out_valid);
    assume (u_gold.u_port.out_data == u_gate.u_port.out_data);
    assume (u_gold.u_port.out_count == u_gate.u_port.out_count);
    assume (u_gold.mul_product == u_gate.mul_product);
    assume (u_gold.mul_a_held == u_gate.mul_a_held);
    assume (u_gold.fp_k == u_gate.fp_k);
    assume (u_gold.fp_c == u_gate.fp_c);
    assume (u_gold.fp_foldok == u_gate.fp_foldok);
    assume (u_gold.np_done == u_gate.np_done);
    assume (u_gold.np_result == u_gate.np_result);
    assume (u_gold.np_mul_a == u_gate.np_mul_a);
    assume (u_gold.np_mul_b == u_gate.np_mul_b);
    assume (u_gold.fold_done == u_gate.fold_done);
    assume (u_gold.fold_rd_en == u_gate.fold_rd_en);
    assume (u_gold.fold_rd_addr == u_gate.fold_rd_addr);
    assume (u_gold.fold_wr_en == u_gate.fold_wr_en);
    assume (u_gold.fold_wr_addr == u_gate.fold_wr_addr);
    assume (u_gold.fold_wr_data == u_gate.fold_wr_data);
    assume (u_gold.fold_mul_a == u_gate.fold_mul_a);
    assume (u_gold.fold_mul_b == u_gate.fold_mul_b);
    assume (u_gold.fold_qm_res == u_gate.fold_qm_res);
    assume (u_gold.fold_range_bad == u_gate.fold_range_bad);
  end

  // OUTPUTS AND SUBMODULE INPUTS AFTER THE FIRST RESET
  always @(*) begin
    if (!first_reg) begin
      assert (gold_req_ready == gate_req_ready);
      assert (gold_rsp_valid == gate_rsp_valid);
      assert (gold_rsp_ctx == gate_rsp_ctx);
      assert (gold_rsp_flags == gate_rsp_flags);
      assert (gold_rsp_det == gate_rsp_det);
      assert (gold_sreq_valid == gate_sreq_valid);
      assert (gold_sreq_write == gate_sreq_write);
      assert (gold_sreq_addr == gate_sreq_addr);
      assert (gold_sreq_wdata == gate_sreq_wdata);
      assert (u_gold.buf_rd_en == u_gate.buf_rd_en);
      assert (u_gold.buf_rd_addr == u_gate.buf_rd_addr);
      assert (u_gold.mul_a == u_gate.mul_a);
      assert (u_gold.mul_b == u_gate.mul_b);
      assert (u_gold.np_run == u_gate.np_run);
      assert (u_gold.wipe == u_gate.wipe);
      assert (u_gold.fold_start == u_gate.fold_start);
      assert (u_gold.op_fprep == u_gate.op_fprep);
      assert (u_gold.tuple_first == u_gate.tuple_first);
      // the fold engine samples len, c and k only at start
      assert (!u_gold.fold_start || (u_gold.len_reg == u_gate.len_reg));
    end
  end

  // INDUCTION INVARIANT
  // For M21, len_reg keeps its reset value until the first accept, and until
  // then the ALU only wipes its buffer or waits with COPY as its operation and
  // owns none. For M22, the copies differ only in the last bits of tag stages
  // that carry no read.
  always @(*) begin
    if (!first_reg) begin
      assert (u_gold.state_reg == u_gate.state_reg);
      assert (u_gold.state_last_reg == u_gate.state_last_reg);
      assert (u_gold.dwell_reg == u_gate.dwell_reg);
      assert (u_gold.owned_reg == u_gate.owned_reg);
      assert (u_gold.abort_reg == u_gate.abort_reg);
      assert (u_gold.op_reg == u_gate.op_reg);
      assert (u_gold.op_hot_reg == u_gate.op_hot_reg);
      assert (u_gold.ctx_reg == u_gate.ctx_reg);
      assert (u_gold.arg_reg == u_gate.arg_reg);
      assert (u_gold.x_reg == u_gate.x_reg);
      assert (u_gold.y_reg == u_gate.y_reg);
      assert (u_gold.m_reg == u_gate.m_reg);
      assert (u_gold.dst_reg == u_gate.dst_reg);
      assert (u_gold.top_mask_reg == u_gate.top_mask_reg);
      assert (u_gold.supported_reg == u_gate.supported_reg);
      assert (u_gold.u_port.slot_reg == u_gate.u_port.slot_reg);
      assert (u_gold.word_reg == u_gate.word_reg);
      assert (u_gold.u_port.word_last_reg == u_gate.u_port.word_last_reg);
      assert (u_gold.pass_reg == u_gate.pass_reg);
      assert (u_gold.drain_reg == u_gate.drain_reg);
      assert (u_gold.tag0_valid_reg == u_gate.tag0_valid_reg);
      assert (u_gold.tag0_role_reg == u_gate.tag0_role_reg);
      assert (u_gold.tag0_word_reg == u_gate.tag0_word_reg);
      assert (u_gold.tag1_valid_reg == u_gate.tag1_valid_reg);
      assert (u_gold.tag1_role_reg == u_gate.tag1_role_reg);
      assert (u_gold.tag1_word_reg == u_gate.tag1_word_reg);
      assert (u_gold.tag2_role_reg == u_gate.tag2_role_reg);
      assert (u_gold.tag2_word_reg == u_gate.tag2_word_reg);
      assert (u_gold.u_datapath.tup_valid_reg == u_gate.u_datapath.tup_valid_reg);
      assert (u_gold.u_datapath.tup_word_reg == u_gate.u_datapath.tup_word_reg);
      assert (u_gold.u_datapath.tup_x_reg == u_gate.u_datapath.tup_x_reg);
      assert (u_gold.u_datapath.tup_y_reg == u_gate.u_datapath.tup_y_reg);
      assert (u_gold.u_datapath.tup_m_reg == u_gate.u_datapath.tup_m_reg);
      assert (u_gold.u_datapath.tup_a_reg == u_gate.u_datapath.tup_a_reg);
      assert (u_gold.u_datapath.tup_b_reg == u_gate.u_datapath.tup_b_reg);
      assert (u_gold.u_datapath.tup_first_reg == u_gate.u_datapath.tup_first_reg);
      assert (u_gold.u_datapath.carry1_reg == u_gate.u_datapath.carry1_reg);
      assert (u_gold.u_datapath.sel_prev_reg == u_gate.u_datapath.sel_prev_reg);
      assert (u_gold.u_datapath.flag_zero_reg == u_gate.u_datapath.flag_zero_reg);
      assert (u_gold.u_datapath.flag_odd_reg == u_gate.u_datapath.flag_odd_reg);
      assert (u_gold.u_datapath.flag_topnz_reg == u_gate.u_datapath.flag_topnz_reg);
      assert (u_gold.u_datapath.flag_low_small_reg == u_gate.u_datapath.flag_low_small_reg);
      assert (u_gold.u_datapath.flag_high_zero_reg == u_gate.u_datapath.flag_high_zero_reg);
      assert (u_gold.u_datapath.flag_eq_reg == u_gate.u_datapath.flag_eq_reg);
      assert (u_gold.u_datapath.sa_valid_reg == u_gate.u_datapath.sa_valid_reg);
      assert (u_gold.u_datapath.sa_word_reg == u_gate.u_datapath.sa_word_reg);
      assert (u_gold.u_datapath.sa_first_reg == u_gate.u_datapath.sa_first_reg);
      assert (u_gold.u_datapath.sa_r1_reg == u_gate.u_datapath.sa_r1_reg);
      assert (u_gold.u_datapath.sa_x_reg == u_gate.u_datapath.sa_x_reg);
      assert (u_gold.u_datapath.sa_m_reg == u_gate.u_datapath.sa_m_reg);
      assert (u_gold.u_datapath.sa_res_x_reg == u_gate.u_datapath.sa_res_x_reg);
      assert (u_gold.u_datapath.sa_res_y_reg == u_gate.u_datapath.sa_res_y_reg);
      assert (u_gold.u_datapath.sa_res_m_reg == u_gate.u_datapath.sa_res_m_reg);
      assert (u_gold.u_datapath.carry2_reg == u_gate.u_datapath.carry2_reg);
      assert (u_gold.u_datapath.top_bit_reg == u_gate.u_datapath.top_bit_reg);
      assert (u_gold.u_datapath.m_top_reg == u_gate.u_datapath.m_top_reg);
      assert (u_gold.u_datapath.acc_in_reg == u_gate.u_datapath.acc_in_reg);
      assert (u_gold.u_datapath.acc_m_reg == u_gate.u_datapath.acc_m_reg);
      assert (u_gold.u_datapath.sb_valid_reg == u_gate.u_datapath.sb_valid_reg);
      assert (u_gold.u_datapath.sb_word_reg == u_gate.u_datapath.sb_word_reg);
      assert (u_gold.u_datapath.sb_a_reg == u_gate.u_datapath.sb_a_reg);
      assert (u_gold.u_datapath.sb_b_reg == u_gate.u_datapath.sb_b_reg);
      assert (u_gold.u_datapath.sb_two_reg == u_gate.u_datapath.sb_two_reg);
      assert (u_gold.u_datapath.hold_valid_reg == u_gate.u_datapath.hold_valid_reg);
      assert (u_gold.u_datapath.hold_word_reg == u_gate.u_datapath.hold_word_reg);
      assert (u_gold.u_datapath.hold_reg == u_gate.u_datapath.hold_reg);
      assert (u_gold.u_buffer.zero_reg == u_gate.u_buffer.zero_reg);
      assert (u_gold.u_buffer.dirty_reg == u_gate.u_buffer.dirty_reg);
      assert (u_gold.u_buffer.dirty_top_reg == u_gate.u_buffer.dirty_top_reg);
      assert (u_gold.u_buffer.zero_copy_reg == u_gate.u_buffer.zero_copy_reg);
      assert (u_gold.u_buffer.dirty_copy_reg == u_gate.u_buffer.dirty_copy_reg);
      assert (u_gold.u_buffer.dirty_top_copy_reg == u_gate.u_buffer.dirty_top_copy_reg);
      assert (u_gold.u_buffer.buf_wr_en_reg == u_gate.u_buffer.buf_wr_en_reg);
      assert (u_gold.u_buffer.buf_wr_addr_reg == u_gate.u_buffer.buf_wr_addr_reg);
      assert (u_gold.u_buffer.buf_wr_data_reg == u_gate.u_buffer.buf_wr_data_reg);
      assert (u_gold.np_written_reg == u_gate.np_written_reg);
      assert (u_gold.fold_y_base_reg == u_gate.fold_y_base_reg);
      assert (u_gold.u_datapath.fold_c_reg == u_gate.u_datapath.fold_c_reg);
      assert (u_gold.u_datapath.fold_k_reg == u_gate.u_datapath.fold_k_reg);
      assert (u_gold.u_datapath.fold_arg_bad_reg == u_gate.u_datapath.fold_arg_bad_reg);
      assert (u_gold.u_datapath.sel_reg == u_gate.u_datapath.sel_reg);
      assert (u_gold.u_port.wr_issue_reg == u_gate.u_port.wr_issue_reg);
      assert (u_gold.u_port.wr_load_reg == u_gate.u_port.wr_load_reg);
      assert (u_gold.u_port.wr_done_reg == u_gate.u_port.wr_done_reg);
      assert (u_gold.u_port.rd_pending_reg == u_gate.u_port.rd_pending_reg);
      assert (u_gold.u_port.port_valid_reg == u_gate.u_port.port_valid_reg);
      assert (u_gold.u_port.port_write_reg == u_gate.u_port.port_write_reg);
      assert (u_gold.u_port.port_addr_reg == u_gate.u_port.port_addr_reg);
      assert (u_gold.u_port.port_wdata_reg == u_gate.u_port.port_wdata_reg);
      assert (u_gold.u_residue.out_word_valid_reg == u_gate.u_residue.out_word_valid_reg);
      assert (u_gold.u_residue.out_word_reg == u_gate.u_residue.out_word_reg);
      assert (u_gold.u_residue.out_digits_valid_reg == u_gate.u_residue.out_digits_valid_reg);
      assert (u_gold.u_residue.out_digits_reg == u_gate.u_residue.out_digits_reg);
      assert (u_gold.u_residue.acc_out_reg == u_gate.u_residue.acc_out_reg);
      assert (u_gold.check_reg == u_gate.check_reg);
      assert (u_gold.u_residue.fold_in_reg == u_gate.u_residue.fold_in_reg);
      assert (u_gold.u_residue.fold_m_reg == u_gate.u_residue.fold_m_reg);
      assert (u_gold.u_residue.fold_out_reg == u_gate.u_residue.fold_out_reg);
      assert (u_gold.u_residue.expected_reg == u_gate.u_residue.expected_reg);
      assert (u_gold.u_residue.det_reg == u_gate.u_residue.det_reg);
      assert (u_gold.u_residue.pass_step_reg == u_gate.u_residue.pass_step_reg);
      assert (u_gold.u_residue.pass_q_reg == u_gate.u_residue.pass_q_reg);
      assert (u_gold.u_residue.pass_final_reg == u_gate.u_residue.pass_final_reg);
      assert (u_gold.u_residue.pass_diff_reg == u_gate.u_residue.pass_diff_reg);
      assert (u_gold.u_residue.pass_expected_reg == u_gate.u_residue.pass_expected_reg);
      assert (u_gold.u_residue.pass_det_reg == u_gate.u_residue.pass_det_reg);
      // A read is presented only in a read pass of a supported operation,
      // so none is accepted while the tags are wiped.
      assert (!u_gold.u_port.port_valid_reg || u_gold.u_port.port_write_reg
              || ((u_gold.state_reg == 4'd1) && u_gold.supported_reg));
      assert ((u_gold.state_reg != 4'd2) || u_gold.supported_reg);
      assert (u_gold.op_hot_reg == (11'd1 << u_gold.op_reg));
      if (MUTANT == 22) begin
        assert (u_gold.len_reg == u_gate.len_reg);
        assert ((u_gold.tag0_last_reg == u_gate.tag0_last_reg) || !pending_reg[0]);
        assert ((u_gold.tag1_last_reg == u_gate.tag1_last_reg) || !pending_reg[1]);
        assert ((u_gold.tag2_last_reg == u_gate.tag2_last_reg) || !pending_reg[2]);
      end else begin
        assert (u_gold.tag0_last_reg == u_gate.tag0_last_reg);
        assert (u_gold.tag1_last_reg == u_gate.tag1_last_reg);
        assert (u_gold.tag2_last_reg == u_gate.tag2_last_reg);
        assert (accepted_reg ? (u_gold.len_reg == u_gate.len_reg)
                               : ((u_gold.len_reg == 7'd0) && (u_gate.len_reg == 7'h7f)
                                  && ((u_gold.state_reg == 4'd7) || (u_gold.state_reg == 4'd0))
                                  && !u_gold.owned_reg
                                  && (u_gold.op_reg == `OZP_ALU_COPY)
                                  && (u_gold.op_hot_reg == (11'd1 << `OZP_ALU_COPY))
                                  && (u_gold.word_reg == 8'd0)
                                  && (u_gold.tag0_word_reg == 8'd0) && (u_gold.tag1_word_reg == 8'd0)
                                  && (u_gold.tag2_word_reg == 8'd0) && (u_gold.u_datapath.tup_word_reg == 8'd0)
                                  && (u_gold.pass_reg == 8'd0)));
      end
    end
  end

endmodule
