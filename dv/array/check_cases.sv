// Single flips for the array's detection cases, steered from the testbench through DPI.
module ozp_check_cases #(
    parameter NUM_PE = 8
) (
    input wire clk,
    input wire rst_n
);

  // Flip points, named by index from the testbench
  localparam POINT_RESULT_WORD = 0;  // slot 0 result buffer word, index {parity, word}
  localparam POINT_HEAD_VALID = 1;  // wrap output valid register
  localparam POINT_READ_POINTER = 2;  // wrap FIFO read pointer, bits in mask
  localparam POINT_HEAD_FLAGS = 3;  // wrap FIFO head entry, slot, first and last in mask bits 0 to 2
  localparam POINT_HEAD_DESC = 4;  // row descriptor at the head of the wrap's queue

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
      wrap_state[5] = ozp_mont_array.u_wrap.desc_valid;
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
        // Storage entries have no port to force, so the flip is written into
        // the entry and stays until the entry is written again.
        POINT_HEAD_FLAGS: begin
          ozp_mont_array.u_wrap.flag_reg[ozp_mont_array.u_wrap.rd_ptr_reg] =
              ozp_mont_array.u_wrap.flag_reg[ozp_mont_array.u_wrap.rd_ptr_reg] ^ {1'b0, mask[2:0]};
        end
        POINT_HEAD_DESC: begin
          ozp_mont_array.u_wrap.u_desc.mem_reg[ozp_mont_array.u_wrap.u_desc.rd_ptr_reg] =
              ~ozp_mont_array.u_wrap.u_desc.mem_reg[ozp_mont_array.u_wrap.u_desc.rd_ptr_reg];
        end
        default: ;
      endcase
    end
  end

  // RESULT-ROW FLAGS
  // An element's flag is set in the cycle after the first beat of the row
  // that the testbench names, so the row's later beats leave the ring as
  // result words.
  import "DPI-C" function int ozp_check_case_row(
    input int element,
    input int row,
    input int slot
  );

  genvar element;
  generate
    for (element = 0; element < NUM_PE; element = element + 1) begin : g_row_flip
      always @(negedge clk) begin
        if (rst_n && ozp_mont_array.g_pe[element].u_pe.meta_reg[1][0] &&
            ozp_mont_array.g_pe[element].u_pe.meta_reg[1][2] &&
            !ozp_mont_array.g_pe[element].u_pe.result_row_reg) begin
          if (ozp_check_case_row(
                  element,
                  int'(ozp_mont_array.g_pe[element].u_pe.row1_reg),
                  int'(ozp_mont_array.g_pe[element].u_pe.meta_reg[1][1])
              ) != 0) begin
            force ozp_mont_array.g_pe[element].u_pe.result_row_reg = 1'b1;
            release ozp_mont_array.g_pe[element].u_pe.result_row_reg;
          end
        end
      end
    end
  endgenerate

endmodule

bind ozp_mont_array ozp_check_cases #(
    .NUM_PE(NUM_PE)
) u_check_cases (
    .clk  (clk),
    .rst_n(rst_n)
);
