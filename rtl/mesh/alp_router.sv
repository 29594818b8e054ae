module alp_router
  import alp_pkg::*;
#(
  parameter int unsigned MESH_X = 0,
  parameter int unsigned MESH_Y = 0,
  parameter int unsigned DEPTH = MESH_VC_DEPTH,
  parameter int unsigned WAKE_CYCLES = 16
) (
  input logic i_clk,
  input logic i_rst_n,

  // links, indexed by DIR_N, DIR_E, DIR_S, DIR_W
  output logic  [NUM_DIRS-1:0]              o_link_valid,
  output flit_t [NUM_DIRS-1:0]              o_link_flit,
  input  logic  [NUM_DIRS-1:0][NUM_VCS-1:0] i_link_credit,
  input  logic  [NUM_DIRS-1:0]              i_link_up,
  input  logic  [NUM_DIRS-1:0]              i_link_valid,
  input  flit_t [NUM_DIRS-1:0]              i_link_flit,
  output logic  [NUM_DIRS-1:0][NUM_VCS-1:0] o_link_credit,
  output logic  [NUM_DIRS-1:0]              o_link_up,

  // local port: injection from the mesh interface
  input  logic               i_inj_valid,
  input  flit_t              i_inj_flit,
  output logic [NUM_VCS-1:0] o_inj_credit,

  // local port: ejection to the mesh interface
  output logic               o_ej_valid,
  output flit_t              o_ej_flit,
  input  logic [NUM_VCS-1:0] i_ej_credit
);

  localparam int unsigned PORTS = NUM_PORTS_ROUTER;
  localparam int unsigned PORT_W = $clog2(NUM_PORTS_ROUTER);
  localparam int unsigned WAKE_W = $clog2(WAKE_CYCLES + 1);

  // port views, the local port last
  logic  [PORTS-1:0]              in_valid;
  flit_t [PORTS-1:0]              in_flit;
  logic  [PORTS-1:0]              up;
  logic  [PORTS-1:0]              up_r;
  logic  [PORTS-1:0][NUM_VCS-1:0] in_credit;
  logic  [PORTS-1:0][NUM_VCS-1:0] out_credit;
  logic  [PORTS-1:0]              out_valid;
  flit_t [PORTS-1:0]              out_flit;
  // the local port has no link-up output
  // verilator lint_off UNUSEDSIGNAL
  logic  [PORTS-1:0]              port_up;
  // verilator lint_on UNUSEDSIGNAL

  // After its own reset the router keeps every link down for WAKE_CYCLES, longer than the
  // round trip of a link. A neighbor's link-up can still be high from before a short reset
  // while its buffers hold flits, and flits sent before the neighbor saw the reset can still
  // arrive; both have drained by then.
  logic [WAKE_W-1:0] wake_r;
  logic awake;

  assign awake = (wake_r == WAKE_W'(WAKE_CYCLES));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wake_r <= '0;
    end else if (!awake) begin
      wake_r <= wake_r + 1'b1;
    end
  end

  assign in_valid = {i_inj_valid, i_link_valid};
  assign in_flit = {i_inj_flit, i_link_flit};
  assign up = {1'b1, i_link_up & {NUM_DIRS{awake}}};
  assign in_credit = {i_ej_credit, i_link_credit};

  assign o_link_valid = out_valid[NUM_DIRS-1:0];
  assign o_link_flit = out_flit[NUM_DIRS-1:0];
  assign o_link_credit = out_credit[NUM_DIRS-1:0];
  assign o_link_up = port_up[NUM_DIRS-1:0];
  assign o_ej_valid = out_valid[PORT_LOCAL];
  assign o_ej_flit = out_flit[PORT_LOCAL];
  assign o_inj_credit = out_credit[PORT_LOCAL];

  // link-up as seen in the previous cycle; the local port comes up after reset
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      up_r <= '0;
    end else begin
      up_r <= up;
    end
  end

  // input buffers
  logic  [PORTS-1:0][NUM_VCS-1:0]             vc_valid;
  flit_t [PORTS-1:0][NUM_VCS-1:0]             vc_flit;
  logic  [PORTS-1:0][NUM_VCS-1:0][PORT_W-1:0] vc_route;
  logic  [PORTS-1:0][NUM_VCS-1:0]             vc_head;
  logic  [PORTS-1:0][NUM_VCS-1:0]             pop;

  for (genvar p = 0; p < PORTS; p++) begin : g_in
    alp_router_input #(
      .MESH_X(MESH_X),
      .MESH_Y(MESH_Y),
      .DEPTH(DEPTH),
      .LINK(p != PORT_LOCAL)
    ) u_input (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(in_valid[p]),
      .i_flit(in_flit[p]),
      .i_link_up(up[p]),
      .i_link_up_r(up_r[p]),
      .i_awake(awake || (p == PORT_LOCAL)),
      .o_credit(out_credit[p]),
      .o_up(port_up[p]),
      .o_vc_valid(vc_valid[p]),
      .o_vc_flit(vc_flit[p]),
      .o_vc_route(vc_route[p]),
      .i_vc_pop(pop[p])
    );

    for (genvar v = 0; v < NUM_VCS; v++) begin : g_vc
      assign vc_head[p][v] = vc_flit[p][v].head;
    end
  end

  // separable allocation
  logic [PORTS-1:0][NUM_VCS-1:0] credit_ok;
  logic [PORTS-1:0][NUM_VCS-1:0] busy;
  logic [PORTS-1:0][NUM_VCS-1:0] drop;
  logic [PORTS-1:0][VC_W-1:0] in_vc;
  logic [PORTS-1:0] in_redirect;
  logic [PORTS-1:0] grant;
  logic [PORTS-1:0][PORT_W-1:0] grant_input;

  alp_router_alloc u_alloc (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_vc_valid(vc_valid),
    .i_vc_head(vc_head),
    .i_vc_route(vc_route),
    .i_out_up(up_r),
    .i_out_credit_ok(credit_ok),
    .i_out_busy(busy),
    .i_out_drop(drop),
    .o_pop(pop),
    .o_in_vc(in_vc),
    .o_in_redirect(in_redirect),
    .o_out_grant(grant),
    .o_out_input(grant_input)
  );

  // crossbar; a head turned away from a down link is marked undeliverable
  flit_t [PORTS-1:0] in_sel;
  flit_t [PORTS-1:0] xbar;

  always_comb begin
    for (int i = 0; i < PORTS; i++) begin
      in_sel[i] = vc_flit[i][in_vc[i]];
      if (in_redirect[i]) begin
        in_sel[i].data[FLIT_W-1] = 1'b1;
      end
    end
    for (int o = 0; o < PORTS; o++) begin
      xbar[o] = in_sel[grant_input[o]];
    end
  end

  // outputs
  for (genvar p = 0; p < PORTS; p++) begin : g_out
    alp_router_output #(
      .DEPTH(DEPTH)
    ) u_output (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_link_up(up[p]),
      .i_link_up_r(up_r[p]),
      .i_credit(in_credit[p]),
      .o_valid(out_valid[p]),
      .o_flit(out_flit[p]),
      .o_credit_ok(credit_ok[p]),
      .o_busy(busy[p]),
      .o_drop(drop[p]),
      .i_grant(grant[p]),
      .i_flit(xbar[p])
    );
  end

  a_links_down_waking :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !awake |-> (o_link_up == '0) && (o_link_valid == '0));
  a_idle_in_reset :
  assert property (@(posedge i_clk)
    !i_rst_n |-> (o_link_valid == '0) && (o_link_credit == '0) && (o_link_up == '0)
      && !o_ej_valid && (o_inj_credit == '0));

endmodule
