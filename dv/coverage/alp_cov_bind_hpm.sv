bind alp_thread_csr alp_cov_hpm u_cov_hpm (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_hpm_events(i_hpm_events)
);
