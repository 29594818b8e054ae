bind alp_slice alp_cov_dump u_cov_dump ();

bind alp_slice alp_cov_slice u_cov_slice (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_rq_issue(s0_rq),
    .i_rq_inflight(rq_inflight_r),
    .i_rq_count(rq_count),
    .i_rq_push(act_to_rq),
    .i_rq_pop(act_rq_pop),
    .i_rq_fail(act_rq_fail),
    .i_s2_valid(s2_valid_r),
    .i_rq_stale(s2_rq_stale),
    .i_drained_hit(s2_live && s2_mem && mshr_match && mshr_match_drained && s2_hit_any)
);
