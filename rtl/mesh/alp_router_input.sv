module alp_router_input
  import alp_pkg::*;
#(
  parameter int unsigned MESH_X = 0,
  parameter int unsigned MESH_Y = 0,
  parameter int unsigned DEPTH = MESH_VC_DEPTH,
  parameter bit LINK = 1'b1,
  localparam int unsigned PORT_W = $clog2(NUM_PORTS_ROUTER)
) (
  input logic i_clk,
  input logic i_rst_n,

  // upstream side
  input  logic               i_valid,
  input  flit_t              i_flit,
  input  logic               i_link_up,
  input  logic               i_link_up_r,
  input  logic               i_awake,
  output logic [NUM_VCS-1:0] o_credit,
  output logic               o_up,

  // buffer heads toward the allocator
  output logic  [NUM_VCS-1:0]             o_vc_valid,
  output flit_t [NUM_VCS-1:0]             o_vc_flit,
  output logic  [NUM_VCS-1:0][PORT_W-1:0] o_vc_route,
  input  logic  [NUM_VCS-1:0]             i_vc_pop
);

  localparam int unsigned ENTRY_W = $bits(flit_t) + PORT_W;
  localparam int unsigned CNT_W = $clog2(DEPTH + 1);
  localparam int unsigned COORD_W = CLUSTER_W / 2;
  localparam logic [COORD_W-1:0] HERE_X = COORD_W'(MESH_X);
  localparam logic [COORD_W-1:0] HERE_Y = COORD_W'(MESH_Y);

  localparam int unsigned DST_LSB = FLIT_W - PKT_HEAD_W + PKT_RET_W;

  // lookahead route, stored with the flit; the comparisons are constant at the mesh edge
  // verilator lint_off UNSIGNED
  function automatic logic [PORT_W-1:0] xy_route(logic [CLUSTER_W-1:0] dst);
    logic [COORD_W-1:0] dst_x;
    logic [COORD_W-1:0] dst_y;
    dst_x = dst[COORD_W-1:0];
    dst_y = dst[CLUSTER_W-1:COORD_W];
    if (dst_x > HERE_X) begin
      return PORT_W'(DIR_E);
    end
    if (dst_x < HERE_X) begin
      return PORT_W'(DIR_W);
    end
    if (dst_y > HERE_Y) begin
      return PORT_W'(DIR_S);
    end
    if (dst_y < HERE_Y) begin
      return PORT_W'(DIR_N);
    end
    return PORT_W'(PORT_LOCAL);
  endfunction
  // verilator lint_on UNSIGNED

  logic [PORT_W-1:0] in_route;
  logic accept;
  logic link_fall;

  logic up_r;
  logic recover_r;
  logic recover_nxt;
  logic [NUM_VCS-1:0] open_r;
  logic [NUM_VCS-1:0] open_nxt;
  logic [NUM_VCS-1:0] err_pending_r;
  logic [NUM_VCS-1:0] err_pending_nxt;
  logic [NUM_VCS-1:0] credit_r;

  logic [NUM_VCS-1:0] push;
  logic [NUM_VCS-1:0] err_push;
  logic [NUM_VCS-1:0] fifo_ready;
  logic [NUM_VCS-1:0][ENTRY_W-1:0] push_entry;
  logic [NUM_VCS-1:0][ENTRY_W-1:0] head_entry;
  // occupancy is tracked by the upstream credits instead
  // verilator lint_off UNUSEDSIGNAL
  logic [NUM_VCS-1:0][CNT_W-1:0] fifo_count;
  // verilator lint_on UNUSEDSIGNAL
  flit_t err_tail;

  assign in_route = xy_route(i_flit.data[DST_LSB+:CLUSTER_W]);
  // the mesh interface may send from the first cycle after reset
  assign accept = i_valid && (up_r || !LINK) && i_rst_n;
  assign link_fall = LINK && i_link_up_r && !i_link_up;

  always_comb begin
    err_tail = '0;
    err_tail.tail = 1'b1;
    err_tail.poison = ERR_TAIL_POISON;
    err_tail.data = ERR_TAIL_DATA;
  end

  // per-VC buffers
  for (genvar v = 0; v < NUM_VCS; v++) begin : g_vc
    flit_t err_flit;

    always_comb begin
      err_flit = err_tail;
      err_flit.vc = VC_W'(v);
    end

    // an error tail only enters a buffer while its link is silent
    assign err_push[v] = err_pending_r[v] && fifo_ready[v] && !(accept && (i_flit.vc == VC_W'(v)));
    assign push[v] = (accept && (i_flit.vc == VC_W'(v))) || err_push[v];
    assign push_entry[v] = err_push[v] ? {err_flit, PORT_W'(0)} : {i_flit, in_route};

    alp_fifo #(
      .WIDTH(ENTRY_W),
      .DEPTH(DEPTH)
    ) u_buffer (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(push[v]),
      .o_ready(fifo_ready[v]),
      .i_data(push_entry[v]),
      .o_valid(o_vc_valid[v]),
      .i_ready(i_vc_pop[v]),
      .o_data(head_entry[v]),
      .o_count(fifo_count[v])
    );

    assign o_vc_flit[v] = flit_t'(head_entry[v][ENTRY_W-1:PORT_W]);
    assign o_vc_route[v] = head_entry[v][PORT_W-1:0];
  end

  // open packets and error tails
  always_comb begin
    open_nxt = open_r;
    err_pending_nxt = err_pending_r & ~err_push;
    for (int v = 0; v < NUM_VCS; v++) begin
      if (accept && (i_flit.vc == VC_W'(v))) begin
        open_nxt[v] = !i_flit.tail;
      end
      if (err_push[v]) begin
        open_nxt[v] = 1'b0;
      end
    end
    // a packet whose error tail enters in this cycle is already closed
    if (link_fall) begin
      err_pending_nxt = err_pending_nxt | (open_r & ~err_push);
    end
  end

  // link-up toward the upstream returns only once the buffers are empty
  assign recover_nxt = link_fall || (recover_r && ((err_pending_r != '0) || (o_vc_valid != '0)));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      up_r <= 1'b0;
      recover_r <= 1'b0;
      open_r <= '0;
      err_pending_r <= '0;
      credit_r <= '0;
    end else begin
      up_r <= !recover_nxt && i_awake;
      recover_r <= recover_nxt;
      open_r <= open_nxt;
      err_pending_r <= err_pending_nxt;
      credit_r <= i_vc_pop;
    end
  end

  // entries freed while the link recovers belong to a sender that restarts from full credits
  assign o_credit = credit_r & {NUM_VCS{up_r && i_rst_n}};
  assign o_up = up_r && i_rst_n;

  a_no_overflow:
  assert property (@(posedge i_clk) disable iff (!i_rst_n) accept |-> fifo_ready[i_flit.vc]);
  // a flit that arrives while link-up is low was sent before the sender saw the fall, or
  // before it saw this router's reset, and is dropped
  if (LINK) begin : g_cover
    c_late_flit_dropped :
    cover property (@(posedge i_clk) disable iff (!i_rst_n) i_valid && !up_r);
  end
  a_pop_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_vc_pop & ~o_vc_valid) == '0);
  a_pop_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(i_vc_pop));
  a_head_on_closed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    accept && i_flit.head |-> !open_r[i_flit.vc]);
  a_body_on_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    accept && !i_flit.head |-> open_r[i_flit.vc]);
  a_err_tail_silent :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (err_pending_r != '0) |-> !i_valid);

endmodule
