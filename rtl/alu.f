rtl/ozp_alu_mul.v
rtl/ozp_alu_nprime.v
rtl/ozp_alu_fold.v
rtl/ozp_alu_fprep.v
rtl/ozp_alu_datapath.v
rtl/ozp_alu_residue.v
rtl/ozp_alu_port.v
rtl/ozp_alu_buffer.v
rtl/ozp_aux_alu.v
