[options]
mode prove

[engines]
abc pdr

[script]
read_slang -I rtl rtl/ozp_rr_arb.v rtl/ozp_ring_mgr.v ozp_ring_order.sv --top ozp_ring_order
prep -top ozp_ring_order
# Undefined constants of the RTL become free inputs, which ABC needs and
# which only adds behaviours to the ones proved.
flatten
opt -full
techmap -map +/techmap.v
opt -fast
setundef -anyseq

[files]
rtl/ozp_defs.vh ../../rtl/ozp_defs.vh
rtl/ozp_rr_arb.v ../../rtl/ozp_rr_arb.v
rtl/ozp_ring_mgr.v ../../rtl/ozp_ring_mgr.v
ozp_ring_order.sv ozp_ring_order.sv
