// Coverage file writer, bound into the top of each coverage build.

module ozp_cov_dump #(
    parameter string NAME = "top"
) ();

  import "DPI-C" context function void ozp_cov_write(input string name);

  // One file per model, written when the testbench calls final()
  final ozp_cov_write(NAME);

endmodule

`ifdef OZP_COV_ALU
bind ozp_aux_alu ozp_cov_dump #(.NAME("alu")) u_cov_dump ();
`elsif OZP_COV_ARRAY
bind ozp_mont_array ozp_cov_dump #(.NAME("array")) u_cov_dump ();
`else
bind ozp_pka ozp_cov_dump #(.NAME("top")) u_cov_dump ();
`endif
