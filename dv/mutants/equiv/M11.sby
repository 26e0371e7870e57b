[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
read_slang -I rtl rtl/ozp_exp_bound.v mutant/ozp_exp_bound_mutant.v m11_miter.sv --top m11_miter
prep -top m11_miter

[files]
rtl/ozp_defs.vh rtl/ozp_defs.vh
rtl/ozp_exp_bound.v rtl/ozp_exp_bound.v
mutant/ozp_exp_bound_mutant.v mutant/ozp_exp_bound_mutant.v
m11_miter.sv m11_miter.sv
