[options]
mode prove

[engines]
abc pdr

[script]
read_slang -I rtl rtl/ozp_fault_ctx.v ozp_fault_ctx_wdog.sv --top ozp_fault_ctx_wdog
prep -top ozp_fault_ctx_wdog

[files]
rtl/ozp_defs.vh ../../rtl/ozp_defs.vh
rtl/ozp_fault_ctx.v ../../rtl/ozp_fault_ctx.v
ozp_fault_ctx_wdog.sv ozp_fault_ctx_wdog.sv
