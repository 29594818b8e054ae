module alp_cluster
  import alp_pkg::*, alp_cfg_pkg::*;
#(
  parameter int unsigned MESH_X = 0,
  parameter int unsigned MESH_Y = 0
) (
  input logic i_clk,
  input logic i_rst_n,
  input logic i_axi_rst_n,

  // AXI4-Lite slave
  input  logic                   i_lite_awvalid,
  output logic                   o_lite_awready,
  input  logic [LITE_ADDR_W-1:0] i_lite_awaddr,
  input  logic [            2:0] i_lite_awprot,
  input  logic                   i_lite_wvalid,
  output logic                   o_lite_wready,
  input  logic [           31:0] i_lite_wdata,
  input  logic [            3:0] i_lite_wstrb,
  output logic                   o_lite_bvalid,
  input  logic                   i_lite_bready,
  output logic [            1:0] o_lite_bresp,
  input  logic                   i_lite_arvalid,
  output logic                   o_lite_arready,
  input  logic [LITE_ADDR_W-1:0] i_lite_araddr,
  input  logic [            2:0] i_lite_arprot,
  output logic                   o_lite_rvalid,
  input  logic                   i_lite_rready,
  output logic [           31:0] o_lite_rdata,
  output logic [            1:0] o_lite_rresp,

  // AXI4 master
  output logic                    o_axi_awvalid,
  input  logic                    i_axi_awready,
  output logic [    AXI_ID_W-1:0] o_axi_awid,
  output logic [  AXI_ADDR_W-1:0] o_axi_awaddr,
  output logic [             7:0] o_axi_awlen,
  output logic [             2:0] o_axi_awsize,
  output logic [             1:0] o_axi_awburst,
  output logic [             3:0] o_axi_awcache,
  output logic [             2:0] o_axi_awprot,
  output logic                    o_axi_wvalid,
  input  logic                    i_axi_wready,
  output logic [  AXI_DATA_W-1:0] o_axi_wdata,
  output logic [AXI_DATA_W/8-1:0] o_axi_wstrb,
  output logic                    o_axi_wlast,
  input  logic                    i_axi_bvalid,
  output logic                    o_axi_bready,
  input  logic [    AXI_ID_W-1:0] i_axi_bid,
  input  logic [             1:0] i_axi_bresp,
  output logic                    o_axi_arvalid,
  input  logic                    i_axi_arready,
  output logic [    AXI_ID_W-1:0] o_axi_arid,
  output logic [  AXI_ADDR_W-1:0] o_axi_araddr,
  output logic [             7:0] o_axi_arlen,
  output logic [             2:0] o_axi_arsize,
  output logic [             1:0] o_axi_arburst,
  output logic [             3:0] o_axi_arcache,
  output logic [             2:0] o_axi_arprot,
  input  logic                    i_axi_rvalid,
  output logic                    o_axi_rready,
  input  logic [    AXI_ID_W-1:0] i_axi_rid,
  input  logic [  AXI_DATA_W-1:0] i_axi_rdata,
  input  logic [             1:0] i_axi_rresp,
  input  logic                    i_axi_rlast,

  // mesh links, indexed by DIR_N, DIR_E, DIR_S, DIR_W
  output logic  [NUM_DIRS-1:0]              o_mesh_valid,
  output flit_t [NUM_DIRS-1:0]              o_mesh_flit,
  input  logic  [NUM_DIRS-1:0][NUM_VCS-1:0] i_mesh_credit,
  input  logic  [NUM_DIRS-1:0]              i_mesh_link_up,
  input  logic  [NUM_DIRS-1:0]              i_mesh_valid,
  input  flit_t [NUM_DIRS-1:0]              i_mesh_flit,
  output logic  [NUM_DIRS-1:0][NUM_VCS-1:0] o_mesh_credit,
  output logic  [NUM_DIRS-1:0]              o_mesh_link_up,

  // barrier tree wires
  output logic [NUM_DIRS-1:0][MBAR_W-1:0] o_bar_up,
  output logic [NUM_DIRS-1:0][MBAR_W-1:0] o_bar_down,
  output logic [NUM_DIRS-1:0]             o_bar_link_up,
  input  logic [NUM_DIRS-1:0][MBAR_W-1:0] i_bar_up,
  input  logic [NUM_DIRS-1:0][MBAR_W-1:0] i_bar_down,
  input  logic [NUM_DIRS-1:0]             i_bar_link_up,

  output logic o_irq
);


  localparam logic [CLUSTER_W-1:0] CLUSTER_ID = CLUSTER_W'(MESH_Y * 4 + MESH_X);
  localparam int unsigned ERR_SOURCES = NUM_SLICES + NUM_ICACHES;
  localparam int unsigned PAIR_THREADS = 2 * THREADS_PER_QUAD;
  localparam int unsigned BANK_TAG_W = $clog2(NUM_MREQ) + MREQ_ID_W;

  // reset leaves, one per unit
  localparam int unsigned RST_QUAD = 0;
  localparam int unsigned RST_ICACHE = RST_QUAD + NUM_QUADS;
  localparam int unsigned RST_SLICE = RST_ICACHE + NUM_ICACHES;
  localparam int unsigned RST_BANK = RST_SLICE + NUM_SLICES;
  localparam int unsigned RST_CACHE_SWITCH = RST_BANK + NUM_BANKS;
  localparam int unsigned RST_MEM_SWITCH = RST_CACHE_SWITCH + 1;
  localparam int unsigned RST_BARRIER = RST_MEM_SWITCH + 1;
  localparam int unsigned RST_BARRIER_TREE = RST_BARRIER + 1;
  localparam int unsigned RST_MESH_IF = RST_BARRIER_TREE + 1;
  localparam int unsigned RST_BLOCK = RST_MESH_IF + 1;
  localparam int unsigned RST_CTRL = RST_BLOCK + 1;
  localparam int unsigned RST_ISO = RST_CTRL + 1;
  localparam int unsigned RST_TRACE = RST_ISO + 1;
  localparam int unsigned RST_LEAVES = RST_TRACE + 1;

  // The cluster reset is registered here and fanned out through one leaf register per unit,
  // so every unit enters and leaves reset in the same cycle. i_axi_rst_n is not pipelined.
  logic [RST_LEAVES-1:0] rst_n;

  alp_reset_pipe #(
    .LEAVES(RST_LEAVES)
  ) u_reset_pipe (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .o_rst_n(rst_n)
  );

  // mesh fabric reset leaves
  localparam int unsigned FABRIC_ROUTER = 0;
  localparam int unsigned FABRIC_MESH_IF = 1;
  localparam int unsigned FABRIC_RUN = 2;
  localparam int unsigned FABRIC_LEAVES = 3;

  // The router, the mesh interface and the run register are reset only when both ports are
  // low together, through a pipeline of the same latency as the cluster's. A cluster reset
  // alone leaves the links running.
  logic [FABRIC_LEAVES-1:0] fabric_rst_n;

  alp_reset_pipe #(
    .LEAVES(FABRIC_LEAVES)
  ) u_fabric_reset_pipe (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n || i_axi_rst_n),
    .o_rst_n(fabric_rst_n)
  );

  // run control and configuration
  logic [31:0] boot_pc;
  logic [NUM_THREADS-1:0] start;
  logic [NUM_THREADS-1:0] stop;
  logic [NUM_THREADS-1:0] running;
  logic [NUM_THREADS-1:0] stopped;
  logic [NUM_THREADS-1:0] msip;
  logic tick;
  logic [NUM_THREADS-1:0] mbar_preset_valid;
  logic [MBAR_W-1:0] mbar_preset;
  logic [NUM_THREADS-1:0] thread_enable;
  logic [NUM_BARRIERS-1:0] bar_scope;
  logic [MAX_BANKS-1:0] bank_defect;
  mem_size_t mem_size;
  subst_t slice_subst;
  logic mem_ready;

  // threads
  logic [NUM_THREADS-1:0] fetch_valid;
  row_t [NUM_THREADS-1:0] fetch_addr;
  logic [NUM_THREADS-1:0] fetch_ready;
  logic [NUM_THREADS-1:0] fetch_rsp_valid;
  logic [NUM_THREADS-1:0][FETCH_W-1:0] fetch_rsp_data;
  logic [NUM_THREADS-1:0] fetch_rsp_err;
  logic [NUM_THREADS-1:0] icache_inval;
  logic [NUM_THREADS-1:0] req_valid;
  creq_t [NUM_THREADS-1:0] req;
  tgt_t [NUM_THREADS-1:0] req_tgt;
  logic [NUM_THREADS-1:0] req_ready;
  logic [NUM_THREADS-1:0] req_kill;
  logic [NUM_THREADS-1:0] lrsp_valid;
  crsp_t [NUM_THREADS-1:0] lrsp;
  logic [NUM_THREADS-1:0] rsp_valid;
  crsp_t [NUM_THREADS-1:0] rsp;
  logic [NUM_THREADS-1:0][MBAR_W-1:0] mbar;
  logic [NUM_THREADS-1:0][MBAR_W-1:0] mbar_view;
  logic [NUM_THREADS-1:0] rsp_stale;
  trc_evt_t [NUM_THREADS-1:0] trace_evt;
  logic [NUM_THREADS-1:0] trace_hold;
  logic mesh_err_drop;

  for (genvar q = 0; q < NUM_QUADS; q++) begin : g_quad
    alp_quad u_quad (
      .i_clk(i_clk),
      .i_rst_n(rst_n[RST_QUAD+q]),
      .i_cluster_id(CLUSTER_ID),
      .i_quad_id(QID_W'(q)),
      .i_mem_size(mem_size),
      .i_slice_subst(slice_subst),
      .i_start(start[q*THREADS_PER_QUAD+:THREADS_PER_QUAD]),
      .i_stop(stop[q*THREADS_PER_QUAD+:THREADS_PER_QUAD]),
      .i_boot_pc(boot_pc),
      .o_running(running[q*THREADS_PER_QUAD+:THREADS_PER_QUAD]),
      .o_stopped(stopped[q*THREADS_PER_QUAD+:THREADS_PER_QUAD]),
      .i_msip(msip[q*THREADS_PER_QUAD+:THREADS_PER_QUAD]),
      .i_tick(tick),
      .i_mbar_preset_valid(mbar_preset_valid[q*THREADS_PER_QUAD+:THREADS_PER_QUAD]),
      .i_mbar_preset(mbar_preset),
      .o_fetch_valid(fetch_valid[q*THREADS_PER_QUAD+:THREADS_PER_QUAD]),
      .o_fetch_addr(fetch_addr[q*THREADS_PER_QUAD+:THREADS_PER_QUAD]),
      .i_fetch_ready(fetch_ready[q*THREADS_PER_QUAD+:THREADS_PER_QUAD]),
      .i_fetch_rsp_valid(fetch_rsp_valid[q*THREADS_PER_QUAD+:THREADS_PER_QUAD]),
      .i_fetch_rsp_data(fetch_rsp_data[q*THREADS_PER_QUAD+:THREADS_PER_QUAD]),
      .i_fetch_rsp_err(fetch_rsp_err[q*THREADS_PER_QUAD+:THREADS_PER_QUAD]),
      .o_icache_inval(icache_inval[q*THREADS_PER_QUAD+:THREADS_PER_QUAD]),
      .o_req_valid(req_valid[q*THREADS_PER_QUAD+:THREADS_PER_QUAD]),
      .o_req(req[q*THREADS_PER_QUAD+:THREADS_PER_QUAD]),
      .o_req_tgt(req_tgt[q*THREADS_PER_QUAD+:THREADS_PER_QUAD]),
      .i_req_ready(req_ready[q*THREADS_PER_QUAD+:THREADS_PER_QUAD]),
      .o_req_kill(req_kill[q*THREADS_PER_QUAD+:THREADS_PER_QUAD]),
      .i_lrsp_valid(lrsp_valid[q*THREADS_PER_QUAD+:THREADS_PER_QUAD]),
      .i_lrsp(lrsp[q*THREADS_PER_QUAD+:THREADS_PER_QUAD]),
      .i_rsp_valid(rsp_valid[q*THREADS_PER_QUAD+:THREADS_PER_QUAD]),
      .i_rsp(rsp[q*THREADS_PER_QUAD+:THREADS_PER_QUAD]),
      .o_mbar(mbar[q*THREADS_PER_QUAD+:THREADS_PER_QUAD]),
      .i_mbar_view(mbar_view[q*THREADS_PER_QUAD+:THREADS_PER_QUAD]),
      .o_rsp_stale(rsp_stale[q*THREADS_PER_QUAD+:THREADS_PER_QUAD]),
      .o_trace_evt(trace_evt[q*THREADS_PER_QUAD+:THREADS_PER_QUAD]),
      .i_trace_hold(trace_hold[q*THREADS_PER_QUAD+:THREADS_PER_QUAD])
    );
  end

  // memory requesters: slices, I-caches, block engine, control window
  logic [NUM_MREQ-1:0] mreq_valid;
  mreq_t [NUM_MREQ-1:0] mreq;
  logic [NUM_MREQ-1:0] mreq_ready;
  logic [NUM_MREQ-1:0] mrsp_valid;
  mrsp_t [NUM_MREQ-1:0] mrsp;

  logic [ERR_SOURCES-1:0] err_corrected;
  logic [ERR_SOURCES-1:0] err_uncorrected;
  logic [ERR_SOURCES-1:0] err_tag;
  logic [NUM_SLICES-1:0] err_stale;

  // I-caches, one per quad pair, with threads 8k to 8k+7 as ports
  for (genvar i = 0; i < NUM_ICACHES; i++) begin : g_icache
    localparam int unsigned PORTS = (2 * i + 1 < NUM_QUADS) ? PAIR_THREADS : THREADS_PER_QUAD;
    localparam int unsigned FIRST = i * PAIR_THREADS;

    alp_icache #(
      .PORTS(PORTS)
    ) u_icache (
      .i_clk(i_clk),
      .i_rst_n(rst_n[RST_ICACHE+i]),
      .i_fetch_valid(fetch_valid[FIRST+:PORTS]),
      .i_fetch_addr(fetch_addr[FIRST+:PORTS]),
      .o_fetch_ready(fetch_ready[FIRST+:PORTS]),
      .o_fetch_rsp_valid(fetch_rsp_valid[FIRST+:PORTS]),
      .o_fetch_rsp_data(fetch_rsp_data[FIRST+:PORTS]),
      .o_fetch_rsp_err(fetch_rsp_err[FIRST+:PORTS]),
      .i_inval(icache_inval[FIRST+:PORTS]),
      .o_mreq_valid(mreq_valid[NUM_SLICES+i]),
      .o_mreq(mreq[NUM_SLICES+i]),
      .i_mreq_ready(mreq_ready[NUM_SLICES+i]),
      .i_mrsp_valid(mrsp_valid[NUM_SLICES+i]),
      .i_mrsp(mrsp[NUM_SLICES+i]),
      .o_err_corrected(err_corrected[NUM_SLICES+i]),
      .o_err_uncorrected(err_uncorrected[NUM_SLICES+i]),
      .o_err_parity(err_tag[NUM_SLICES+i])
    );
  end

  // cache switch
  logic [NUM_SLICES-1:0] slice_req_valid;
  creq_t [NUM_SLICES-1:0] slice_req;
  logic [NUM_SLICES-1:0] slice_req_ready;
  logic [NUM_SLICES-1:0] slice_req_kill;
  logic [NUM_SLICES-1:0] slice_rsp_valid;
  crsp_t [NUM_SLICES-1:0] slice_rsp;
  logic [NUM_SLICES-1:0] slice_rsp_ready;
  logic ctrl_req_valid;
  creq_t ctrl_req;
  logic ctrl_req_ready;
  logic ctrl_rsp_valid;
  crsp_t ctrl_rsp;
  logic ctrl_rsp_ready;

  logic meg_req_valid;
  creq_t meg_req;
  logic meg_req_ready;
  logic meg_rsp_valid;
  crsp_t meg_rsp;
  logic meg_rsp_ready;
  logic min_req_valid;
  creq_t min_req;
  tgt_t min_req_tgt;
  logic min_req_ready;
  logic min_rsp_valid;
  crsp_t min_rsp;
  logic min_rsp_ready;

  alp_cache_switch u_cache_switch (
    .i_clk(i_clk),
    .i_rst_n(rst_n[RST_CACHE_SWITCH]),
    .i_req_valid(req_valid),
    .i_req(req),
    .i_req_tgt(req_tgt),
    .o_req_ready(req_ready),
    .i_req_kill(req_kill),
    .o_lrsp_valid(lrsp_valid),
    .o_lrsp(lrsp),
    .o_rsp_valid(rsp_valid),
    .o_rsp(rsp),
    .o_slice_req_valid(slice_req_valid),
    .o_slice_req(slice_req),
    .i_slice_req_ready(slice_req_ready),
    .o_slice_req_kill(slice_req_kill),
    .i_slice_rsp_valid(slice_rsp_valid),
    .i_slice_rsp(slice_rsp),
    .o_slice_rsp_ready(slice_rsp_ready),
    .o_ctrl_req_valid(ctrl_req_valid),
    .o_ctrl_req(ctrl_req),
    .i_ctrl_req_ready(ctrl_req_ready),
    .i_ctrl_rsp_valid(ctrl_rsp_valid),
    .i_ctrl_rsp(ctrl_rsp),
    .o_ctrl_rsp_ready(ctrl_rsp_ready),
    .o_meg_req_valid(meg_req_valid),
    .o_meg_req(meg_req),
    .i_meg_req_ready(meg_req_ready),
    .i_meg_rsp_valid(meg_rsp_valid),
    .i_meg_rsp(meg_rsp),
    .o_meg_rsp_ready(meg_rsp_ready),
    .i_min_req_valid(min_req_valid),
    .i_min_req(min_req),
    .i_min_req_tgt(min_req_tgt),
    .o_min_req_ready(min_req_ready),
    .o_min_rsp_valid(min_rsp_valid),
    .o_min_rsp(min_rsp),
    .i_min_rsp_ready(min_rsp_ready)
  );

  // slices
  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_slice
    alp_slice u_slice (
      .i_clk(i_clk),
      .i_rst_n(rst_n[RST_SLICE+s]),
      .i_slice_id(slice_id_t'(s)),
      .i_req_valid(slice_req_valid[s]),
      .i_req(slice_req[s]),
      .o_req_ready(slice_req_ready[s]),
      .i_req_kill(slice_req_kill[s]),
      .o_rsp_valid(slice_rsp_valid[s]),
      .o_rsp(slice_rsp[s]),
      .i_rsp_ready(slice_rsp_ready[s]),
      .o_mreq_valid(mreq_valid[s]),
      .o_mreq(mreq[s]),
      .i_mreq_ready(mreq_ready[s]),
      .i_mrsp_valid(mrsp_valid[s]),
      .i_mrsp(mrsp[s]),
      .o_err_corrected(err_corrected[s]),
      .o_err_uncorrected(err_uncorrected[s]),
      .o_err_tag(err_tag[s]),
      .o_err_stale(err_stale[s])
    );
  end

  // memory switch and banks
  logic [NUM_BANKS-1:0] bank_init_done;
  logic [NUM_BANKS-1:0] bank_valid;
  logic [NUM_BANKS-1:0] bank_we;
  logic [NUM_BANKS-1:0][BANK_ROW_W-1:0] bank_row;
  logic [NUM_BANKS-1:0][BANK_TAG_W-1:0] bank_tag;
  beat_t [NUM_BANKS-1:0] bank_wdata;
  logic [NUM_BANKS-1:0] bank_rsp_valid;
  logic [NUM_BANKS-1:0] bank_rsp_ack;
  logic [NUM_BANKS-1:0][BANK_TAG_W-1:0] bank_rsp_tag;
  beat_t [NUM_BANKS-1:0] bank_rsp_rdata;

  alp_mem_switch u_mem_switch (
    .i_clk(i_clk),
    .i_rst_n(rst_n[RST_MEM_SWITCH]),
    .i_bank_defect(bank_defect),
    .o_mem_ready(mem_ready),
    .i_mreq_valid(mreq_valid),
    .i_mreq(mreq),
    .o_mreq_ready(mreq_ready),
    .o_mrsp_valid(mrsp_valid),
    .o_mrsp(mrsp),
    .i_bank_init_done(bank_init_done),
    .o_bank_valid(bank_valid),
    .o_bank_we(bank_we),
    .o_bank_row(bank_row),
    .o_bank_tag(bank_tag),
    .o_bank_wdata(bank_wdata),
    .i_bank_rsp_valid(bank_rsp_valid),
    .i_bank_rsp_ack(bank_rsp_ack),
    .i_bank_rsp_tag(bank_rsp_tag),
    .i_bank_rsp_rdata(bank_rsp_rdata)
  );

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    alp_bank #(
      .ROWS (BANK_ROWS),
      .TAG_W(BANK_TAG_W)
    ) u_bank (
      .i_clk(i_clk),
      .i_rst_n(rst_n[RST_BANK+b]),
      .o_init_done(bank_init_done[b]),
      .i_req_valid(bank_valid[b]),
      .i_req_we(bank_we[b]),
      .i_req_row(bank_row[b]),
      .i_req_tag(bank_tag[b]),
      .i_req_wdata(bank_wdata[b]),
      .o_rsp_valid(bank_rsp_valid[b]),
      .o_rsp_ack(bank_rsp_ack[b]),
      .o_rsp_tag(bank_rsp_tag[b]),
      .o_rsp_rdata(bank_rsp_rdata[b])
    );
  end

  // barrier, with the mesh tree for global barriers
  logic [MBAR_W-1:0] cluster_or;
  logic [MBAR_W-1:0] global_or;
  logic bar_join;

  alp_barrier u_barrier (
    .i_clk(i_clk),
    .i_rst_n(rst_n[RST_BARRIER]),
    .i_thread_enable(thread_enable),
    .i_scope(bar_scope),
    .i_mbar(mbar),
    .o_mbar_view(mbar_view),
    .o_cluster_or(cluster_or),
    .i_global_or(global_or)
  );

  alp_barrier_tree #(
    .MESH_X(MESH_X),
    .MESH_Y(MESH_Y)
  ) u_barrier_tree (
    .i_clk(i_clk),
    .i_axi_rst_n(i_axi_rst_n),
    .i_rst_n(rst_n[RST_BARRIER_TREE]),
    .i_cluster_or(cluster_or),
    .i_scope(bar_scope),
    .i_join(bar_join),
    .o_global_or(global_or),
    .o_bar_up(o_bar_up),
    .o_bar_down(o_bar_down),
    .o_bar_link_up(o_bar_link_up),
    .i_bar_up(i_bar_up),
    .i_bar_down(i_bar_down),
    .i_bar_link_up(i_bar_link_up)
  );

  // AXI4-Lite slave
  logic                   lw_valid;
  logic                   lw_ready;
  logic [LITE_ADDR_W-1:0] lw_addr;
  logic [           31:0] lw_data;
  logic [            3:0] lw_strb;
  logic                   lw_rsp_valid;
  logic                   lw_rsp_err;
  logic                   lw_rsp_ready;
  logic                   lr_valid;
  logic                   lr_ready;
  logic [LITE_ADDR_W-1:0] lr_addr;
  logic                   lr_rsp_valid;
  logic [           31:0] lr_rsp_data;
  logic                   lr_rsp_err;
  logic                   lr_rsp_ready;

  alp_axi_iso_lite u_lite_iso (
    .i_clk(i_clk),
    .i_axi_rst_n(i_axi_rst_n),
    .i_rst_n(rst_n[RST_ISO]),
    .i_awvalid(i_lite_awvalid),
    .o_awready(o_lite_awready),
    .i_awaddr(i_lite_awaddr),
    .i_wvalid(i_lite_wvalid),
    .o_wready(o_lite_wready),
    .i_wdata(i_lite_wdata),
    .i_wstrb(i_lite_wstrb),
    .o_bvalid(o_lite_bvalid),
    .i_bready(i_lite_bready),
    .o_bresp(o_lite_bresp),
    .i_arvalid(i_lite_arvalid),
    .o_arready(o_lite_arready),
    .i_araddr(i_lite_araddr),
    .o_rvalid(o_lite_rvalid),
    .i_rready(i_lite_rready),
    .o_rdata(o_lite_rdata),
    .o_rresp(o_lite_rresp),
    .o_wr_valid(lw_valid),
    .i_wr_ready(lw_ready),
    .o_wr_addr(lw_addr),
    .o_wr_data(lw_data),
    .o_wr_strb(lw_strb),
    .i_wr_rsp_valid(lw_rsp_valid),
    .i_wr_rsp_err(lw_rsp_err),
    .o_wr_rsp_ready(lw_rsp_ready),
    .o_rd_valid(lr_valid),
    .i_rd_ready(lr_ready),
    .o_rd_addr(lr_addr),
    .i_rd_rsp_valid(lr_rsp_valid),
    .i_rd_rsp_data(lr_rsp_data),
    .i_rd_rsp_err(lr_rsp_err),
    .o_rd_rsp_ready(lr_rsp_ready)
  );

  // block engine, between the banks, the AXI4 master and the mesh
  logic block_idle;
  logic iso_idle;
  logic be_awvalid;
  logic be_awready;
  logic [AXI_ID_W-1:0] be_awid;
  logic [AXI_ADDR_W-1:0] be_awaddr;
  logic [7:0] be_awlen;
  logic [2:0] be_awsize;
  logic [1:0] be_awburst;
  logic be_wvalid;
  logic be_wready;
  logic [AXI_DATA_W-1:0] be_wdata;
  logic [AXI_DATA_W/8-1:0] be_wstrb;
  logic be_wlast;
  logic be_bvalid;
  logic be_bready;
  logic [AXI_ID_W-1:0] be_bid;
  logic [1:0] be_bresp;
  logic be_arvalid;
  logic be_arready;
  logic [AXI_ID_W-1:0] be_arid;
  logic [AXI_ADDR_W-1:0] be_araddr;
  logic [7:0] be_arlen;
  logic [2:0] be_arsize;
  logic [1:0] be_arburst;
  logic be_rvalid;
  logic be_rready;
  logic [AXI_ID_W-1:0] be_rid;
  logic [AXI_DATA_W-1:0] be_rdata;
  logic [1:0] be_rresp;
  logic be_rlast;
  logic blk_cmd_valid;
  logic [63:0] blk_cmd;
  logic blk_cmd_ready;
  logic blk_done_valid;
  logic blk_done_err;
  logic engine_idle;
  logic blk_err_axi;
  logic blk_err_mesh;
  logic [BEAT_WORDS-1:0] blk_err_corrected;
  logic [BEAT_WORDS-1:0] blk_err_uncorrected;
  logic be_tx_valid;
  flit_t be_tx_flit;
  logic be_tx_ready;
  logic be_ack_valid;
  logic [TID_W-1:0] be_ack_id;
  logic [GEN_W-1:0] be_ack_gen;
  logic be_ack_err;
  logic be_rx_valid;
  flit_t be_rx_flit;
  logic be_rx_ready;
  logic be_rx_done_valid;
  logic be_rx_done_err;

  alp_block_engine #(
    .MESH_X(MESH_X),
    .MESH_Y(MESH_Y)
  ) u_block_engine (
    .i_clk(i_clk),
    .i_rst_n(rst_n[RST_BLOCK]),
    .i_cmd_valid(blk_cmd_valid),
    .i_cmd(blk_cmd),
    .o_cmd_ready(blk_cmd_ready),
    .o_done_valid(blk_done_valid),
    .o_done_err(blk_done_err),
    .o_idle(engine_idle),
    .i_tick(tick),
    .i_mem_size(mem_size),
    .o_err_corrected(blk_err_corrected),
    .o_err_uncorrected(blk_err_uncorrected),
    .o_mreq_valid(mreq_valid[MREQ_BLOCK]),
    .o_mreq(mreq[MREQ_BLOCK]),
    .i_mreq_ready(mreq_ready[MREQ_BLOCK]),
    .i_mrsp_valid(mrsp_valid[MREQ_BLOCK]),
    .i_mrsp(mrsp[MREQ_BLOCK]),
    .o_awvalid(be_awvalid),
    .i_awready(be_awready),
    .o_awid(be_awid),
    .o_awaddr(be_awaddr),
    .o_awlen(be_awlen),
    .o_awsize(be_awsize),
    .o_awburst(be_awburst),
    .o_wvalid(be_wvalid),
    .i_wready(be_wready),
    .o_wdata(be_wdata),
    .o_wstrb(be_wstrb),
    .o_wlast(be_wlast),
    .i_bvalid(be_bvalid),
    .o_bready(be_bready),
    .i_bid(be_bid),
    .i_bresp(be_bresp),
    .o_arvalid(be_arvalid),
    .i_arready(be_arready),
    .o_arid(be_arid),
    .o_araddr(be_araddr),
    .o_arlen(be_arlen),
    .o_arsize(be_arsize),
    .o_arburst(be_arburst),
    .i_rvalid(be_rvalid),
    .o_rready(be_rready),
    .i_rid(be_rid),
    .i_rdata(be_rdata),
    .i_rresp(be_rresp),
    .i_rlast(be_rlast),
    .o_tx_valid(be_tx_valid),
    .o_tx_flit(be_tx_flit),
    .i_tx_ready(be_tx_ready),
    .i_ack_valid(be_ack_valid),
    .i_ack_id(be_ack_id),
    .i_ack_gen(be_ack_gen),
    .i_ack_err(be_ack_err),
    .i_rx_valid(be_rx_valid),
    .i_rx_flit(be_rx_flit),
    .o_rx_ready(be_rx_ready),
    .o_rx_done_valid(be_rx_done_valid),
    .o_rx_done_err(be_rx_done_err),
    .o_err_axi(blk_err_axi),
    .o_err_mesh(blk_err_mesh)
  );

  // the engine counts as idle only once the isolation stage has no open burst either
  assign block_idle = engine_idle && iso_idle;

  alp_axi_iso_master u_axi_iso (
    .i_clk(i_clk),
    .i_axi_rst_n(i_axi_rst_n),
    .i_rst_n(rst_n[RST_ISO]),
    .i_be_awvalid(be_awvalid),
    .o_be_awready(be_awready),
    .i_be_awid(be_awid),
    .i_be_awaddr(be_awaddr),
    .i_be_awlen(be_awlen),
    .i_be_awsize(be_awsize),
    .i_be_awburst(be_awburst),
    .i_be_wvalid(be_wvalid),
    .o_be_wready(be_wready),
    .i_be_wdata(be_wdata),
    .i_be_wstrb(be_wstrb),
    .i_be_wlast(be_wlast),
    .o_be_bvalid(be_bvalid),
    .i_be_bready(be_bready),
    .o_be_bid(be_bid),
    .o_be_bresp(be_bresp),
    .i_be_arvalid(be_arvalid),
    .o_be_arready(be_arready),
    .i_be_arid(be_arid),
    .i_be_araddr(be_araddr),
    .i_be_arlen(be_arlen),
    .i_be_arsize(be_arsize),
    .i_be_arburst(be_arburst),
    .o_be_rvalid(be_rvalid),
    .i_be_rready(be_rready),
    .o_be_rid(be_rid),
    .o_be_rdata(be_rdata),
    .o_be_rresp(be_rresp),
    .o_be_rlast(be_rlast),
    .o_axi_awvalid(o_axi_awvalid),
    .i_axi_awready(i_axi_awready),
    .o_axi_awid(o_axi_awid),
    .o_axi_awaddr(o_axi_awaddr),
    .o_axi_awlen(o_axi_awlen),
    .o_axi_awsize(o_axi_awsize),
    .o_axi_awburst(o_axi_awburst),
    .o_axi_wvalid(o_axi_wvalid),
    .i_axi_wready(i_axi_wready),
    .o_axi_wdata(o_axi_wdata),
    .o_axi_wstrb(o_axi_wstrb),
    .o_axi_wlast(o_axi_wlast),
    .i_axi_bvalid(i_axi_bvalid),
    .o_axi_bready(o_axi_bready),
    .i_axi_bid(i_axi_bid),
    .i_axi_bresp(i_axi_bresp),
    .o_axi_arvalid(o_axi_arvalid),
    .i_axi_arready(i_axi_arready),
    .o_axi_arid(o_axi_arid),
    .o_axi_araddr(o_axi_araddr),
    .o_axi_arlen(o_axi_arlen),
    .o_axi_arsize(o_axi_arsize),
    .o_axi_arburst(o_axi_arburst),
    .i_axi_rvalid(i_axi_rvalid),
    .o_axi_rready(o_axi_rready),
    .i_axi_rid(i_axi_rid),
    .i_axi_rdata(i_axi_rdata),
    .i_axi_rresp(i_axi_rresp),
    .i_axi_rlast(i_axi_rlast),
    .o_idle(iso_idle)
  );

  // normal non-cacheable bufferable, data, secure
  assign o_axi_awcache = 4'b0011;
  assign o_axi_awprot  = 3'b000;
  assign o_axi_arcache = 4'b0011;
  assign o_axi_arprot  = 3'b000;

  // trace unit
  logic trace_enable;
  logic trace_stall;
  logic trace_stop_mode;
  logic [NUM_THREADS-1:0] trace_mask;
  logic [TRACE_PTR_W-1:0] trace_rptr;
  logic trace_lost_clear;
  logic trace_active;
  logic trace_full;
  logic trace_stopped;
  logic trace_wrapped;
  logic [TRACE_PTR_W-1:0] trace_wptr;
  logic [31:0] trace_lost;
  logic trace_full_set;
  logic trace_stopped_set;
  logic [63:0] trace_data;
  logic trace_data_valid;
  logic [TRACE_PTR_W-1:0] trace_data_ptr;

  alp_trace u_trace (
    .i_clk(i_clk),
    .i_rst_n(rst_n[RST_TRACE]),
    .i_evt(trace_evt),
    .o_hold(trace_hold),
    .i_enable(trace_enable),
    .i_stall(trace_stall),
    .i_stop_mode(trace_stop_mode),
    .i_mask(trace_mask),
    .i_rptr(trace_rptr),
    .i_lost_clear(trace_lost_clear),
    .o_active(trace_active),
    .o_full(trace_full),
    .o_stopped(trace_stopped),
    .o_wrapped(trace_wrapped),
    .o_wptr(trace_wptr),
    .o_lost(trace_lost),
    .o_full_set(trace_full_set),
    .o_stopped_set(trace_stopped_set),
    .o_data(trace_data),
    .o_data_valid(trace_data_valid),
    .o_data_ptr(trace_data_ptr)
  );

  // control block
  logic [MESH_ERR_W-1:0] mesh_err_count;

  assign mesh_err_count = MESH_ERR_W'($countones(
      rsp_stale
  )) + MESH_ERR_W'(mesh_err_drop) + MESH_ERR_W'(blk_err_mesh);

  alp_ctrl #(
    .ERR_SOURCES(ERR_SOURCES)
  ) u_ctrl (
    .i_clk(i_clk),
    .i_rst_n(rst_n[RST_CTRL]),
    .i_cluster_id(CLUSTER_ID),
    .i_lw_valid(lw_valid),
    .o_lw_ready(lw_ready),
    .i_lw_addr(lw_addr),
    .i_lw_data(lw_data),
    .i_lw_strb(lw_strb),
    .o_lw_rsp_valid(lw_rsp_valid),
    .o_lw_rsp_err(lw_rsp_err),
    .i_lw_rsp_ready(lw_rsp_ready),
    .i_lr_valid(lr_valid),
    .o_lr_ready(lr_ready),
    .i_lr_addr(lr_addr),
    .o_lr_rsp_valid(lr_rsp_valid),
    .o_lr_rsp_data(lr_rsp_data),
    .o_lr_rsp_err(lr_rsp_err),
    .i_lr_rsp_ready(lr_rsp_ready),
    .i_req_valid(ctrl_req_valid),
    .o_req_ready(ctrl_req_ready),
    .i_req(ctrl_req),
    .o_rsp_valid(ctrl_rsp_valid),
    .o_rsp(ctrl_rsp),
    .i_rsp_ready(ctrl_rsp_ready),
    .o_mreq_valid(mreq_valid[MREQ_CTRL]),
    .o_mreq(mreq[MREQ_CTRL]),
    .i_mreq_ready(mreq_ready[MREQ_CTRL]),
    .i_mrsp_valid(mrsp_valid[MREQ_CTRL]),
    .i_mrsp(mrsp[MREQ_CTRL]),
    .i_mem_ready(mem_ready),
    .o_boot_pc(boot_pc),
    .o_start(start),
    .o_stop(stop),
    .i_running(running),
    .i_stopped(stopped),
    .o_msip(msip),
    .o_tick(tick),
    .o_thread_enable(thread_enable),
    .o_bar_scope(bar_scope),
    .o_mbar_preset_valid(mbar_preset_valid),
    .o_mbar_preset(mbar_preset),
    .o_bar_join(bar_join),
    .o_bank_defect(bank_defect),
    .o_mem_size(mem_size),
    .o_slice_subst(slice_subst),
    .i_block_idle(block_idle),
    .i_err_corrected(err_corrected),
    .i_err_uncorrected(err_uncorrected),
    .i_err_tag(err_tag),
    .i_err_mesh(mesh_err_count),
    .i_err_axi(blk_err_axi),
    .i_err_stale(err_stale),
    .o_irq(o_irq),
    .o_block_cmd_valid(blk_cmd_valid),
    .o_block_cmd(blk_cmd),
    .i_block_done(blk_done_valid),
    .i_block_err(blk_done_valid && blk_done_err),
    .i_block_err_corrected(blk_err_corrected),
    .i_block_err_uncorrected(blk_err_uncorrected),
    .o_trace_enable(trace_enable),
    .o_trace_stall(trace_stall),
    .o_trace_stop_mode(trace_stop_mode),
    .o_trace_mask(trace_mask),
    .o_trace_rptr(trace_rptr),
    .o_trace_lost_clear(trace_lost_clear),
    .i_trace_active(trace_active),
    .i_trace_full(trace_full),
    .i_trace_stopped(trace_stopped),
    .i_trace_wrapped(trace_wrapped),
    .i_trace_wptr(trace_wptr),
    .i_trace_lost(trace_lost),
    .i_trace_full_set(trace_full_set),
    .i_trace_stopped_set(trace_stopped_set),
    .i_trace_data(trace_data),
    .i_trace_data_valid(trace_data_valid),
    .i_trace_data_ptr(trace_data_ptr)
  );

  // mesh: router and mesh interface
  logic inj_valid;
  flit_t inj_flit;
  logic [NUM_VCS-1:0] inj_credit;
  logic ej_valid;
  flit_t ej_flit;
  logic [NUM_VCS-1:0] ej_credit;

  alp_router #(
    .MESH_X(MESH_X),
    .MESH_Y(MESH_Y)
  ) u_router (
    .i_clk(i_clk),
    .i_rst_n(fabric_rst_n[FABRIC_ROUTER]),
    .o_link_valid(o_mesh_valid),
    .o_link_flit(o_mesh_flit),
    .i_link_credit(i_mesh_credit),
    .i_link_up(i_mesh_link_up),
    .i_link_valid(i_mesh_valid),
    .i_link_flit(i_mesh_flit),
    .o_link_credit(o_mesh_credit),
    .o_link_up(o_mesh_link_up),
    .i_inj_valid(inj_valid),
    .i_inj_flit(inj_flit),
    .o_inj_credit(inj_credit),
    .o_ej_valid(ej_valid),
    .o_ej_flit(ej_flit),
    .i_ej_credit(ej_credit)
  );

  logic mesh_run_valid;
  logic [RUN_W-1:0] mesh_run;
  logic [(1<<RUN_W)-1:0] mesh_run_idle;
  logic mesh_sent_valid;
  logic [RUN_W-1:0] mesh_sent_run;
  logic mesh_answered_valid;
  logic [RUN_W-1:0] mesh_answered_run;

  // the run register sees the cluster reset through the mesh interface's leaf
  alp_mesh_run u_mesh_run (
    .i_clk(i_clk),
    .i_rst_n(fabric_rst_n[FABRIC_RUN]),
    .i_cluster_rst_n(rst_n[RST_MESH_IF]),
    .i_sent_valid(mesh_sent_valid),
    .i_sent_run(mesh_sent_run),
    .i_answered_valid(mesh_answered_valid),
    .i_answered_run(mesh_answered_run),
    .o_run_valid(mesh_run_valid),
    .o_run(mesh_run),
    .o_run_idle(mesh_run_idle)
  );

  alp_mesh_if #(
    .MESH_X(MESH_X),
    .MESH_Y(MESH_Y)
  ) u_mesh_if (
    .i_clk(i_clk),
    .i_rst_n(fabric_rst_n[FABRIC_MESH_IF]),
    .i_cluster_rst_n(rst_n[RST_MESH_IF]),
    .i_mem_size(mem_size),
    .i_slice_subst(slice_subst),
    .i_run_valid(mesh_run_valid),
    .i_run(mesh_run),
    .i_run_idle(mesh_run_idle),
    .o_sent_valid(mesh_sent_valid),
    .o_sent_run(mesh_sent_run),
    .o_answered_valid(mesh_answered_valid),
    .o_answered_run(mesh_answered_run),
    .o_inj_valid(inj_valid),
    .o_inj_flit(inj_flit),
    .i_inj_credit(inj_credit),
    .i_ej_valid(ej_valid),
    .i_ej_flit(ej_flit),
    .o_ej_credit(ej_credit),
    .i_meg_req_valid(meg_req_valid),
    .i_meg_req(meg_req),
    .o_meg_req_ready(meg_req_ready),
    .o_meg_rsp_valid(meg_rsp_valid),
    .o_meg_rsp(meg_rsp),
    .i_meg_rsp_ready(meg_rsp_ready),
    .o_min_req_valid(min_req_valid),
    .o_min_req(min_req),
    .o_min_req_tgt(min_req_tgt),
    .i_min_req_ready(min_req_ready),
    .i_min_rsp_valid(min_rsp_valid),
    .i_min_rsp(min_rsp),
    .o_min_rsp_ready(min_rsp_ready),
    .i_be_tx_valid(be_tx_valid),
    .i_be_tx_flit(be_tx_flit),
    .o_be_tx_ready(be_tx_ready),
    .o_be_ack_valid(be_ack_valid),
    .o_be_ack_id(be_ack_id),
    .o_be_ack_gen(be_ack_gen),
    .o_be_ack_err(be_ack_err),
    .o_be_rx_valid(be_rx_valid),
    .o_be_rx_flit(be_rx_flit),
    .i_be_rx_ready(be_rx_ready),
    .i_be_rx_done_valid(be_rx_done_valid),
    .i_be_rx_done_err(be_rx_done_err),
    .o_err_drop(mesh_err_drop)
  );

  // AxPROT of the control port is ignored
  // verilator lint_off UNUSEDSIGNAL
  logic unused;
  assign unused = ^{i_lite_awprot, i_lite_arprot, blk_cmd_ready};
  // verilator lint_on UNUSEDSIGNAL

  // top-level invariants
  a_disabled_never_run :
  assert property (@(posedge i_clk) disable iff (!rst_n[RST_CTRL]) (start & ~thread_enable) == '0);
  a_lite_idle_in_reset :
  assert property (@(posedge i_clk)
    !rst_n[RST_ISO] |-> !o_lite_awready && !o_lite_wready && !o_lite_arready);

endmodule
