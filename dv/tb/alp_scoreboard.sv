module alp_scoreboard_mon
  import alp_pkg::*, alp_cfg_pkg::*;
#(
    parameter int unsigned CLUSTER_ID = 0
) (
    input logic                   i_clk,
    input logic                   i_rst_n,
    input logic                   i_axi_rst_n,
    input logic  [NUM_SLICES-1:0] i_slice_req_valid,
    input creq_t [NUM_SLICES-1:0] i_slice_req,
    input logic  [NUM_SLICES-1:0] i_slice_req_ready,
    input logic  [NUM_SLICES-1:0] i_slice_req_kill,
    input logic  [NUM_SLICES-1:0] i_slice_rsp_valid,
    input crsp_t [NUM_SLICES-1:0] i_slice_rsp,
    input logic  [NUM_SLICES-1:0] i_slice_rsp_ready,

    input logic                   i_lite_awvalid,
    input logic                   i_lite_awready,
    input logic [LITE_ADDR_W-1:0] i_lite_awaddr,
    input logic                   i_lite_wvalid,
    input logic                   i_lite_wready,
    input logic [           31:0] i_lite_wdata,
    input logic [            3:0] i_lite_wstrb,
    input logic                   i_lite_bvalid,
    input logic                   i_lite_bready,
    input logic [            1:0] i_lite_bresp,
    input logic                   i_lite_arvalid,
    input logic                   i_lite_arready,
    input logic [LITE_ADDR_W-1:0] i_lite_araddr,
    input logic                   i_lite_rvalid,
    input logic                   i_lite_rready,
    input logic [           31:0] i_lite_rdata,
    input logic [            1:0] i_lite_rresp,

    input logic  [NUM_DIRS-1:0] i_mesh_valid,
    input flit_t [NUM_DIRS-1:0] i_mesh_flit,
    input logic  [NUM_DIRS-1:0] i_mesh_out_valid,
    input flit_t [NUM_DIRS-1:0] i_mesh_out_flit
);
  import "DPI-C" function int alp_sb_attach(
    input string path,
    input int    cluster,
    input int    quads,
    input int    slices,
    input int    banks,
    input int    bank_rows
  );
  import "DPI-C" function void alp_sb_cycle(
    input int handle,
    input bit rst_n,
    input bit axi_rst_n,
    input int kill
  );
  import "DPI-C" function void alp_sb_request(
    input int     handle,
    input int     slice,
    input int     op,
    input int     amo,
    input int     size,
    input int     space,
    input int     addr,
    input longint wdata,
    input bit     wpoison,
    input bit     mesh,
    input int     cluster,
    input int     id,
    input int     slot,
    input int     gen,
    input int     epoch
  );
  import "DPI-C" function void alp_sb_response(
    input int     handle,
    input int     slice,
    input bit     mesh,
    input int     cluster,
    input int     id,
    input bit     ack,
    input int     slot,
    input int     gen,
    input int     epoch,
    input longint data,
    input bit     poison,
    input bit     err,
    input bit     missed
  );
  import "DPI-C" function void alp_sb_lite(
    input int handle,
    input int kind,
    input int value,
    input int strb
  );

  import "DPI-C" function void alp_sb_line_write(
    input int handle,
    input int line
  );

  localparam int LITE_AW = 0;
  localparam int LITE_W = 1;
  localparam int LITE_B = 2;
  localparam int LITE_AR = 3;
  localparam int LITE_R = 4;

  pkt_line_t line_head[NUM_DIRS];
  pkt_rsp_t line_ack[NUM_DIRS];

  // The line of each incoming line write, by the return fields that its acknowledgment echoes.
  // The router can hold a line write over a cluster reset and the interface then writes it
  // after the sweep, so a good acknowledgment lets the line go once more.
  int open_line[int];

  int handle;

  initial begin
    handle = alp_sb_attach($sformatf("%m"), CLUSTER_ID, NUM_QUADS, NUM_SLICES, NUM_BANKS, BANK_ROWS);
  end

  // kills of the previous cycle first, then this cycle's entries and answers
  always @(posedge i_clk) begin
    alp_sb_cycle(handle, i_rst_n, i_axi_rst_n, int'(i_slice_req_kill));
    if (i_rst_n) begin
      for (int s = 0; s < NUM_SLICES; s++) begin
        if (i_slice_req_valid[s] && i_slice_req_ready[s]) begin
          alp_sb_request(handle, s, int'(i_slice_req[s].op), int'(i_slice_req[s].amo),
                         int'(i_slice_req[s].size), int'(i_slice_req[s].space), i_slice_req[s].addr,
                         i_slice_req[s].wdata, i_slice_req[s].wpoison, i_slice_req[s].src.mesh,
                         int'(i_slice_req[s].src.cluster), int'(i_slice_req[s].src.id),
                         int'(i_slice_req[s].slot), int'(i_slice_req[s].gen),
                         int'(i_slice_req[s].epoch));
        end
        if (i_slice_rsp_valid[s] && i_slice_rsp_ready[s]) begin
          alp_sb_response(handle, s, i_slice_rsp[s].dst.mesh, int'(i_slice_rsp[s].dst.cluster),
                          int'(i_slice_rsp[s].dst.id), i_slice_rsp[s].ack, int'(i_slice_rsp[s].slot),
                          int'(i_slice_rsp[s].gen), int'(i_slice_rsp[s].epoch), i_slice_rsp[s].data,
                          i_slice_rsp[s].poison, i_slice_rsp[s].err, i_slice_rsp[s].missed);
        end
      end
    end
    if (i_lite_awvalid && i_lite_awready) alp_sb_lite(handle, LITE_AW, int'(i_lite_awaddr), 0);
    if (i_lite_wvalid && i_lite_wready) alp_sb_lite(handle, LITE_W, i_lite_wdata, int'(i_lite_wstrb));
    if (i_lite_bvalid && i_lite_bready) alp_sb_lite(handle, LITE_B, int'(i_lite_bresp), 0);
    if (i_lite_arvalid && i_lite_arready) alp_sb_lite(handle, LITE_AR, int'(i_lite_araddr), 0);
    if (i_lite_rvalid && i_lite_rready) alp_sb_lite(handle, LITE_R, i_lite_rdata, int'(i_lite_rresp));

    // line writes reach the banks past the slices, so the model lets their lines go
    for (int d = 0; d < NUM_DIRS; d++) begin
      line_head[d] = pkt_line_t'(i_mesh_flit[d].data);
      if (i_rst_n && i_mesh_valid[d] && i_mesh_flit[d].head && line_head[d].head.kind == PKT_LINE &&
          int'(line_head[d].head.dst) == CLUSTER_ID) begin
        alp_sb_line_write(handle, int'(line_head[d].line));
        open_line[{line_head[d].head.src, line_head[d].head.id, line_head[d].head.gen}] =
            int'(line_head[d].line);
      end
    end
  end

  always @(posedge i_clk) begin
    for (int d = 0; d < NUM_DIRS; d++) begin
      line_ack[d] = pkt_rsp_t'(i_mesh_out_flit[d].data);
      if (i_mesh_out_valid[d] && i_mesh_out_flit[d].head && line_ack[d].head.kind == PKT_LINE_ACK &&
          !line_ack[d].err && open_line.exists({line_ack[d].head.dst, line_ack[d].head.id,
                                                line_ack[d].head.gen})) begin
        alp_sb_line_write(handle, open_line[{line_ack[d].head.dst, line_ack[d].head.id,
                                             line_ack[d].head.gen}]);
      end
    end
  end
endmodule

// thread port of the control block, at the cache switch
module alp_scoreboard_ctrl_mon
  import alp_pkg::*;
(
    input logic  i_clk,
    input logic  i_rst_n,
    input logic  i_req_valid,
    input creq_t i_req,
    input logic  i_req_ready,
    input logic  i_rsp_valid,
    input crsp_t i_rsp,
    input logic  i_rsp_ready
);
  import "DPI-C" function int alp_sb_ctrl_attach(input string path);
  import "DPI-C" function void alp_sb_ctrl_request(
    input int     handle,
    input int     op,
    input int     size,
    input int     addr,
    input longint wdata,
    input int     id
  );
  import "DPI-C" function void alp_sb_ctrl_response(
    input int     handle,
    input int     id,
    input bit     ack,
    input longint data,
    input bit     poison,
    input bit     err,
    input bit     missed
  );

  int handle;

  initial begin
    handle = alp_sb_ctrl_attach($sformatf("%m"));
  end

  always @(posedge i_clk) begin
    if (i_rst_n) begin
      if (i_req_valid && i_req_ready) begin
        alp_sb_ctrl_request(handle, int'(i_req.op), int'(i_req.size), i_req.addr, i_req.wdata,
                            int'(i_req.src.id));
      end
      if (i_rsp_valid && i_rsp_ready) begin
        alp_sb_ctrl_response(handle, int'(i_rsp.dst.id), i_rsp.ack, i_rsp.data, i_rsp.poison,
                             i_rsp.err, i_rsp.missed);
      end
    end
  end
endmodule

bind alp_cluster alp_scoreboard_mon #(
    .CLUSTER_ID(MESH_Y * 4 + MESH_X)
) u_refmodel_monitor (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_axi_rst_n(i_axi_rst_n),
    .i_slice_req_valid(slice_req_valid),
    .i_slice_req(slice_req),
    .i_slice_req_ready(slice_req_ready),
    .i_slice_req_kill(slice_req_kill),
    .i_slice_rsp_valid(slice_rsp_valid),
    .i_slice_rsp(slice_rsp),
    .i_slice_rsp_ready(slice_rsp_ready),
    .i_lite_awvalid(i_lite_awvalid),
    .i_lite_awready(o_lite_awready),
    .i_lite_awaddr(i_lite_awaddr),
    .i_lite_wvalid(i_lite_wvalid),
    .i_lite_wready(o_lite_wready),
    .i_lite_wdata(i_lite_wdata),
    .i_lite_wstrb(i_lite_wstrb),
    .i_lite_bvalid(o_lite_bvalid),
    .i_lite_bready(i_lite_bready),
    .i_lite_bresp(o_lite_bresp),
    .i_lite_arvalid(i_lite_arvalid),
    .i_lite_arready(o_lite_arready),
    .i_lite_araddr(i_lite_araddr),
    .i_lite_rvalid(o_lite_rvalid),
    .i_lite_rready(i_lite_rready),
    .i_lite_rdata(o_lite_rdata),
    .i_lite_rresp(o_lite_rresp),
    .i_mesh_valid(i_mesh_valid),
    .i_mesh_flit(i_mesh_flit),
    .i_mesh_out_valid(o_mesh_valid),
    .i_mesh_out_flit(o_mesh_flit)
);

bind alp_cache_switch alp_scoreboard_ctrl_mon u_ctrl_monitor (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_req_valid(o_ctrl_req_valid),
    .i_req(o_ctrl_req),
    .i_req_ready(i_ctrl_req_ready),
    .i_rsp_valid(i_ctrl_rsp_valid),
    .i_rsp(i_ctrl_rsp),
    .i_rsp_ready(o_ctrl_rsp_ready)
);
