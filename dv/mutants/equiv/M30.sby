[tasks]
n2
n3
n4
n6
n8

[options]
mode prove

[engines]
abc pdr

[script]
n2: read_slang rtl/ozp_rr_arb.v mutant/ozp_rr_arb_mutant.v m30_miter.sv --top m30_miter -G N=2 -G NW=1
n3: read_slang rtl/ozp_rr_arb.v mutant/ozp_rr_arb_mutant.v m30_miter.sv --top m30_miter -G N=3 -G NW=2
n4: read_slang rtl/ozp_rr_arb.v mutant/ozp_rr_arb_mutant.v m30_miter.sv --top m30_miter -G N=4 -G NW=2
n6: read_slang rtl/ozp_rr_arb.v mutant/ozp_rr_arb_mutant.v m30_miter.sv --top m30_miter -G N=6 -G NW=3
n8: read_slang rtl/ozp_rr_arb.v mutant/ozp_rr_arb_mutant.v m30_miter.sv --top m30_miter -G N=8 -G NW=3
prep -top m30_miter

[files]
rtl/ozp_rr_arb.v rtl/ozp_rr_arb.v
mutant/ozp_rr_arb_mutant.v mutant/ozp_rr_arb_mutant.v
m30_miter.sv m30_miter.sv
