[options]
mode prove

[engines]
abc pdr

[script]
read_slang -I rtl rtl/ozp_fault_ctx.v ozp_fault_ctx_prop.sv --top ozp_fault_ctx_prop -G CHECK_WDOG=1
prep -top ozp_fault_ctx_prop

[files]
rtl/ozp_defs.vh ../../rtl/ozp_defs.vh
rtl/ozp_fault_ctx.v ../../rtl/ozp_fault_ctx.v
ozp_fault_ctx_prop.sv ozp_fault_ctx_prop.sv
