module alp_router_alloc
  import alp_pkg::*;
#(
  localparam int unsigned PORTS = NUM_PORTS_ROUTER,
  localparam int unsigned PORT_W = $clog2(NUM_PORTS_ROUTER)
) (
  input logic i_clk,
  input logic i_rst_n,

  // buffer heads
  input logic [PORTS-1:0][NUM_VCS-1:0]             i_vc_valid,
  input logic [PORTS-1:0][NUM_VCS-1:0]             i_vc_head,
  input logic [PORTS-1:0][NUM_VCS-1:0][PORT_W-1:0] i_vc_route,

  // output state
  input logic [PORTS-1:0]              i_out_up,
  input logic [PORTS-1:0][NUM_VCS-1:0] i_out_credit_ok,
  input logic [PORTS-1:0][NUM_VCS-1:0] i_out_busy,
  input logic [PORTS-1:0][NUM_VCS-1:0] i_out_drop,

  // input side: the VC that each input offers and whether it won
  output logic [PORTS-1:0][NUM_VCS-1:0] o_pop,
  output logic [PORTS-1:0][VC_W-1:0]    o_in_vc,
  output logic [PORTS-1:0]              o_in_redirect,

  // output side: the winning input of each output
  output logic [PORTS-1:0]             o_out_grant,
  output logic [PORTS-1:0][PORT_W-1:0] o_out_input
);

  logic [PORTS-1:0][NUM_VCS-1:0][PORT_W-1:0] cur_out_r;
  logic [PORTS-1:0][NUM_VCS-1:0][PORT_W-1:0] target;
  logic [PORTS-1:0][NUM_VCS-1:0] redirect;
  logic [PORTS-1:0][NUM_VCS-1:0] eligible;
  logic [PORTS-1:0] up;

  logic [PORTS-1:0][NUM_VCS-1:0] in_gnt;
  logic [PORTS-1:0][VC_W-1:0] in_vc;
  logic [PORTS-1:0] in_req;
  logic [PORTS-1:0][PORT_W-1:0] in_target;
  logic [PORTS-1:0][PORTS-1:0] out_req;
  logic [PORTS-1:0][PORTS-1:0] out_gnt;
  logic [PORTS-1:0] win;

  // the local port never goes down
  always_comb begin
    up = i_out_up;
    up[PORT_LOCAL] = 1'b1;
  end

  // target and eligibility of every buffer head
  always_comb begin
    for (int i = 0; i < PORTS; i++) begin
      for (int v = 0; v < NUM_VCS; v++) begin
        logic [PORT_W-1:0] route;
        logic [PORT_W-1:0] out;
        route = i_vc_route[i][v];
        redirect[i][v] = i_vc_head[i][v] && !up[route];
        if (!i_vc_head[i][v]) begin
          out = cur_out_r[i][v];
        end else if (redirect[i][v]) begin
          out = PORT_W'(PORT_LOCAL);
        end else begin
          out = route;
        end
        target[i][v] = out;
        if (i_vc_head[i][v]) begin
          eligible[i][v] = i_vc_valid[i][v] && !i_out_busy[out][v] && i_out_credit_ok[out][v];
        end else begin
          eligible[i][v] = i_vc_valid[i][v] && (i_out_drop[out][v] || i_out_credit_ok[out][v]);
        end
      end
    end
  end

  // input stage: one VC per input
  for (genvar i = 0; i < PORTS; i++) begin : g_in
    alp_rr_arb #(
      .N(NUM_VCS)
    ) u_arb (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_req(eligible[i]),
      .i_advance(win[i]),
      .o_gnt(in_gnt[i]),
      .o_gnt_idx(in_vc[i]),
      .o_valid(in_req[i])
    );

    assign in_target[i] = target[i][in_vc[i]];
    assign o_in_redirect[i] = redirect[i][in_vc[i]];
  end

  // output stage: one input per output
  always_comb begin
    for (int o = 0; o < PORTS; o++) begin
      for (int i = 0; i < PORTS; i++) begin
        out_req[o][i] = in_req[i] && (in_target[i] == PORT_W'(o));
      end
    end
  end

  for (genvar o = 0; o < PORTS; o++) begin : g_out
    alp_rr_arb #(
      .N(PORTS)
    ) u_arb (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_req(out_req[o]),
      .i_advance(1'b1),
      .o_gnt(out_gnt[o]),
      .o_gnt_idx(o_out_input[o]),
      .o_valid(o_out_grant[o])
    );
  end

  always_comb begin
    win = '0;
    for (int o = 0; o < PORTS; o++) begin
      win = win | out_gnt[o];
    end
    for (int i = 0; i < PORTS; i++) begin
      o_pop[i] = in_gnt[i] & {NUM_VCS{win[i]}};
    end
  end

  assign o_in_vc = in_vc;

  // a packet's body follows its head
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cur_out_r <= '0;
    end else begin
      for (int i = 0; i < PORTS; i++) begin
        for (int v = 0; v < NUM_VCS; v++) begin
          if (o_pop[i][v] && i_vc_head[i][v]) begin
            cur_out_r[i][v] <= target[i][v];
          end
        end
      end
    end
  end

  // XY legality: a packet from north or south never turns east or west
  for (genvar i = 0; i < NUM_DIRS; i++) begin : g_check
    if (i == DIR_N || i == DIR_S) begin : g_column
      a_xy_turn :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        win[i] |-> (in_target[i] != PORT_W'(DIR_E)) && (in_target[i] != PORT_W'(DIR_W)));
    end
    a_no_uturn :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) win[i] |-> in_target[i] != PORT_W'(i));
  end

  for (genvar i = 0; i < PORTS; i++) begin : g_check_in
    logic [PORTS-1:0] granted_by;

    always_comb begin
      for (int o = 0; o < PORTS; o++) begin
        granted_by[o] = out_gnt[o][i];
      end
    end

    a_one_output :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(granted_by));
    a_target_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      in_req[i] |-> in_target[i] < PORT_W'(PORTS));
  end

endmodule
