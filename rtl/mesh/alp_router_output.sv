module alp_router_output
  import alp_pkg::*;
#(
  parameter int unsigned DEPTH = MESH_VC_DEPTH,
  localparam int unsigned CNT_W = $clog2(DEPTH + 1)
) (
  input logic i_clk,
  input logic i_rst_n,

  // downstream side
  input  logic               i_link_up,
  input  logic               i_link_up_r,
  input  logic [NUM_VCS-1:0] i_credit,
  output logic               o_valid,
  output flit_t              o_flit,

  // state toward the allocator
  output logic [NUM_VCS-1:0] o_credit_ok,
  output logic [NUM_VCS-1:0] o_busy,
  output logic [NUM_VCS-1:0] o_drop,

  // switch traversal
  input logic  i_grant,
  input flit_t i_flit
);

  logic [NUM_VCS-1:0][CNT_W-1:0] credit_r;
  logic [NUM_VCS-1:0][CNT_W-1:0] credit_nxt;
  logic [NUM_VCS-1:0] busy_r;
  logic [NUM_VCS-1:0] busy_nxt;
  logic [NUM_VCS-1:0] drop_r;
  logic [NUM_VCS-1:0] drop_nxt;
  logic [NUM_VCS-1:0] grant_vc;
  logic [NUM_VCS-1:0] send_vc;
  logic send;
  logic valid_r;
  flit_t flit_r;

  assign send = i_grant && !drop_r[i_flit.vc];

  always_comb begin
    for (int v = 0; v < NUM_VCS; v++) begin
      grant_vc[v] = i_grant && (i_flit.vc == VC_W'(v));
      send_vc[v] = send && (i_flit.vc == VC_W'(v));
    end
  end

  // credits: zero while down, full when the link comes up
  always_comb begin
    for (int v = 0; v < NUM_VCS; v++) begin
      if (!i_link_up) begin
        credit_nxt[v] = '0;
      end else if (!i_link_up_r) begin
        credit_nxt[v] = CNT_W'(DEPTH);
      end else begin
        credit_nxt[v] = credit_r[v] + CNT_W'(i_credit[v]) - CNT_W'(send_vc[v]);
      end
    end
  end

  // output VC ownership; a packet cut by a down link is dropped up to its tail
  always_comb begin
    for (int v = 0; v < NUM_VCS; v++) begin
      busy_nxt[v] = busy_r[v];
      if (grant_vc[v] && i_flit.head) begin
        busy_nxt[v] = 1'b1;
      end
      if (grant_vc[v] && i_flit.tail) begin
        busy_nxt[v] = 1'b0;
      end
      drop_nxt[v] = (drop_r[v] || (!i_link_up && busy_nxt[v])) && busy_nxt[v];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      credit_r <= '0;
      busy_r <= '0;
      drop_r <= '0;
      valid_r <= 1'b0;
    end else begin
      credit_r <= credit_nxt;
      busy_r <= busy_nxt;
      drop_r <= drop_nxt;
      valid_r <= send;
    end
  end

  always_ff @(posedge i_clk) begin
    if (send) begin
      flit_r <= i_flit;
    end
  end

  assign o_valid = valid_r && i_rst_n;
  assign o_flit = flit_r;

  always_comb begin
    for (int v = 0; v < NUM_VCS; v++) begin
      o_credit_ok[v] = (credit_r[v] != '0);
    end
  end
  assign o_busy = busy_r;
  assign o_drop = drop_r;

  for (genvar v = 0; v < NUM_VCS; v++) begin : g_check
    a_credit_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) credit_r[v] <= CNT_W'(DEPTH));
    a_credit_no_overflow :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_link_up && i_link_up_r && i_credit[v] |-> (credit_r[v] < CNT_W'(DEPTH)) || send_vc[v]);
    a_send_credit :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) send_vc[v] |-> credit_r[v] != '0);
    a_head_free :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      grant_vc[v] && i_flit.head |-> !busy_r[v]);
    a_body_owned :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      grant_vc[v] && !i_flit.head |-> busy_r[v]);
    a_drop_busy :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) drop_r[v] |-> busy_r[v]);
    a_down_no_credit :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_link_up_r |-> credit_r[v] == '0);
  end

  a_idle_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_valid);

endmodule
