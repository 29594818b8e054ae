module alp_equiv_router_alloc_miter
  import alp_pkg::*;
#(
  localparam int unsigned PORTS = NUM_PORTS_ROUTER,
  localparam int unsigned PORT_W = $clog2(NUM_PORTS_ROUTER)
) (
  input logic i_clk,
  input logic i_rst_n,

  input logic [PORTS-1:0][NUM_VCS-1:0]             i_vc_valid,
  input logic [PORTS-1:0][NUM_VCS-1:0]             i_vc_head,
  input logic [PORTS-1:0][NUM_VCS-1:0][PORT_W-1:0] i_vc_route,
  input logic [PORTS-1:0]                          i_out_up,
  input logic [PORTS-1:0][NUM_VCS-1:0]             i_out_credit_ok,
  input logic [PORTS-1:0][NUM_VCS-1:0]             i_out_busy,
  input logic [PORTS-1:0][NUM_VCS-1:0]             i_out_drop
);

  // every output of the unit, gold first
  typedef struct packed {
    logic [PORTS-1:0][NUM_VCS-1:0] pop;
    logic [PORTS-1:0][VC_W-1:0] in_vc;
    logic [PORTS-1:0] in_redirect;
    logic [PORTS-1:0] out_grant;
    logic [PORTS-1:0][PORT_W-1:0] out_input;
  } alloc_out_t;

  alloc_out_t gold;
  alloc_out_t gate;

  alp_router_alloc u_gold (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_vc_valid(i_vc_valid),
    .i_vc_head(i_vc_head),
    .i_vc_route(i_vc_route),
    .i_out_up(i_out_up),
    .i_out_credit_ok(i_out_credit_ok),
    .i_out_busy(i_out_busy),
    .i_out_drop(i_out_drop),
    .o_pop(gold.pop),
    .o_in_vc(gold.in_vc),
    .o_in_redirect(gold.in_redirect),
    .o_out_grant(gold.out_grant),
    .o_out_input(gold.out_input)
  );

  alp_router_alloc_gate u_gate (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_vc_valid(i_vc_valid),
    .i_vc_head(i_vc_head),
    .i_vc_route(i_vc_route),
    .i_out_up(i_out_up),
    .i_out_credit_ok(i_out_credit_ok),
    .i_out_busy(i_out_busy),
    .i_out_drop(i_out_drop),
    .o_pop(gate.pop),
    .o_in_vc(gate.in_vc),
    .o_in_redirect(gate.in_redirect),
    .o_out_grant(gate.out_grant),
    .o_out_input(gate.out_input)
  );

  // the first cycle is a reset; later resets are free
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  // the input buffers hold a body flit of a VC only after the head of its packet has left
  logic [PORTS-1:0][NUM_VCS-1:0] head_left_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_left_r <= '0;
    end else begin
      head_left_r <= head_left_r | (gold.pop & i_vc_head);
    end
  end

  always_comb begin
    if (!started_r) begin
      assume (!i_rst_n);
    end
    assume ((i_vc_valid & ~i_vc_head & ~head_left_r) == '0);
  end

  always_comb begin
    assert (gold == gate);
  end

endmodule
