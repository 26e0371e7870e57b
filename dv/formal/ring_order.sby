[options]
mode bmc
depth 32

[engines]
smtbmc bitwuzla

[script]
read_slang -I rtl rtl/ozp_rr_arb.v rtl/ozp_ring_mgr.v ozp_ring_order.sv --top ozp_ring_order
prep -top ozp_ring_order

[files]
rtl/ozp_defs.vh ../../rtl/ozp_defs.vh
rtl/ozp_rr_arb.v ../../rtl/ozp_rr_arb.v
rtl/ozp_ring_mgr.v ../../rtl/ozp_ring_mgr.v
ozp_ring_order.sv ozp_ring_order.sv
