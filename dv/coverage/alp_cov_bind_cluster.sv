bind alp_cluster alp_cov_dump u_cov_dump ();

bind alp_cluster alp_cov_cluster #(
    .ERR_SOURCES(ERR_SOURCES)
) u_cov_cluster (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_req_valid(req_valid),
    .i_req(req),
    .i_req_ready(req_ready),
    .i_req_kill(req_kill),
    .i_lrsp_valid(lrsp_valid),
    .i_lrsp(lrsp),
    .i_rsp_valid(rsp_valid),
    .i_rsp(rsp),
    .i_slice_req_valid(slice_req_valid),
    .i_slice_req_ready(slice_req_ready),
    .i_mreq_valid(mreq_valid),
    .i_mreq_ready(mreq_ready),
    .i_bank_rsp_valid(bank_rsp_valid),
    .i_bank_rsp_ack(bank_rsp_ack),
    .i_cluster_or(cluster_or),
    .i_err_corrected(err_corrected),
    .i_err_uncorrected(err_uncorrected),
    .i_err_tag(err_tag),
    .i_mem_ready(mem_ready),
    .i_tick(tick),
    .i_lite_aw_fire(i_lite_awvalid && o_lite_awready),
    .i_lite_awaddr(i_lite_awaddr),
    .i_lite_w_fire(i_lite_wvalid && o_lite_wready),
    .i_lite_wdata(i_lite_wdata)
);
