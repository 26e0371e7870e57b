rtl/ozp_fault_ctx.v
rtl/ozp_fault_mgr.v
