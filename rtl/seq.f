rtl/ozp_exp_seq.v
rtl/ozp_exp_ctx.v
rtl/ozp_exp_job.v
rtl/ozp_exp_chains.v
rtl/ozp_exp_args.v
rtl/ozp_exp_crt.v
rtl/ozp_exp_fold.v
rtl/ozp_exp_engine.v
rtl/ozp_exp_prog.v
rtl/ozp_exp_bound.v
rtl/ozp_exp_chan.v
rtl/ozp_exp_slots.v
rtl/ozp_exp_window.v
