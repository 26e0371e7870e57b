[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
read_slang -I rtl rtl/ozp_alu_datapath.v rtl/ozp_alu_residue.v rtl/ozp_alu_port.v rtl/ozp_alu_buffer.v rtl/ozp_aux_alu.v mutant/ozp_aux_alu_mutant.v alu_stubs.sv alu_miter.sv --top alu_miter -G MUTANT=22
prep -flatten -top alu_miter
setundef -undriven -anyseq

[files]
rtl/ozp_defs.vh rtl/ozp_defs.vh
rtl/ozp_alu_datapath.v rtl/ozp_alu_datapath.v
rtl/ozp_alu_residue.v rtl/ozp_alu_residue.v
rtl/ozp_alu_port.v rtl/ozp_alu_port.v
rtl/ozp_alu_buffer.v rtl/ozp_alu_buffer.v
rtl/ozp_aux_alu.v rtl/ozp_aux_alu.v
mutant/ozp_aux_alu_mutant.v mutant/ozp_aux_alu_mutant.v
alu_stubs.sv alu_stubs.sv
alu_miter.sv alu_miter.sv
