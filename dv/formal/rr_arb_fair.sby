[options]
mode prove

[engines]
abc pdr

[script]
read_slang -I rtl rtl/ozp_rr_arb.v ozp_rr_arb_fair.sv --top ozp_rr_arb_fair
prep -top ozp_rr_arb_fair

[files]
rtl/ozp_rr_arb.v ../../rtl/ozp_rr_arb.v
ozp_rr_arb_fair.sv ozp_rr_arb_fair.sv
