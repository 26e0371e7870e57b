rtl/ozp_fifo.v
rtl/ozp_rr_arb.v
