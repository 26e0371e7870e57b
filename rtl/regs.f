rtl/ozp_regs.v
rtl/ozp_ring_mgr.v
