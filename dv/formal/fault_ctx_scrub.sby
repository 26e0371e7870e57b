[options]
mode prove

[engines]
abc pdr

[script]
read_slang -I rtl rtl/ozp_fault_ctx.v ozp_fault_ctx_scrub.sv --top ozp_fault_ctx_scrub
prep -top ozp_fault_ctx_scrub

[files]
rtl/ozp_defs.vh ../../rtl/ozp_defs.vh
rtl/ozp_fault_ctx.v ../../rtl/ozp_fault_ctx.v
ozp_fault_ctx_scrub.sv ozp_fault_ctx_scrub.sv
