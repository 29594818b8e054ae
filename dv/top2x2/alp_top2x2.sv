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

  // the block engine is not built, so the master port is only watched
  logic  [NUM_CLUSTERS-1:0]                            axi_awvalid;
  logic  [NUM_CLUSTERS-1:0]                            axi_wvalid;
  logic  [NUM_CLUSTERS-1:0]                            axi_arvalid;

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

    // the master port's address, data and response fields are not looked at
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
      .i_axi_awready (1'b1),
      .o_axi_awid    (),
      .o_axi_awaddr  (),
      .o_axi_awlen   (),
      .o_axi_awsize  (),
      .o_axi_awburst (),
      .o_axi_awcache (),
      .o_axi_awprot  (),
      .o_axi_wvalid  (axi_wvalid[c]),
      .i_axi_wready  (1'b1),
      .o_axi_wdata   (),
      .o_axi_wstrb   (),
      .o_axi_wlast   (),
      .i_axi_bvalid  (1'b0),
      .o_axi_bready  (),
      .i_axi_bid     ('0),
      .i_axi_bresp   (2'b00),
      .o_axi_arvalid (axi_arvalid[c]),
      .i_axi_arready (1'b1),
      .o_axi_arid    (),
      .o_axi_araddr  (),
      .o_axi_arlen   (),
      .o_axi_arsize  (),
      .o_axi_arburst (),
      .o_axi_arcache (),
      .o_axi_arprot  (),
      .i_axi_rvalid  (1'b0),
      .o_axi_rready  (),
      .i_axi_rid     ('0),
      .i_axi_rdata   ('0),
      .i_axi_rresp   (2'b00),
      .i_axi_rlast   (1'b0),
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

    for (genvar d = 0; d < NUM_DIRS; d++) begin : g_watch
      assign o_mesh_credit[c][d] = |mesh_credit_out[c][d];
    end

  end

  assign o_axi_request  = axi_awvalid | axi_wvalid | axi_arvalid;
  assign o_mesh_valid   = mesh_valid_out;
  assign o_mesh_link_up = mesh_link_up_out;
  assign o_bar_link_up  = bar_link_up_out;

  // the router is not built, so every link must stay down and silent
  property p_links_down;
    @(posedge i_clk) disable iff (!i_axi_rst_n) (mesh_link_up_out == '0) && (mesh_valid_out == '0);
  endproperty
  a_links_down :
  assert property (p_links_down)
  else $error("mesh link raised or flit sent without a router");

  property p_master_idle;
    @(posedge i_clk) disable iff (!i_axi_rst_n) o_axi_request == '0;
  endproperty
  a_master_idle :
  assert property (p_master_idle)
  else $error("AXI4 master request without a block engine command");

endmodule
