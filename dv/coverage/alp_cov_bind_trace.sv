bind alp_cluster alp_cov_trace u_cov_trace (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_axi_rst_n(i_axi_rst_n),
    .i_lite_ar_fire(i_lite_arvalid && o_lite_arready),
    .i_lite_araddr(i_lite_araddr),
    .i_lite_r_fire(o_lite_rvalid && i_lite_rready),
    .i_lite_rdata(o_lite_rdata),
    .i_lite_aw_fire(i_lite_awvalid && o_lite_awready),
    .i_lite_awaddr(i_lite_awaddr),
    .i_lite_w_fire(i_lite_wvalid && o_lite_wready),
    .i_lite_wdata(i_lite_wdata)
);
