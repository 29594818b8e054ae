module alp_top2x2
  import alp_pkg::*;
#(
  parameter int unsigned MESH_W = 2,
  parameter int unsigned MESH_H = 2,
  localparam int unsigned NUM_CLUSTERS = MESH_W * MESH_H
) (
  input logic                    i_clk,
  input logic                    i_axi_rst_n,
  input logic [NUM_CLUSTERS-1:0] i_rst_n,

  // AXI4-Lite slaves, cluster c = y * MESH_W + x
  input  logic [NUM_CLUSTERS-1:0]                  i_lite_awvalid,
  output logic [NUM_CLUSTERS-1:0]                  o_lite_awready,
  input  logic [NUM_CLUSTERS-1:0][LITE_ADDR_W-1:0] i_lite_awaddr,
  input  logic [NUM_CLUSTERS-1:0]                  i_lite_wvalid,
  output logic [NUM_CLUSTERS-1:0]                  o_lite_wready,
  input  logic [NUM_CLUSTERS-1:0][           31:0] i_lite_wdata,
  input  logic [NUM_CLUSTERS-1:0][            3:0] i_lite_wstrb,
  output logic [NUM_CLUSTERS-1:0]                  o_lite_bvalid,
  input  logic [NUM_CLUSTERS-1:0]                  i_lite_bready,
  output logic [NUM_CLUSTERS-1:0][            1:0] o_lite_bresp,
  input  logic [NUM_CLUSTERS-1:0]                  i_lite_arvalid,
  output logic [NUM_CLUSTERS-1:0]                  o_lite_arready,
  input  logic [NUM_CLUSTERS-1:0][LITE_ADDR_W-1:0] i_lite_araddr,
  output logic [NUM_CLUSTERS-1:0]                  o_lite_rvalid,
  input  logic [NUM_CLUSTERS-1:0]                  i_lite_rready,
  output logic [NUM_CLUSTERS-1:0][           31:0] o_lite_rdata,
  output logic [NUM_CLUSTERS-1:0][            1:0] o_lite_rresp,

  // observed only
  output logic [NUM_CLUSTERS-1:0]               o_axi_request,
  output logic [NUM_CLUSTERS-1:0][NUM_DIRS-1:0] o_mesh_valid,
  output flit_t [NUM_CLUSTERS-1:0][NUM_DIRS-1:0] o_mesh_flit,
  output logic [NUM_CLUSTERS-1:0][NUM_DIRS-1:0] o_mesh_link_up,
  output logic [NUM_CLUSTERS-1:0][NUM_DIRS-1:0] o_mesh_credit,
  output logic [NUM_CLUSTERS-1:0][NUM_DIRS-1:0] o_bar_link_up,
  output logic [NUM_CLUSTERS-1:0]               o_irq
);

  localparam int unsigned OPPOSITE_STEP = 2;

  // cluster on the other side of link d, or NUM_CLUSTERS at the edge
  function automatic int unsigned neighbor(int unsigned c, int unsigned d);
    int unsigned x;
    int unsigned y;
    x = c % MESH_W;
    y = c / MESH_W;
    case (d)
      DIR_N:   return (y == 0) ? NUM_CLUSTERS : c - MESH_W;
      DIR_E:   return (x == MESH_W - 1) ? NUM_CLUSTERS : c + 1;
      DIR_S:   return (y == MESH_H - 1) ? NUM_CLUSTERS : c + MESH_W;
      default: return (x == 0) ? NUM_CLUSTERS : c - 1;
    endcase
  endfunction

  // link wires, as each cluster drives and receives them
  logic  [NUM_CLUSTERS-1:0][NUM_DIRS-1:0]              mesh_valid_out;
  flit_t [NUM_CLUSTERS-1:0][NUM_DIRS-1:0]              mesh_flit_out;
  logic  [NUM_CLUSTERS-1:0][NUM_DIRS-1:0][NUM_VCS-1:0] mesh_credit_out;
  logic  [NUM_CLUSTERS-1:0][NUM_DIRS-1:0]              mesh_link_up_out;
  logic  [NUM_CLUSTERS-1:0][NUM_DIRS-1:0][ MBAR_W-1:0] bar_up_out;
  logic  [NUM_CLUSTERS-1:0][NUM_DIRS-1:0][ MBAR_W-1:0] bar_down_out;
  logic  [NUM_CLUSTERS-1:0][NUM_DIRS-1:0]              bar_link_up_out;

  logic  [NUM_CLUSTERS-1:0][NUM_DIRS-1:0]              mesh_valid_in;
  flit_t [NUM_CLUSTERS-1:0][NUM_DIRS-1:0]              mesh_flit_in;
  logic  [NUM_CLUSTERS-1:0][NUM_DIRS-1:0][NUM_VCS-1:0] mesh_credit_in;
  logic  [NUM_CLUSTERS-1:0][NUM_DIRS-1:0]              mesh_link_up_in;
  logic  [NUM_CLUSTERS-1:0][NUM_DIRS-1:0][ MBAR_W-1:0] bar_up_in;
  logic  [NUM_CLUSTERS-1:0][NUM_DIRS-1:0][ MBAR_W-1:0] bar_down_in;
  logic  [NUM_CLUSTERS-1:0][NUM_DIRS-1:0]              bar_link_up_in;

  // the AXI4 master of every cluster, with a memory of the fabric behind it
  logic  [NUM_CLUSTERS-1:0]                            axi_awvalid;
  logic  [NUM_CLUSTERS-1:0]                            axi_awready;
  logic  [NUM_CLUSTERS-1:0][        AXI_ID_W-1:0]      axi_awid;
  logic  [NUM_CLUSTERS-1:0][      AXI_ADDR_W-1:0]      axi_awaddr;
  logic  [NUM_CLUSTERS-1:0][                 7:0]      axi_awlen;
  logic  [NUM_CLUSTERS-1:0][                 2:0]      axi_awsize;
  logic  [NUM_CLUSTERS-1:0][                 1:0]      axi_awburst;
  logic  [NUM_CLUSTERS-1:0]                            axi_wvalid;
  logic  [NUM_CLUSTERS-1:0]                            axi_wready;
  logic  [NUM_CLUSTERS-1:0][      AXI_DATA_W-1:0]      axi_wdata;
  logic  [NUM_CLUSTERS-1:0][    AXI_DATA_W/8-1:0]      axi_wstrb;
  logic  [NUM_CLUSTERS-1:0]                            axi_wlast;
  logic  [NUM_CLUSTERS-1:0]                            axi_bvalid;
  logic  [NUM_CLUSTERS-1:0]                            axi_bready;
  logic  [NUM_CLUSTERS-1:0][        AXI_ID_W-1:0]      axi_bid;
  logic  [NUM_CLUSTERS-1:0][                 1:0]      axi_bresp;
  logic  [NUM_CLUSTERS-1:0]                            axi_arvalid;
  logic  [NUM_CLUSTERS-1:0]                            axi_arready;
  logic  [NUM_CLUSTERS-1:0][        AXI_ID_W-1:0]      axi_arid;
  logic  [NUM_CLUSTERS-1:0][      AXI_ADDR_W-1:0]      axi_araddr;
  logic  [NUM_CLUSTERS-1:0][                 7:0]      axi_arlen;
  logic  [NUM_CLUSTERS-1:0][                 2:0]      axi_arsize;
  logic  [NUM_CLUSTERS-1:0][                 1:0]      axi_arburst;
  logic  [NUM_CLUSTERS-1:0]                            axi_rvalid;
  logic  [NUM_CLUSTERS-1:0]                            axi_rready;
  logic  [NUM_CLUSTERS-1:0][        AXI_ID_W-1:0]      axi_rid;
  logic  [NUM_CLUSTERS-1:0][      AXI_DATA_W-1:0]      axi_rdata;
  logic  [NUM_CLUSTERS-1:0][                 1:0]      axi_rresp;
  logic  [NUM_CLUSTERS-1:0]                            axi_rlast;

  for (genvar c = 0; c < NUM_CLUSTERS; c++) begin : g_cluster

    // neighbors by direction, outer edges idle and down
    for (genvar d = 0; d < NUM_DIRS; d++) begin : g_link
      localparam int unsigned PEER = neighbor(c, d);
      localparam int unsigned PEER_DIR = (d + OPPOSITE_STEP) % NUM_DIRS;
      if (PEER < NUM_CLUSTERS) begin : g_inner
        assign mesh_valid_in[c][d]   = mesh_valid_out[PEER][PEER_DIR];
        assign mesh_flit_in[c][d]    = mesh_flit_out[PEER][PEER_DIR];
        assign mesh_credit_in[c][d]  = mesh_credit_out[PEER][PEER_DIR];
        assign mesh_link_up_in[c][d] = mesh_link_up_out[PEER][PEER_DIR];
        assign bar_up_in[c][d]       = bar_up_out[PEER][PEER_DIR];
        assign bar_down_in[c][d]     = bar_down_out[PEER][PEER_DIR];
        assign bar_link_up_in[c][d]  = bar_link_up_out[PEER][PEER_DIR];
      end else begin : g_edge
        assign mesh_valid_in[c][d]   = 1'b0;
        assign mesh_flit_in[c][d]    = '0;
        assign mesh_credit_in[c][d]  = '0;
        assign mesh_link_up_in[c][d] = 1'b0;
        assign bar_up_in[c][d]       = '0;
        assign bar_down_in[c][d]     = '0;
        assign bar_link_up_in[c][d]  = 1'b0;
      end
    end

    // cache and protection fields are not looked at
    // verilator lint_off PINCONNECTEMPTY
    alp_cluster #(
      .MESH_X(c % MESH_W),
      .MESH_Y(c / MESH_W)
    ) u_cluster (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n[c]),
      .i_axi_rst_n   (i_axi_rst_n),
      .i_lite_awvalid(i_lite_awvalid[c]),
      .o_lite_awready(o_lite_awready[c]),
      .i_lite_awaddr (i_lite_awaddr[c]),
      .i_lite_awprot (3'b000),
      .i_lite_wvalid (i_lite_wvalid[c]),
      .o_lite_wready (o_lite_wready[c]),
      .i_lite_wdata  (i_lite_wdata[c]),
      .i_lite_wstrb  (i_lite_wstrb[c]),
      .o_lite_bvalid (o_lite_bvalid[c]),
      .i_lite_bready (i_lite_bready[c]),
      .o_lite_bresp  (o_lite_bresp[c]),
      .i_lite_arvalid(i_lite_arvalid[c]),
      .o_lite_arready(o_lite_arready[c]),
      .i_lite_araddr (i_lite_araddr[c]),
      .i_lite_arprot (3'b000),
      .o_lite_rvalid (o_lite_rvalid[c]),
      .i_lite_rready (i_lite_rready[c]),
      .o_lite_rdata  (o_lite_rdata[c]),
      .o_lite_rresp  (o_lite_rresp[c]),
      .o_axi_awvalid (axi_awvalid[c]),
      .i_axi_awready (axi_awready[c]),
      .o_axi_awid    (axi_awid[c]),
      .o_axi_awaddr  (axi_awaddr[c]),
      .o_axi_awlen   (axi_awlen[c]),
      .o_axi_awsize  (axi_awsize[c]),
      .o_axi_awburst (axi_awburst[c]),
      .o_axi_awcache (),
      .o_axi_awprot  (),
      .o_axi_wvalid  (axi_wvalid[c]),
      .i_axi_wready  (axi_wready[c]),
      .o_axi_wdata   (axi_wdata[c]),
      .o_axi_wstrb   (axi_wstrb[c]),
      .o_axi_wlast   (axi_wlast[c]),
      .i_axi_bvalid  (axi_bvalid[c]),
      .o_axi_bready  (axi_bready[c]),
      .i_axi_bid     (axi_bid[c]),
      .i_axi_bresp   (axi_bresp[c]),
      .o_axi_arvalid (axi_arvalid[c]),
      .i_axi_arready (axi_arready[c]),
      .o_axi_arid    (axi_arid[c]),
      .o_axi_araddr  (axi_araddr[c]),
      .o_axi_arlen   (axi_arlen[c]),
      .o_axi_arsize  (axi_arsize[c]),
      .o_axi_arburst (axi_arburst[c]),
      .o_axi_arcache (),
      .o_axi_arprot  (),
      .i_axi_rvalid  (axi_rvalid[c]),
      .o_axi_rready  (axi_rready[c]),
      .i_axi_rid     (axi_rid[c]),
      .i_axi_rdata   (axi_rdata[c]),
      .i_axi_rresp   (axi_rresp[c]),
      .i_axi_rlast   (axi_rlast[c]),
      .o_mesh_valid  (mesh_valid_out[c]),
      .o_mesh_flit   (mesh_flit_out[c]),
      .i_mesh_credit (mesh_credit_in[c]),
      .i_mesh_link_up(mesh_link_up_in[c]),
      .i_mesh_valid  (mesh_valid_in[c]),
      .i_mesh_flit   (mesh_flit_in[c]),
      .o_mesh_credit (mesh_credit_out[c]),
      .o_mesh_link_up(mesh_link_up_out[c]),
      .o_bar_up      (bar_up_out[c]),
      .o_bar_down    (bar_down_out[c]),
      .o_bar_link_up (bar_link_up_out[c]),
      .i_bar_up      (bar_up_in[c]),
      .i_bar_down    (bar_down_in[c]),
      .i_bar_link_up (bar_link_up_in[c]),
      .o_irq         (o_irq[c])
    );
    // verilator lint_on PINCONNECTEMPTY

    alp_top2x2_axi_mem u_axi_mem (
      .i_clk    (i_clk),
      .i_rst_n  (i_axi_rst_n),
      .i_awvalid(axi_awvalid[c]),
      .o_awready(axi_awready[c]),
      .i_awid   (axi_awid[c]),
      .i_awaddr (axi_awaddr[c]),
      .i_awlen  (axi_awlen[c]),
      .i_awsize (axi_awsize[c]),
      .i_awburst(axi_awburst[c]),
      .i_wvalid (axi_wvalid[c]),
      .o_wready (axi_wready[c]),
      .i_wdata  (axi_wdata[c]),
      .i_wstrb  (axi_wstrb[c]),
      .i_wlast  (axi_wlast[c]),
      .o_bvalid (axi_bvalid[c]),
      .i_bready (axi_bready[c]),
      .o_bid    (axi_bid[c]),
      .o_bresp  (axi_bresp[c]),
      .i_arvalid(axi_arvalid[c]),
      .o_arready(axi_arready[c]),
      .i_arid   (axi_arid[c]),
      .i_araddr (axi_araddr[c]),
      .i_arlen  (axi_arlen[c]),
      .i_arsize (axi_arsize[c]),
      .i_arburst(axi_arburst[c]),
      .o_rvalid (axi_rvalid[c]),
      .i_rready (axi_rready[c]),
      .o_rid    (axi_rid[c]),
      .o_rdata  (axi_rdata[c]),
      .o_rresp  (axi_rresp[c]),
      .o_rlast  (axi_rlast[c])
    );

    for (genvar d = 0; d < NUM_DIRS; d++) begin : g_watch
      assign o_mesh_credit[c][d] = |mesh_credit_out[c][d];
    end

  end

  assign o_axi_request  = axi_awvalid | axi_wvalid | axi_arvalid;
  assign o_mesh_valid   = mesh_valid_out;
  assign o_mesh_flit    = mesh_flit_out;
  assign o_mesh_link_up = mesh_link_up_out;
  assign o_bar_link_up  = bar_link_up_out;

  // a flit goes only to a neighbor whose link is up, and never over an outer edge. A flit that
  // the router granted before it saw link-up fall may still leave in the cycle of the fall or
  // the next one, and the neighbor in reset drops it.
  property p_flit_needs_link;
    @(posedge i_clk) disable iff (!i_axi_rst_n)
      (mesh_valid_out & ~(mesh_link_up_in | $past(mesh_link_up_in) | $past(mesh_link_up_in, 2))) == '0;
  endproperty
  a_flit_needs_link :
  assert property (p_flit_needs_link)
  else $error("mesh flit sent toward a neighbor whose link-up is low");

endmodule
