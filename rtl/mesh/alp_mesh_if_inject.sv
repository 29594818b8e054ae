module alp_mesh_if_inject
  import alp_pkg::*;
#(
  parameter int unsigned SOURCES = 7,
  // the source whose packets span several flits on VC 0, and the one that shares that VC
  parameter int unsigned LINE_SOURCE = 2,
  parameter int unsigned SHARE_SOURCE = 0
) (
  input logic i_clk,
  input logic i_rst_n,

  input  logic  [SOURCES-1:0] i_valid,
  input  flit_t [SOURCES-1:0] i_flit,
  output logic  [SOURCES-1:0] o_take,
  // a line write has left its head and not yet its tail
  output logic                o_line_open,

  // router local port
  output logic               o_inj_valid,
  output flit_t              o_inj_flit,
  input  logic [NUM_VCS-1:0] i_inj_credit
);

  localparam int unsigned CREDIT_W = $clog2(MESH_VC_DEPTH + 1);

  logic [NUM_VCS-1:0][CREDIT_W-1:0] credit_r;
  logic line_open_r;
  logic inj_valid_r;
  flit_t inj_flit_r;

  logic [SOURCES-1:0] eligible;
  logic [SOURCES-1:0] gnt;
  logic [$clog2(SOURCES)-1:0] gnt_idx;
  logic send;
  flit_t pick;

  // While a line write is open on VC 0, no other packet may enter that VC.
  always_comb begin
    for (int s = 0; s < SOURCES; s++) begin
      eligible[s] = i_rst_n && i_valid[s] && (credit_r[i_flit[s].vc] != '0);
      if ((s == SHARE_SOURCE) && line_open_r && (i_flit[s].vc == VC_REQ0)) begin
        eligible[s] = 1'b0;
      end
    end
  end

  alp_rr_arb #(
    .N(SOURCES)
  ) u_arb (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_req(eligible),
    .i_advance(1'b1),
    .o_gnt(gnt),
    .o_gnt_idx(gnt_idx),
    .o_valid(send)
  );

  assign o_take = gnt;
  assign pick = i_flit[gnt_idx];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      inj_valid_r <= 1'b0;
      line_open_r <= 1'b0;
      for (int v = 0; v < NUM_VCS; v++) begin
        credit_r[v] <= CREDIT_W'(MESH_VC_DEPTH);
      end
    end else begin
      inj_valid_r <= send;
      for (int v = 0; v < NUM_VCS; v++) begin
        credit_r[v] <= credit_r[v] + CREDIT_W'(i_inj_credit[v])
                     - CREDIT_W'(send && (pick.vc == VC_W'(v)));
      end
      if (gnt[LINE_SOURCE]) begin
        line_open_r <= !pick.tail;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (send) begin
      inj_flit_r <= pick;
    end
  end

  assign o_line_open = line_open_r;
  assign o_inj_valid = inj_valid_r;
  assign o_inj_flit = inj_flit_r;

  for (genvar v = 0; v < NUM_VCS; v++) begin : g_credit_checks
    a_credit_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      credit_r[v] <= CREDIT_W'(MESH_VC_DEPTH));
    a_no_extra_credit :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_inj_credit[v] |-> credit_r[v] != CREDIT_W'(MESH_VC_DEPTH) ||
        (send && (pick.vc == VC_W'(v))));
  end

  a_send_with_credit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) send |-> credit_r[pick.vc] != '0);
  a_line_vc :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) gnt[LINE_SOURCE] |-> pick.vc == VC_REQ0);
  a_line_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    line_open_r && send && (pick.vc == VC_REQ0) |-> gnt[LINE_SOURCE] && !pick.head);
  a_take_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_take & ~i_valid) == '0);

endmodule
