[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
read_slang -I rtl rtl/ozp_fault_ctx.v ozp_fault_ctx_live.sv --top ozp_fault_ctx_live
prep -top ozp_fault_ctx_live

[files]
rtl/ozp_defs.vh ../../rtl/ozp_defs.vh
rtl/ozp_fault_ctx.v ../../rtl/ozp_fault_ctx.v
ozp_fault_ctx_live.sv ozp_fault_ctx_live.sv
