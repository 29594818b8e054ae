module alp_cache_switch
  import alp_pkg::*, alp_cfg_pkg::*;
#(
  // answers that one slice may owe to other quads and the mesh; see owed_r
  parameter int unsigned OWED = 8
) (
  input logic i_clk,
  input logic i_rst_n,

  // threads
  input  logic  [NUM_THREADS-1:0] i_req_valid,
  input  creq_t [NUM_THREADS-1:0] i_req,
  input  tgt_t  [NUM_THREADS-1:0] i_req_tgt,
  output logic  [NUM_THREADS-1:0] o_req_ready,
  input  logic  [NUM_THREADS-1:0] i_req_kill,
  output logic  [NUM_THREADS-1:0] o_lrsp_valid,
  output crsp_t [NUM_THREADS-1:0] o_lrsp,
  output logic  [NUM_THREADS-1:0] o_rsp_valid,
  output crsp_t [NUM_THREADS-1:0] o_rsp,

  // slices
  output logic  [NUM_SLICES-1:0] o_slice_req_valid,
  output creq_t [NUM_SLICES-1:0] o_slice_req,
  input  logic  [NUM_SLICES-1:0] i_slice_req_ready,
  output logic  [NUM_SLICES-1:0] o_slice_req_kill,
  input  logic  [NUM_SLICES-1:0] i_slice_rsp_valid,
  input  crsp_t [NUM_SLICES-1:0] i_slice_rsp,
  output logic  [NUM_SLICES-1:0] o_slice_rsp_ready,

  // control block
  output logic  o_ctrl_req_valid,
  output creq_t o_ctrl_req,
  input  logic  i_ctrl_req_ready,
  input  logic  i_ctrl_rsp_valid,
  input  crsp_t i_ctrl_rsp,
  output logic  o_ctrl_rsp_ready,

  // mesh egress: requests to other clusters and their responses
  output logic  o_meg_req_valid,
  output creq_t o_meg_req,
  input  logic  i_meg_req_ready,
  input  logic  i_meg_rsp_valid,
  input  crsp_t i_meg_rsp,
  output logic  o_meg_rsp_ready,

  // mesh ingress: requests from other clusters and the responses to them
  input  logic  i_min_req_valid,
  input  creq_t i_min_req,
  input  tgt_t  i_min_req_tgt,
  output logic  o_min_req_ready,
  output logic  o_min_rsp_valid,
  output crsp_t o_min_rsp,
  input  logic  i_min_rsp_ready
);

  localparam int unsigned TPQ = THREADS_PER_QUAD;

  // target index: slices, then the control block and the mesh egress
  localparam int unsigned TARGETS = NUM_SLICES + 2;
  localparam int unsigned T_CTRL = NUM_SLICES;
  localparam int unsigned T_MEG = NUM_SLICES + 1;
  localparam int unsigned TIDX_W = $clog2(TARGETS);

  // source ports of a target: quads, then the mesh ingress
  localparam int unsigned PORTS = NUM_QUADS + 1;
  localparam int unsigned P_MESH = NUM_QUADS;

  // response sources and destinations
  localparam int unsigned SOURCES = NUM_SLICES + 2;
  localparam int unsigned S_CTRL = NUM_SLICES;
  localparam int unsigned S_MEG = NUM_SLICES + 1;
  localparam int unsigned DESTS = NUM_QUADS + 1;
  localparam int unsigned D_MESH = NUM_QUADS;
  localparam int unsigned DEST_W = $clog2(DESTS);

  // The credit loop from a concentrator to its target buffer, and from a source to its
  // destination buffer, is two cycles long, so two entries keep a path at one a cycle.
  localparam int unsigned BUF_DEPTH = 2;
  localparam int unsigned OWED_W = $clog2(OWED + 1);

  if (NUM_SLICES != NUM_QUADS) begin : g_bad_config
    $error("the cache switch expects one slice per quad");
  end

  function automatic logic [TIDX_W-1:0] target_index(tgt_t tgt);
    if (tgt == TGT_CTRL) begin
      return TIDX_W'(T_CTRL);
    end
    if (tgt == TGT_MESH) begin
      return TIDX_W'(T_MEG);
    end
    return TIDX_W'(tgt);
  endfunction

  // the cluster field of a destination matters only to the mesh interface
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic [DEST_W-1:0] dest_index(src_t dst);
    if (dst.mesh) begin
      return DEST_W'(D_MESH);
    end
    return DEST_W'(dst.id[TID_W-1:2]);
  endfunction

  function automatic logic own_quad(src_t dst, int unsigned slice);
    return !dst.mesh && (int'(dst.id[TID_W-1:2]) == slice);
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  logic [NUM_THREADS-1:0][TIDX_W-1:0] thread_tidx;
  logic [TIDX_W-1:0] mesh_tidx;

  // concentrator outputs, by quad and target
  logic [NUM_QUADS-1:0][TARGETS-1:0] conc_send;
  creq_t [NUM_QUADS-1:0][TARGETS-1:0] conc_req;
  logic [NUM_QUADS-1:0][TARGETS-1:0] conc_credit;

  logic [NUM_QUADS-1:0][TARGETS-1:0][TPQ-1:0] conc_ready;

  logic [TARGETS-1:0] mesh_send;
  creq_t [TARGETS-1:0] mesh_req;
  logic [TARGETS-1:0] mesh_ready;

  // the mesh egress takes nothing from the mesh ingress
  /* verilator lint_off UNUSEDSIGNAL */
  logic [TARGETS-1:0] mesh_credit;
  /* verilator lint_on UNUSEDSIGNAL */

  logic [TARGETS-1:0] tgt_valid;
  creq_t [TARGETS-1:0] tgt_req;
  logic [TARGETS-1:0] tgt_ready;
  logic [TARGETS-1:0] tgt_kill;

  // switched requests into each slice, and the hold that keeps them out
  logic [NUM_SLICES-1:0] slice_switched_take;
  logic [NUM_SLICES-1:0] slice_hold;

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      thread_tidx[t] = target_index(i_req_tgt[t]);
    end
    mesh_tidx = target_index(i_min_req_tgt);
  end

  // request side
  for (genvar q = 0; q < NUM_QUADS; q++) begin : g_quad
    for (genvar x = 0; x < TARGETS; x++) begin : g_conc
      if (x == q) begin : g_own
        assign conc_send[q][x] = 1'b0;
        assign conc_req[q][x]  = '0;
      end else begin : g_switched
        logic [TPQ-1:0] valid;

        for (genvar j = 0; j < TPQ; j++) begin : g_thread
          assign valid[j] = i_req_valid[q*TPQ+j] && (thread_tidx[q*TPQ+j] == TIDX_W'(x));
        end

        alp_switch_conc #(
          .INPUTS(TPQ),
          .CREDITS(BUF_DEPTH)
        ) u_conc (
          .i_clk(i_clk),
          .i_rst_n(i_rst_n),
          .i_valid(valid),
          .i_req(i_req[q*TPQ+:TPQ]),
          .o_ready(conc_ready[q][x]),
          .i_kill(i_req_kill[q*TPQ+:TPQ]),
          .o_valid(conc_send[q][x]),
          .o_req(conc_req[q][x]),
          .i_credit(conc_credit[q][x])
        );
      end
    end
  end

  for (genvar x = 0; x < TARGETS; x++) begin : g_mesh_conc
    if (x == T_MEG) begin : g_none
      assign mesh_send[x]  = 1'b0;
      assign mesh_req[x]   = '0;
      assign mesh_ready[x] = 1'b0;
    end else begin : g_conc
      logic valid;

      assign valid = i_min_req_valid && (mesh_tidx == TIDX_W'(x));

      alp_switch_conc #(
        .INPUTS(1),
        .CREDITS(BUF_DEPTH)
      ) u_conc (
        .i_clk(i_clk),
        .i_rst_n(i_rst_n),
        .i_valid(valid),
        .i_req(i_min_req),
        .o_ready(mesh_ready[x]),
        .i_kill(1'b0),
        .o_valid(mesh_send[x]),
        .o_req(mesh_req[x]),
        .i_credit(mesh_credit[x])
      );
    end
  end

  assign o_min_req_ready = |mesh_ready;

  for (genvar x = 0; x < TARGETS; x++) begin : g_target
    logic  [PORTS-1:0] buf_valid;
    creq_t [PORTS-1:0] buf_req;
    logic  [PORTS-1:0] credit;

    for (genvar p = 0; p < NUM_QUADS; p++) begin : g_port
      assign buf_valid[p] = conc_send[p][x];
      assign buf_req[p]   = conc_req[p][x];
      if (p != x) begin : g_credit
        assign conc_credit[p][x] = credit[p];
      end else begin : g_no_credit
        assign conc_credit[p][x] = 1'b0;
      end
    end
    assign buf_valid[P_MESH] = mesh_send[x];
    assign buf_req[P_MESH] = mesh_req[x];
    assign mesh_credit[x] = credit[P_MESH];

    if (x < NUM_SLICES) begin : g_slice
      logic [TPQ-1:0] direct_valid;
      logic [TPQ-1:0] direct_ready;

      for (genvar j = 0; j < TPQ; j++) begin : g_thread
        assign direct_valid[j] = i_req_valid[x*TPQ+j] && (thread_tidx[x*TPQ+j] == TIDX_W'(x));
        assign conc_ready[x][x][j] = direct_ready[j];
      end

      alp_switch_target #(
        .PORTS(PORTS),
        .HAS_DIRECT(1'b1),
        .DIRECT_PORT(x),
        .BUF_DEPTH(BUF_DEPTH)
      ) u_target (
        .i_clk(i_clk),
        .i_rst_n(i_rst_n),
        .i_buf_valid(buf_valid),
        .i_buf_req(buf_req),
        .o_credit(credit),
        .i_direct_valid(direct_valid),
        .i_direct_req(i_req[x*TPQ+:TPQ]),
        .o_direct_ready(direct_ready),
        .i_direct_kill(i_req_kill[x*TPQ+:TPQ]),
        .i_hold(slice_hold[x]),
        .o_switched_take(slice_switched_take[x]),
        .o_valid(tgt_valid[x]),
        .o_req(tgt_req[x]),
        .i_ready(tgt_ready[x]),
        .o_kill(tgt_kill[x])
      );
    end else begin : g_other
      alp_switch_target #(
        .PORTS(PORTS),
        .HAS_DIRECT(1'b0),
        .DIRECT_PORT(0),
        .BUF_DEPTH(BUF_DEPTH)
      ) u_target (
        .i_clk(i_clk),
        .i_rst_n(i_rst_n),
        .i_buf_valid(buf_valid),
        .i_buf_req(buf_req),
        .o_credit(credit),
        .i_direct_valid('0),
        .i_direct_req('0),
        // no direct port, and the control block and mesh egress answer through ready
        /* verilator lint_off PINCONNECTEMPTY */
        .o_direct_ready(),
        /* verilator lint_on PINCONNECTEMPTY */
        .i_direct_kill('0),
        .i_hold(1'b0),
        /* verilator lint_off PINCONNECTEMPTY */
        .o_switched_take(),
        /* verilator lint_on PINCONNECTEMPTY */
        .o_valid(tgt_valid[x]),
        .o_req(tgt_req[x]),
        .i_ready(tgt_ready[x]),
        .o_kill(tgt_kill[x])
      );
    end
  end

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      o_req_ready[t] = 1'b0;
      for (int x = 0; x < TARGETS; x++) begin
        o_req_ready[t] = o_req_ready[t] | conc_ready[t/TPQ][x][t%TPQ];
      end
    end
  end

  // target outputs
  always_comb begin
    for (int s = 0; s < NUM_SLICES; s++) begin
      o_slice_req_valid[s] = tgt_valid[s] && i_rst_n;
      o_slice_req[s] = tgt_req[s];
      o_slice_req_kill[s] = tgt_kill[s] && i_rst_n;
      tgt_ready[s] = i_slice_req_ready[s] && i_rst_n;
    end
    o_ctrl_req_valid = tgt_valid[T_CTRL] && i_rst_n;
    o_ctrl_req = tgt_req[T_CTRL];
    tgt_ready[T_CTRL] = i_ctrl_req_ready && i_rst_n;
    o_meg_req_valid = tgt_valid[T_MEG] && i_rst_n;
    o_meg_req = tgt_req[T_MEG];
    tgt_ready[T_MEG] = i_meg_req_ready && i_rst_n;
  end

  // response side
  logic [SOURCES-1:0] src_valid;
  crsp_t [SOURCES-1:0] src_rsp;
  logic [SOURCES-1:0] src_ready;
  crsp_t [SOURCES-1:0] src_out;

  logic [SOURCES-1:0][DEST_W-1:0] src_dest;
  logic [SOURCES-1:0][DESTS-1:0] src_send;
  logic [SOURCES-1:0][DESTS-1:0] src_credit;
  logic [SOURCES-1:0] src_sent;

  logic [NUM_SLICES-1:0] slice_own;

  always_comb begin
    for (int s = 0; s < NUM_SLICES; s++) begin
      slice_own[s] = own_quad(i_slice_rsp[s].dst, s);
      src_valid[s] = i_slice_rsp_valid[s] && !slice_own[s];
      src_rsp[s] = i_slice_rsp[s];
      o_slice_rsp_ready[s] = slice_own[s] ? i_rst_n : src_ready[s];
    end
    src_valid[S_CTRL] = i_ctrl_rsp_valid;
    src_rsp[S_CTRL] = i_ctrl_rsp;
    o_ctrl_rsp_ready = src_ready[S_CTRL];
    src_valid[S_MEG] = i_meg_rsp_valid;
    src_rsp[S_MEG] = i_meg_rsp;
    o_meg_rsp_ready = src_ready[S_MEG];
    for (int s = 0; s < SOURCES; s++) begin
      src_dest[s] = dest_index(src_rsp[s].dst);
    end
  end

  // own quad responses bypass the return stages
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      o_lrsp_valid[t] = i_slice_rsp_valid[t/TPQ] && slice_own[t/TPQ] && i_rst_n &&
                        (i_slice_rsp[t/TPQ].dst.id[1:0] == 2'(t % TPQ));
      o_lrsp[t] = i_slice_rsp[t/TPQ];
    end
  end

  for (genvar s = 0; s < SOURCES; s++) begin : g_src
    alp_switch_rsp_src #(
      .DESTS(DESTS),
      .DEPTH((s < NUM_SLICES) ? OWED : BUF_DEPTH),
      .CREDITS(BUF_DEPTH)
    ) u_src (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(src_valid[s]),
      .i_rsp(src_rsp[s]),
      .i_dest(src_dest[s]),
      .o_ready(src_ready[s]),
      .o_valid(src_send[s]),
      .o_rsp(src_out[s]),
      .i_credit(src_credit[s]),
      .o_sent(src_sent[s])
    );
  end

  // A slice queues every answer behind the one it presents, so an answer that the switch
  // refused would also stall the hits of the own quad. The switch therefore takes every
  // slice answer at once: switched requests enter a slice only while its source queue can
  // hold every answer still owed for them.
  logic [NUM_SLICES-1:0][OWED_W-1:0] owed_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      owed_r <= '0;
    end else begin
      for (int s = 0; s < NUM_SLICES; s++) begin
        owed_r[s] <= owed_r[s] + OWED_W'(slice_switched_take[s]) - OWED_W'(src_sent[s]);
      end
    end
  end

  always_comb begin
    for (int s = 0; s < NUM_SLICES; s++) begin
      slice_hold[s] = (owed_r[s] == OWED_W'(OWED));
    end
  end

  for (genvar d = 0; d < DESTS; d++) begin : g_dst
    localparam int unsigned OUTPUTS = (d == D_MESH) ? 1 : TPQ;

    logic  [SOURCES-1:0] valid;
    crsp_t [SOURCES-1:0] rsp;
    // credits of the pairs that have no link stay unused
    /* verilator lint_off UNUSEDSIGNAL */
    logic  [SOURCES-1:0] credit;
    /* verilator lint_on UNUSEDSIGNAL */
    logic  [OUTPUTS-1:0] out_valid;
    crsp_t [OUTPUTS-1:0] out_rsp;
    logic  [OUTPUTS-1:0] out_ready;

    // a slice never returns to its own quad here, nor the mesh egress to the mesh ingress
    for (genvar s = 0; s < SOURCES; s++) begin : g_pair
      if ((s == d && s < NUM_SLICES) || (s == S_MEG && d == D_MESH)) begin : g_none
        assign valid[s] = 1'b0;
        assign rsp[s] = '0;
        assign src_credit[s][d] = 1'b0;
      end else begin : g_link
        assign valid[s] = src_send[s][d];
        assign rsp[s] = src_out[s];
        assign src_credit[s][d] = credit[s];
      end
    end

    alp_switch_rsp_dst #(
      .SOURCES(SOURCES),
      .OUTPUTS(OUTPUTS),
      .DEPTH(BUF_DEPTH)
    ) u_dst (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(valid),
      .i_rsp(rsp),
      .o_credit(credit),
      .o_valid(out_valid),
      .o_rsp(out_rsp),
      .i_ready(out_ready)
    );

    if (d == D_MESH) begin : g_mesh
      assign o_min_rsp_valid = out_valid[0] && i_rst_n;
      assign o_min_rsp = out_rsp[0];
      assign out_ready[0] = i_min_rsp_ready && i_rst_n;
    end else begin : g_threads
      assign o_rsp_valid[d*TPQ+:TPQ] = out_valid & {TPQ{i_rst_n}};
      assign o_rsp[d*TPQ+:TPQ] = out_rsp;
      assign out_ready = '1;
    end
  end

  for (genvar t = 0; t < NUM_THREADS; t++) begin : g_thread_checks
    a_one_ready :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_req_ready[t] |-> i_req_valid[t]);
    a_kill_after_handshake :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_req_kill[t] |-> $past(
        i_req_valid[t] && o_req_ready[t]
    ));
    a_target_exists :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_req_valid[t] |-> (int'(i_req_tgt[t]) < NUM_SLICES) || (i_req_tgt[t] == TGT_CTRL) ||
        (i_req_tgt[t] == TGT_MESH));
  end

  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_slice_checks
    a_no_lost_rsp :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_slice_rsp_valid[s] && slice_own[s] |-> o_slice_rsp_ready[s]);
    a_slice_never_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_slice_rsp_valid[s] |-> o_slice_rsp_ready[s]);
    a_owed_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) owed_r[s] <= OWED_W'(OWED));
    a_owed_answered :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) src_sent[s] |-> owed_r[s] != '0);
    a_own_not_switched :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) src_send[s][s] == 1'b0);
  end

  a_min_target :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_min_req_valid |-> (int'(i_min_req_tgt) < NUM_SLICES) || (i_min_req_tgt == TGT_CTRL));
  a_meg_rsp_local :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_meg_rsp_valid |-> !i_meg_rsp.dst.mesh);
  a_min_ready_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(mesh_ready));

endmodule
