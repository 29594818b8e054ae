module alp_switch_rsp_formal
  import alp_pkg::*, alp_cfg_pkg::*;
#(
    parameter  bit          LIVE     = 1'b0,
    parameter  bit          QUEUES   = 1'b1,
    parameter  int unsigned STALL    = 1,
    parameter  int unsigned DELIVER  = 12,
    parameter  int unsigned OWED     = 2,
    parameter  int unsigned FIX_SRC  = NUM_SLICES + 2,
    parameter  int unsigned FIX_DST  = NUM_THREADS + 1,
    localparam int unsigned SOURCES  = NUM_SLICES + 2,
    localparam int unsigned SRC_W    = $clog2(SOURCES),
    localparam int unsigned DESTS    = NUM_THREADS + 1,
    localparam int unsigned DEST_W   = $clog2(DESTS),
    localparam int unsigned THREAD_W = $clog2(NUM_THREADS)
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic [SOURCES-1:0] i_src_valid,
    input src_t [SOURCES-1:0] i_src_dst,
    input logic               i_min_rsp_ready,

    input logic [ SRC_W-1:0] i_watch_src,
    input logic [DEST_W-1:0] i_watch_dst,
    input logic              i_mark
);

  localparam int unsigned S_CTRL = NUM_SLICES;
  localparam int unsigned S_MEG = NUM_SLICES + 1;
  localparam int unsigned MESH_DEST = NUM_THREADS;
  localparam int unsigned TAG_W = 2;
  localparam int unsigned QUEUE = OWED + 3;
  localparam int unsigned QCNT_W = $clog2(QUEUE + 1);

  function automatic logic [DEST_W-1:0] dest_of(src_t dst);
    return dst.mesh ? DEST_W'(MESH_DEST) : DEST_W'(dst.id);
  endfunction

  // payload: mark and source index in data
  function automatic crsp_t make_rsp(src_t dst, logic [SRC_W-1:0] source, logic [TAG_W-1:0] mark);
    crsp_t rsp;
    rsp = '0;
    rsp.dst = dst;
    rsp.data[TAG_W-1:0] = mark;
    rsp.data[TAG_W+:SRC_W] = source;
    return rsp;
  endfunction

  function automatic logic [SRC_W-1:0] source_of(crsp_t rsp);
    return rsp.data[TAG_W+:SRC_W];
  endfunction

  // Two responses of the watched pair are marked, the second one after the first. The
  // marks can fall on any two, so order and uniqueness hold for every pair.
  localparam logic [TAG_W-1:0] MARK_FIRST = 2'd1;
  localparam logic [TAG_W-1:0] MARK_SECOND = 2'd2;

  logic  [  TAG_W-1:0] mark;
  crsp_t [SOURCES-1:0] src_rsp;
  logic  [SOURCES-1:0] src_ready;
  logic  [SOURCES-1:0] src_take;

  always_comb begin
    for (int s = 0; s < SOURCES; s++) begin
      src_rsp[s] = make_rsp(
        i_src_dst[s],
        SRC_W'(s),
        (SRC_W'(s) == i_watch_src && dest_of(
          i_src_dst[s]) == i_watch_dst) ? mark : '0
      );
    end
  end

  logic  [NUM_THREADS-1:0] o_lrsp_valid;
  crsp_t [NUM_THREADS-1:0] o_lrsp;
  logic  [NUM_THREADS-1:0] o_rsp_valid;
  crsp_t [NUM_THREADS-1:0] o_rsp;
  logic                    o_min_rsp_valid;
  crsp_t                   o_min_rsp;

  alp_cache_switch #(
      .OWED(OWED)
  ) u_switch (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_req_valid      ('0),
      .i_req            ('0),
      .i_req_tgt        ('0),
      .o_req_ready      (),
      .i_req_kill       ('0),
      .o_lrsp_valid     (o_lrsp_valid),
      .o_lrsp           (o_lrsp),
      .o_rsp_valid      (o_rsp_valid),
      .o_rsp            (o_rsp),
      .o_slice_req_valid(),
      .o_slice_req      (),
      .i_slice_req_ready('0),
      .o_slice_req_kill (),
      .i_slice_rsp_valid(i_src_valid[NUM_SLICES-1:0]),
      .i_slice_rsp      (src_rsp[NUM_SLICES-1:0]),
      .o_slice_rsp_ready(src_ready[NUM_SLICES-1:0]),
      .o_ctrl_req_valid (),
      .o_ctrl_req       (),
      .i_ctrl_req_ready (1'b0),
      .i_ctrl_rsp_valid (i_src_valid[S_CTRL]),
      .i_ctrl_rsp       (src_rsp[S_CTRL]),
      .o_ctrl_rsp_ready (src_ready[S_CTRL]),
      .o_meg_req_valid  (),
      .o_meg_req        (),
      .i_meg_req_ready  (1'b0),
      .i_meg_rsp_valid  (i_src_valid[S_MEG]),
      .i_meg_rsp        (src_rsp[S_MEG]),
      .o_meg_rsp_ready  (src_ready[S_MEG]),
      .i_min_req_valid  (1'b0),
      .i_min_req        ('0),
      .i_min_req_tgt    ('0),
      .o_min_req_ready  (),
      .o_min_rsp_valid  (o_min_rsp_valid),
      .o_min_rsp        (o_min_rsp),
      .i_min_rsp_ready  (i_min_rsp_ready)
  );

  assign src_take = i_src_valid & src_ready;

  // start in reset
  logic reset_seen_r = 1'b0;
  logic checking;

  always_ff @(posedge i_clk) begin
    reset_seen_r <= reset_seen_r || !i_rst_n;
  end

  assign checking = reset_seen_r && i_rst_n;

  // the watched pair
  logic [ SRC_W-1:0] watch_src_r;
  logic [DEST_W-1:0] watch_dst_r;
  logic              watch_own;
  logic              watch_mesh;

  always_ff @(posedge i_clk) begin
    watch_src_r <= i_watch_src;
    watch_dst_r <= i_watch_dst;
  end

  assign watch_mesh = (i_watch_dst == DEST_W'(MESH_DEST));
  assign watch_own  = !watch_mesh && (int'(i_watch_src) == int'(i_watch_dst) / THREADS_PER_QUAD);

  // interface rules of the sources and the mesh ingress
  logic [$clog2(STALL + 2)-1:0] stall_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stall_r <= '0;
    end else begin
      stall_r <= (o_min_rsp_valid && !i_min_rsp_ready) ? stall_r + 1'b1 : '0;
    end
  end

  // The rules that read harness state are sampled at the clock edge, so that the
  // simulation driver can change the inputs away from it. They start after the first
  // reset edge, before which the harness state is unknown in simulation.
  logic inputs_ok;

  always_comb begin
    if (!reset_seen_r) begin
      assume (!i_rst_n);
    end
    inputs_ok = (int'(i_watch_src) < SOURCES) && (int'(i_watch_dst) < DESTS);
    inputs_ok = inputs_ok && (FIX_SRC >= SOURCES || int'(i_watch_src) == FIX_SRC);
    inputs_ok = inputs_ok && (FIX_DST >= DESTS || int'(i_watch_dst) == FIX_DST);
    if (reset_seen_r) begin
      inputs_ok = inputs_ok && (i_watch_src == watch_src_r) && (i_watch_dst == watch_dst_r);
    end
    for (int s = 0; s < SOURCES; s++) begin
      inputs_ok = inputs_ok && (i_src_dst[s].mesh || int'(i_src_dst[s].id) < NUM_THREADS);
      inputs_ok = inputs_ok && (i_src_dst[s].mesh || i_src_dst[s].cluster == '0);
    end
    inputs_ok = inputs_ok && !i_src_dst[S_MEG].mesh;
    inputs_ok = inputs_ok && (!LIVE || int'(stall_r) < STALL || !o_min_rsp_valid || i_min_rsp_ready);
  end

  m_inputs :
  assume property (@(posedge i_clk) !reset_seen_r || inputs_ok);

  // arrivals at the watched destination
  logic  arrive;
  crsp_t arrive_rsp;
  logic  watch_take;

  always_comb begin
    if (watch_dst_r == DEST_W'(MESH_DEST)) begin
      arrive = o_min_rsp_valid && i_min_rsp_ready;
      arrive_rsp = o_min_rsp;
    end else begin
      arrive = o_rsp_valid[watch_dst_r[THREAD_W-1:0]];
      arrive_rsp = o_rsp[watch_dst_r[THREAD_W-1:0]];
    end
    arrive = arrive && (source_of(arrive_rsp) == watch_src_r);
  end

  assign watch_take = src_take[watch_src_r] && (dest_of(i_src_dst[watch_src_r]) == watch_dst_r);

  // marked responses of the watched pair, and the count of its responses in flight
  logic first_sent_r;
  logic second_sent_r;
  logic first_arrived_r;
  logic second_arrived_r;
  logic [TAG_W-1:0] arrive_mark;
  logic [QCNT_W-1:0] size_r;
  logic push;
  logic pop;
  logic [$clog2(DELIVER + 1)-1:0] age_r;

  always_comb begin
    mark = '0;
    if (i_mark && !watch_own) begin
      mark = !first_sent_r ? MARK_FIRST : (!second_sent_r ? MARK_SECOND : '0);
    end
  end

  assign arrive_mark = arrive_rsp.data[TAG_W-1:0];
  assign push = watch_take && !watch_own;
  assign pop  = arrive && (size_r != '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      first_sent_r <= 1'b0;
      second_sent_r <= 1'b0;
      first_arrived_r <= 1'b0;
      second_arrived_r <= 1'b0;
      size_r <= '0;
      age_r  <= '0;
    end else begin
      if (push && mark == MARK_FIRST) begin
        first_sent_r <= 1'b1;
      end
      if (push && mark == MARK_SECOND) begin
        second_sent_r <= 1'b1;
      end
      if (arrive && arrive_mark == MARK_FIRST) begin
        first_arrived_r <= 1'b1;
      end
      if (arrive && arrive_mark == MARK_SECOND) begin
        second_arrived_r <= 1'b1;
      end
      if (size_r != QCNT_W'(QUEUE) || pop) begin
        size_r <= size_r + QCNT_W'(push) - QCNT_W'(pop);
      end
      age_r <= (size_r == '0 || pop || int'(age_r) == DELIVER) ? '0 : age_r + 1'b1;
    end
  end

  // every response leaves at the thread or mesh entry that it names, own-slice ones on o_lrsp
  for (genvar t = 0; t < NUM_THREADS; t++) begin : g_thread
    a_rsp_dest :
    assert property (@(posedge i_clk) !checking || LIVE || !o_rsp_valid[t] || (o_rsp[t].dst == src_t
'{mesh: 1'b0, cluster: '0, id: TID_W'(t)}
    ));
    a_rsp_not_own :
    assert property (@(posedge i_clk) !checking || LIVE || !o_rsp_valid[t] || (int'(source_of(
        o_rsp[t]
    )) != t / THREADS_PER_QUAD));
    a_lrsp_dest :
    assert property (@(posedge i_clk)
      !checking || LIVE || !o_lrsp_valid[t] ||
      (o_lrsp[t].dst == src_t
'{mesh: 1'b0, cluster: '0, id: TID_W'(t)}
    && int'(source_of(
        o_lrsp[t]
    )) == t / THREADS_PER_QUAD));
  end

  a_min_rsp_dest :
  assert property (@(posedge i_clk) !checking || LIVE || !o_min_rsp_valid || o_min_rsp.dst.mesh);

  // own slice: taken and passed on in the same cycle
  a_own_same_cycle :
  assert property (@(posedge i_clk)
    !checking || LIVE || !watch_own ||
    (watch_take == (o_lrsp_valid[watch_dst_r[THREAD_W-1:0]] &&
                    source_of(
      o_lrsp[watch_dst_r[THREAD_W-1:0]]
  ) == watch_src_r)));
  a_own_payload :
  assert property (@(posedge i_clk)
    !checking || LIVE || !watch_own || !watch_take ||
    (o_lrsp[watch_dst_r[THREAD_W-1:0]] == src_rsp[watch_src_r]));

  // other pairs: exactly once and in order
  a_no_phantom :
  assert property (@(posedge i_clk)
    !checking || LIVE || !QUEUES || watch_own || !arrive ||
    ((size_r != '0) && (arrive_mark != MARK_FIRST || (first_sent_r && !first_arrived_r)) &&
     (arrive_mark != MARK_SECOND || (second_sent_r && !second_arrived_r))));
  a_order :
  assert property (@(posedge i_clk)
    !checking || LIVE || !QUEUES || watch_own || !arrive || (arrive_mark != MARK_SECOND) || first_arrived_r);
  a_in_flight :
  assert property (@(posedge i_clk) !checking || LIVE || !QUEUES || watch_own || (int'(size_r) < QUEUE));
  a_deliver :
  assert property (@(posedge i_clk) !checking || !LIVE || watch_own || (int'(age_r) < DELIVER));

endmodule
