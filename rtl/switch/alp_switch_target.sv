module alp_switch_target
  import alp_pkg::*, alp_cfg_pkg::*;
#(
  parameter int unsigned PORTS = NUM_QUADS + 1,
  parameter bit HAS_DIRECT = 1'b0,
  parameter int unsigned DIRECT_PORT = 0,
  parameter int unsigned BUF_DEPTH = 2,
  localparam int unsigned PORT_W = (PORTS > 1) ? $clog2(PORTS) : 1,
  localparam int unsigned THREAD_W = $clog2(THREADS_PER_QUAD)
) (
  input logic i_clk,
  input logic i_rst_n,

  // switched ports, loaded by the concentrators on credit; the direct port has no buffer
  input  logic  [PORTS-1:0] i_buf_valid,
  /* verilator lint_off UNUSEDSIGNAL */
  input  creq_t [PORTS-1:0] i_buf_req,
  /* verilator lint_on UNUSEDSIGNAL */
  output logic  [PORTS-1:0] o_credit,

  // own quad, straight from the threads in their MEM cycle; unused without HAS_DIRECT
  /* verilator lint_off UNUSEDSIGNAL */
  input  logic  [THREADS_PER_QUAD-1:0] i_direct_valid,
  input  creq_t [THREADS_PER_QUAD-1:0] i_direct_req,
  output logic  [THREADS_PER_QUAD-1:0] o_direct_ready,
  input  logic  [THREADS_PER_QUAD-1:0] i_direct_kill,
  /* verilator lint_on UNUSEDSIGNAL */

  // switched ports are held back while i_hold is set; o_switched_take counts what they deliver
  input  logic i_hold,
  output logic o_switched_take,

  output logic  o_valid,
  output creq_t o_req,
  input  logic  i_ready,
  output logic  o_kill
);

  logic [PORTS-1:0] buf_valid;
  creq_t [PORTS-1:0] buf_head;
  logic [PORTS-1:0] buf_pop;

  logic [PORTS-1:0] port_req;
  logic [2**PORT_W-1:0] port_req_pad;
  logic [PORTS-1:0] arb_req;
  logic [PORTS-1:0] gnt;
  logic [PORT_W-1:0] gnt_idx;
  logic any_req;
  logic handshake;

  logic lock_r;
  logic [PORT_W-1:0] lock_idx_r;

  logic [THREADS_PER_QUAD-1:0] direct_gnt;
  logic [THREAD_W-1:0] direct_idx;
  logic direct_any;
  logic direct_take;
  logic s1_direct_r;
  logic [THREAD_W-1:0] s1_thread_r;

  // direct concentrator
  if (HAS_DIRECT) begin : g_direct
    alp_rr_arb #(
      .N(THREADS_PER_QUAD)
    ) u_direct_arb (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_req(i_direct_valid & {THREADS_PER_QUAD{i_rst_n}}),
      .i_advance(direct_take),
      .o_gnt(direct_gnt),
      .o_gnt_idx(direct_idx),
      .o_valid(direct_any)
    );
  end else begin : g_no_direct
    assign direct_gnt = '0;
    assign direct_idx = '0;
    assign direct_any = 1'b0;
  end

  // port buffers
  for (genvar p = 0; p < PORTS; p++) begin : g_buf
    if (HAS_DIRECT && (p == DIRECT_PORT)) begin : g_none
      assign buf_valid[p] = 1'b0;
      assign buf_head[p]  = '0;
    end else begin : g_fifo
      alp_switch_buf #(
        .WIDTH($bits(creq_t)),
        .DEPTH(BUF_DEPTH)
      ) u_buf (
        .i_clk(i_clk),
        .i_rst_n(i_rst_n),
        .i_push(i_buf_valid[p]),
        .i_data(i_buf_req[p]),
        .o_valid(buf_valid[p]),
        .o_data(buf_head[p]),
        .i_pop(buf_pop[p]),
        // the credits already bound the fill level
        /* verilator lint_off PINCONNECTEMPTY */
        .o_full(),
        .o_count()
        /* verilator lint_on PINCONNECTEMPTY */
      );
    end
  end

  // port requests
  always_comb begin
    port_req = buf_valid & {PORTS{!i_hold}};
    if (HAS_DIRECT) begin
      port_req[DIRECT_PORT] = direct_any;
    end
  end

  // padded to a power of two, so that every index value reads a defined bit
  always_comb begin
    port_req_pad = '0;
    port_req_pad[PORTS-1:0] = port_req;
  end

  // a stalled grant is held so that the output stays stable until taken
  always_comb begin
    arb_req = port_req;
    if (lock_r && port_req_pad[lock_idx_r]) begin
      arb_req = '0;
      arb_req[lock_idx_r] = 1'b1;
    end
  end

  alp_rr_arb #(
    .N(PORTS)
  ) u_arb (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_req(arb_req),
    .i_advance(handshake),
    .o_gnt(gnt),
    .o_gnt_idx(gnt_idx),
    .o_valid(any_req)
  );

  assign o_valid = any_req;
  assign handshake = any_req && i_ready;
  assign direct_take = HAS_DIRECT && handshake && (gnt_idx == PORT_W'(DIRECT_PORT));
  assign o_direct_ready = direct_take ? direct_gnt : '0;
  assign o_switched_take = handshake && !direct_take;
  assign buf_pop = handshake ? (gnt & buf_valid) : '0;

  // one-hot select
  always_comb begin
    o_req = '0;
    for (int p = 0; p < PORTS; p++) begin
      if (HAS_DIRECT && (p == DIRECT_PORT)) begin
        if (gnt[p]) begin
          o_req = o_req | i_direct_req[direct_idx];
        end
      end else if (gnt[p]) begin
        o_req = o_req | buf_head[p];
      end
    end
  end

  // credit return
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_credit <= '0;
      lock_r <= 1'b0;
      lock_idx_r <= '0;
      s1_direct_r <= 1'b0;
      s1_thread_r <= '0;
    end else begin
      o_credit <= buf_pop;
      lock_r <= any_req && !i_ready;
      lock_idx_r <= gnt_idx;
      s1_direct_r <= direct_take;
      s1_thread_r <= direct_idx;
    end
  end

  // the direct request is in S1 when its kill arrives
  assign o_kill = s1_direct_r && i_direct_kill[s1_thread_r];

  if (HAS_DIRECT) begin : g_direct_checks
    a_direct_no_buffer :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_buf_valid[DIRECT_PORT]);
    a_hold_not_locked :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_hold && lock_r |-> (lock_idx_r == PORT_W'(DIRECT_PORT)));
  end

  a_stable_when_stalled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_valid && !i_ready && !(HAS_DIRECT && gnt_idx == PORT_W'(DIRECT_PORT))
    |=> o_valid && $stable(
      o_req
  ));
  a_kill_after_direct :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_kill |-> s1_direct_r);

endmodule
