[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
read_slang -I rtl rtl/ozp_exp_ctx.v mutant/ozp_exp_ctx_mutant.v ctx_stubs.sv ctx_miter.sv --top ctx_miter -G MUTANT=34
prep -flatten -top ctx_miter
setundef -undriven -anyseq

[files]
rtl/ozp_defs.vh rtl/ozp_defs.vh
rtl/ozp_exp_ctx.v rtl/ozp_exp_ctx.v
mutant/ozp_exp_ctx_mutant.v mutant/ozp_exp_ctx_mutant.v
ctx_stubs.sv ctx_stubs.sv
ctx_regs.svh ctx_regs.svh
ctx_miter.sv ctx_miter.sv
