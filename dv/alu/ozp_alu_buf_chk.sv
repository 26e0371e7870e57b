// Working buffer and register wipe checks of ozp_aux_alu, bound in the ALU unit test.
module ozp_alu_buf_chk #(
    parameter DEPTH = 130
) (
    input logic clk,
    input logic rst_n,
    input logic req_valid,
    input logic req_ready
);

  // The buffer is read through a hierarchical reference into the bound instance.
  logic [DEPTH-1:0] word_zero;

  genvar i;
  generate
    for (i = 0; i < DEPTH; i = i + 1) begin : g_word
      assign word_zero[i] = (u_buffer.mem_reg[i] == 64'd0);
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
