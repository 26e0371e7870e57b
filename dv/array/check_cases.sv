// Single flips for the array's detection cases, steered from the testbench through DPI.
module ozp_check_cases (
    input wire clk,
    input wire rst_n
);

  // Flip points, named by index from the testbench
  localparam POINT_RESULT_WORD = 0;  // slot 0 result buffer word, index {parity, word}
  localparam POINT_HEAD_VALID = 1;  // wrap output valid register
  localparam POINT_READ_POINTER = 2;  // wrap FIFO read pointer, bits in mask

  import "DPI-C" function int ozp_check_case_poll(
    input  longint slot_state,
    input  longint wrap_state,
    output longint mask,
    output int     index
  );

  longint slot_state;
  longint wrap_state;
  longint mask;
  int     index;
  int     point;

  // Sampled in the low half of the clock, so a flip holds for the rest of the
  // cycle and the register's own logic takes over at the next edge.
  always @(negedge clk) begin
    if (rst_n) begin
      slot_state = 0;
      slot_state[0] = ozp_mont_array.g_slot[0].u_slot.wr_busy_reg;
      slot_state[1] = ozp_mont_array.g_slot[0].u_slot.wr_parity_reg;
      slot_state[2] = ozp_mont_array.g_slot[0].u_slot.wr_plain_reg;
      slot_state[15:8] = ozp_mont_array.g_slot[0].u_slot.wr_idx_reg;
      slot_state[23:16] = ozp_mont_array.g_slot[0].u_slot.wr_total_reg;
      wrap_state = 0;
      wrap_state[0] = ozp_mont_array.u_wrap.out_valid_reg;
      wrap_state[1] = ozp_mont_array.u_wrap.out_first_reg;
      wrap_state[2] = ozp_mont_array.u_wrap.out_last_reg;
      wrap_state[3] = ozp_mont_array.u_wrap.out_slot_reg;
      wrap_state[4] = ozp_mont_array.u_wrap.cut_out_valid;
      wrap_state[15:8] = ozp_mont_array.u_wrap.wr_ptr_reg;
      wrap_state[23:16] = ozp_mont_array.u_wrap.rd_ptr_reg;
      point = ozp_check_case_poll(slot_state, wrap_state, mask, index);
      case (point)
        POINT_RESULT_WORD: begin
          // The wrapper checker's shadow copy flips with the macro, because
          // the flip stands for an upset that no write explains.
          ozp_mont_array.g_slot[0].u_slot.u_result_high.u_ram_2p_chk.shadow[index[7:0]] =
              ozp_mont_array.g_slot[0].u_slot.u_result_high.u_ram_2p_chk.shadow[index[7:0]] ^ mask;
          if (index[7]) begin
            ozp_mont_array.g_slot[0].u_slot.u_result_high.gen_macro.gen_row[1].gen_col[0].u_macro.mem[index[6:0]] =
                ozp_mont_array.g_slot[0].u_slot.u_result_high.gen_macro.gen_row[1].gen_col[0].u_macro.mem[index[6:0]] ^ mask;
          end else begin
            ozp_mont_array.g_slot[0].u_slot.u_result_high.gen_macro.gen_row[0].gen_col[0].u_macro.mem[index[6:0]] =
                ozp_mont_array.g_slot[0].u_slot.u_result_high.gen_macro.gen_row[0].gen_col[0].u_macro.mem[index[6:0]] ^ mask;
          end
        end
        POINT_HEAD_VALID: begin
          force ozp_mont_array.u_wrap.out_valid_reg = !ozp_mont_array.u_wrap.out_valid_reg;
          release ozp_mont_array.u_wrap.out_valid_reg;
        end
        POINT_READ_POINTER: begin
          force ozp_mont_array.u_wrap.rd_ptr_reg = ozp_mont_array.u_wrap.rd_ptr_reg ^ mask[7:0];
          release ozp_mont_array.u_wrap.rd_ptr_reg;
        end
        default: ;
      endcase
    end
  end

endmodule

bind ozp_mont_array ozp_check_cases u_check_cases (
    .clk  (clk),
    .rst_n(rst_n)
);
