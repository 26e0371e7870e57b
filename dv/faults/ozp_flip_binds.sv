// Flip injection bound into the top level of the fault campaign build.
bind ozp_pka ozp_flip_inject #(
    .NUM_PE(NUM_PE)
) u_flip_inject (
    .clk      (clk),
    .rst_n    (rst_n),
    .job_valid(job_valid),
    .job_ready(job_ready),
    .job_ctx  (job_ctx)
);
