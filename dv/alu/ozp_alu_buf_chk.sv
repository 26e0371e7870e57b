// Working buffer and register wipe checks of ozp_aux_alu, bound in the ALU unit test.
module ozp_alu_buf_chk #(
    parameter DEPTH = 130
) (
    input logic clk,
    input logic rst_n,
    input logic req_valid,
    input logic req_ready
);

  // The buffer is read through a hierarchical reference into the bound
  // instance. OZP_RAM_2P_MACROS selects the register-file macro models of the
  // wrapper, 128 words per macro row, instead of its flop array.
  localparam MACRO_DEPTH = 128;

  logic [DEPTH-1:0] word_zero;

  genvar i;
  generate
    for (i = 0; i < DEPTH; i = i + 1) begin : g_word
`ifdef OZP_RAM_2P_MACROS
      assign word_zero[i] = (u_buffer.u_ram.gen_macro.gen_row[i/MACRO_DEPTH].gen_col[0].u_macro.mem[i%MACRO_DEPTH] == 64'd0);
`else
      assign word_zero[i] = (u_buffer.u_ram.mem_reg[i] == 64'd0);
`endif
    end
  endgenerate

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // BUFFER ZERO AT EVERY ACCEPT
  a_buffer_zero: assert property (req_valid && req_ready |-> &word_zero);

endmodule

bind ozp_aux_alu ozp_alu_buf_chk u_buf_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .req_valid(req_valid),
    .req_ready(req_ready)
);
