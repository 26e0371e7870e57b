[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -I rtl rtl/ozp_rr_arb.v rtl/ozp_ring_mgr.v ozp_ring_live.sv --top ozp_ring_live
prep -top ozp_ring_live
flatten
opt -full
setundef -anyseq

[files]
rtl/ozp_defs.vh ../../rtl/ozp_defs.vh
rtl/ozp_rr_arb.v ../../rtl/ozp_rr_arb.v
rtl/ozp_ring_mgr.v ../../rtl/ozp_ring_mgr.v
ozp_ring_live.sv ozp_ring_live.sv
