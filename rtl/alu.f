rtl/ozp_alu_mul.v
rtl/ozp_alu_nprime.v
rtl/ozp_alu_fold.v
rtl/ozp_alu_fprep.v
rtl/ozp_aux_alu.v
