module alp_switch_req_formal
  import alp_pkg::*, alp_cfg_pkg::*;
#(
    parameter  int unsigned CHECK   = 0,
    parameter  int unsigned STALL   = 1,
    parameter  int unsigned DELIVER = 16,
    parameter  int unsigned WAIT    = 24,
    parameter  int unsigned REACH   = 6 * (NUM_QUADS + 1),
    parameter  int unsigned FIX_SRC = NUM_THREADS + 1,
    parameter  int unsigned FIX_TGT = NUM_SLICES + 2,
    parameter  int unsigned OWED    = 4,
    localparam int unsigned SOURCES = NUM_THREADS + 1,
    localparam int unsigned SRC_W   = $clog2(SOURCES),
    localparam int unsigned TARGETS = NUM_SLICES + 2,
    localparam int unsigned TIDX_W  = $clog2(TARGETS),
    localparam int unsigned THREAD_W = $clog2(NUM_THREADS)
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic [NUM_THREADS-1:0] i_req_valid,
    input tgt_t [NUM_THREADS-1:0] i_req_tgt,
    input logic [NUM_THREADS-1:0] i_req_kill,
    input logic                   i_min_req_valid,
    input tgt_t                   i_min_req_tgt,
    input logic [    TARGETS-1:0] i_tgt_ready,

    // slice answers, one per switched request that the slice took
    input logic [ NUM_SLICES-1:0] i_ans_valid,

    input logic [ SRC_W-1:0] i_watch_src,
    input logic [TIDX_W-1:0] i_watch_tgt
);

  // properties by task: paths, grants to reach the target, cycles with fair targets
  localparam bit PATHS = (CHECK == 0);
  localparam bit REACHES = (CHECK == 1);
  localparam bit LIVE = (CHECK == 2);

  localparam int unsigned T_CTRL = NUM_SLICES;
  localparam int unsigned T_MEG = NUM_SLICES + 1;
  localparam int unsigned MESH_SRC = NUM_THREADS;
  localparam int unsigned TAG_W = 3;
  localparam int unsigned QUEUE = 4;
  localparam int unsigned OWED_W = $clog2(OWED + 2);
  localparam int unsigned QCNT_W = $clog2(QUEUE + 1);

  function automatic logic [TIDX_W-1:0] target_index(tgt_t tgt);
    if (tgt == TGT_CTRL) begin
      return TIDX_W'(T_CTRL);
    end
    if (tgt == TGT_MESH) begin
      return TIDX_W'(T_MEG);
    end
    return TIDX_W'(tgt);
  endfunction

  function automatic logic legal_target(tgt_t tgt, logic from_mesh);
    return (int'(tgt) < NUM_SLICES) || (tgt == TGT_CTRL) || (!from_mesh && (tgt == TGT_MESH));
  endfunction

  // payload: source in src, destination index and path tag in addr
  function automatic creq_t make_req(logic from_mesh, logic [TID_W-1:0] id, logic [TIDX_W-1:0] tidx,
                                     logic [TAG_W-1:0] tag);
    creq_t req;
    req = '0;
    req.src.mesh = from_mesh;
    req.src.id = id;
    req.addr[TAG_W-1:0] = tag;
    req.addr[TAG_W+:TIDX_W] = tidx;
    return req;
  endfunction

  function automatic logic [SRC_W-1:0] source_of(creq_t req);
    return req.src.mesh ? SRC_W'(MESH_SRC) : SRC_W'(req.src.id);
  endfunction

  // switch
  creq_t [NUM_THREADS-1:0]             req;
  logic  [NUM_THREADS-1:0]             o_req_ready;
  creq_t                               min_req;
  logic                                o_min_req_ready;

  logic  [ NUM_SLICES-1:0]             o_slice_req_valid;
  creq_t [ NUM_SLICES-1:0]             o_slice_req;
  logic  [ NUM_SLICES-1:0]             o_slice_req_kill;
  logic                                o_ctrl_req_valid;
  creq_t                               o_ctrl_req;
  logic                                o_meg_req_valid;
  creq_t                               o_meg_req;

  logic  [NUM_THREADS-1:0][TIDX_W-1:0] thread_tidx;
  logic  [     TIDX_W-1:0]             mesh_tidx;
  logic  [      TAG_W-1:0]             tag_r;

  crsp_t [ NUM_SLICES-1:0]             ans;
  logic  [ NUM_SLICES-1:0]             o_slice_rsp_ready;

  // every answer of a slice goes to the first thread of the next quad
  always_comb begin
    for (int s = 0; s < NUM_SLICES; s++) begin
      ans[s] = '0;
      ans[s].dst.id = TID_W'(((s + 1) % NUM_QUADS) * THREADS_PER_QUAD);
    end
  end

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      thread_tidx[t] = target_index(i_req_tgt[t]);
      req[t] = make_req(
        1'b0,
        TID_W'(t),
        thread_tidx[t],
        (SRC_W'(t) == i_watch_src && thread_tidx[t] == i_watch_tgt) ? tag_r : '0
      );
    end
    mesh_tidx = target_index(i_min_req_tgt);
    min_req = make_req(
      1'b1,
      '0,
      mesh_tidx,
      (SRC_W'(MESH_SRC) == i_watch_src && mesh_tidx == i_watch_tgt) ? tag_r : '0
    );
  end

  alp_cache_switch #(
      .OWED(OWED)
  ) u_switch (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_req_valid      (i_req_valid),
      .i_req            (req),
      .i_req_tgt        (i_req_tgt),
      .o_req_ready      (o_req_ready),
      .i_req_kill       (i_req_kill),
      .o_lrsp_valid     (),
      .o_lrsp           (),
      .o_rsp_valid      (),
      .o_rsp            (),
      .o_slice_req_valid(o_slice_req_valid),
      .o_slice_req      (o_slice_req),
      .i_slice_req_ready(i_tgt_ready[NUM_SLICES-1:0]),
      .o_slice_req_kill (o_slice_req_kill),
      .i_slice_rsp_valid(i_ans_valid),
      .i_slice_rsp      (ans),
      .o_slice_rsp_ready(o_slice_rsp_ready),
      .o_ctrl_req_valid (o_ctrl_req_valid),
      .o_ctrl_req       (o_ctrl_req),
      .i_ctrl_req_ready (i_tgt_ready[T_CTRL]),
      .i_ctrl_rsp_valid (1'b0),
      .i_ctrl_rsp       ('0),
      .o_ctrl_rsp_ready (),
      .o_meg_req_valid  (o_meg_req_valid),
      .o_meg_req        (o_meg_req),
      .i_meg_req_ready  (i_tgt_ready[T_MEG]),
      .i_meg_rsp_valid  (1'b0),
      .i_meg_rsp        ('0),
      .o_meg_rsp_ready  (),
      .i_min_req_valid  (i_min_req_valid),
      .i_min_req        (min_req),
      .i_min_req_tgt    (i_min_req_tgt),
      .o_min_req_ready  (o_min_req_ready),
      .o_min_rsp_valid  (),
      .o_min_rsp        (),
      .i_min_rsp_ready  (1'b1)
  );

  // target side, by index
  logic  [TARGETS-1:0] tgt_valid;
  creq_t [TARGETS-1:0] tgt_req;
  logic  [TARGETS-1:0] tgt_take;

  always_comb begin
    for (int s = 0; s < NUM_SLICES; s++) begin
      tgt_valid[s] = o_slice_req_valid[s];
      tgt_req[s]   = o_slice_req[s];
    end
    tgt_valid[T_CTRL] = o_ctrl_req_valid;
    tgt_req[T_CTRL] = o_ctrl_req;
    tgt_valid[T_MEG] = o_meg_req_valid;
    tgt_req[T_MEG] = o_meg_req;
    tgt_take = tgt_valid & i_tgt_ready;
  end

  // answers owed by each slice for the switched requests it took
  logic [NUM_SLICES-1:0][OWED_W-1:0] owed_r;
  logic [NUM_SLICES-1:0] switched_take;

  always_comb begin
    for (int s = 0; s < NUM_SLICES; s++) begin
      switched_take[s] = tgt_take[s] &&
                         (tgt_req[s].src.mesh || int'(tgt_req[s].src.id) / THREADS_PER_QUAD != s);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      owed_r <= '0;
    end else begin
      for (int s = 0; s < NUM_SLICES; s++) begin
        owed_r[s] <= owed_r[s] + OWED_W'(switched_take[s]) - OWED_W'(i_ans_valid[s]);
      end
    end
  end

  // start in reset
  logic reset_seen_r = 1'b0;
  logic checking;

  always_ff @(posedge i_clk) begin
    reset_seen_r <= reset_seen_r || !i_rst_n;
  end

  assign checking = reset_seen_r && i_rst_n;

  // the watched path
  logic [ SRC_W-1:0] watch_src_r;
  logic [TIDX_W-1:0] watch_tgt_r;
  logic              watch_mesh;
  logic              watch_direct;
  logic              watch_valid;
  logic              watch_ready;
  logic [TIDX_W-1:0] watch_tidx;
  logic              watch_kill;
  logic              watch_hs;

  always_ff @(posedge i_clk) begin
    watch_src_r <= i_watch_src;
    watch_tgt_r <= i_watch_tgt;
  end

  assign watch_mesh = (i_watch_src == SRC_W'(MESH_SRC));
  assign watch_direct = !watch_mesh && (int'(i_watch_src) / THREADS_PER_QUAD == int'(i_watch_tgt));
  assign watch_valid = watch_mesh ? i_min_req_valid : i_req_valid[i_watch_src[THREAD_W-1:0]];
  assign watch_ready = watch_mesh ? o_min_req_ready : o_req_ready[i_watch_src[THREAD_W-1:0]];
  assign watch_tidx = watch_mesh ? mesh_tidx : thread_tidx[i_watch_src[THREAD_W-1:0]];
  assign watch_kill = !watch_mesh && i_req_kill[i_watch_src[THREAD_W-1:0]];
  assign watch_hs = watch_valid && watch_ready && (watch_tidx == i_watch_tgt);

  // interface rules of the requesters and targets
  logic [NUM_THREADS-1:0] hs_r;
  logic [TARGETS-1:0][$clog2(STALL + 2)-1:0] stall_r;
  logic watch_wait_r;
  logic [TIDX_W-1:0] watch_wait_tidx_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hs_r <= '0;
      stall_r <= '0;
      watch_wait_r <= 1'b0;
    end else begin
      hs_r <= i_req_valid & o_req_ready;
      for (int x = 0; x < TARGETS; x++) begin
        stall_r[x] <= (tgt_valid[x] && !i_tgt_ready[x]) ? stall_r[x] + 1'b1 : '0;
      end
      watch_wait_r <= watch_valid && !watch_ready;
    end
    watch_wait_tidx_r <= watch_tidx;
  end

  // The rules that read harness state are sampled at the clock edge, so that the
  // simulation driver can change the inputs away from it. They start after the first
  // reset edge, before which the harness state is unknown in simulation.
  logic inputs_ok;

  always_comb begin
    if (!reset_seen_r) begin
      assume (!i_rst_n);
    end
    inputs_ok = (int'(i_watch_src) < SOURCES) && (int'(i_watch_tgt) < TARGETS);
    if (reset_seen_r) begin
      inputs_ok = inputs_ok && (i_watch_src == watch_src_r) && (i_watch_tgt == watch_tgt_r);
    end
    inputs_ok = inputs_ok && (FIX_SRC >= SOURCES || int'(i_watch_src) == FIX_SRC);
    inputs_ok = inputs_ok && (FIX_TGT >= TARGETS || int'(i_watch_tgt) == FIX_TGT);
    inputs_ok = inputs_ok && !(watch_mesh && int'(i_watch_tgt) == T_MEG);
    for (int t = 0; t < NUM_THREADS; t++) begin
      inputs_ok = inputs_ok && (!i_req_valid[t] || legal_target(i_req_tgt[t], 1'b0));
      inputs_ok = inputs_ok && (!i_req_kill[t] || hs_r[t]);
    end
    inputs_ok = inputs_ok && (!i_min_req_valid || legal_target(i_min_req_tgt, 1'b1));
    // a slice answers only what it owes; the bounds need answers at once, so that the hold
    // of a slice never engages
    for (int s = 0; s < NUM_SLICES; s++) begin
      inputs_ok = inputs_ok && (!i_ans_valid[s] || (owed_r[s] != '0));
      inputs_ok = inputs_ok && (PATHS || (i_ans_valid[s] == (owed_r[s] != '0)));
    end
    for (int x = 0; x < TARGETS; x++) begin
      inputs_ok = inputs_ok && (!LIVE || int'(stall_r[x]) < STALL || !tgt_valid[x] || i_tgt_ready[x]);
    end
    // the watched requester holds a waiting request
    if (!PATHS && watch_wait_r && i_rst_n) begin
      inputs_ok = inputs_ok && watch_valid && (watch_tidx == watch_wait_tidx_r);
    end
  end

  m_inputs :
  assume property (@(posedge i_clk) !reset_seen_r || inputs_ok);

  // expected tags of the watched path, killed requests left out
  logic [TAG_W-1:0] pending_tag_r;
  logic pending_r;
  logic [QUEUE-1:0][TAG_W-1:0] queue_r;
  logic [QCNT_W-1:0] size_r;
  logic push;
  logic pop;
  logic arrive;
  logic [$clog2(DELIVER + 1)-1:0] age_r;
  logic [$clog2(WAIT + 1)-1:0] wait_r;

  assign arrive = tgt_take[watch_tgt_r] && source_of(tgt_req[watch_tgt_r]) == watch_src_r;
  assign push = pending_r && !watch_kill;
  assign pop = arrive && (size_r != '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tag_r <= '0;
      pending_r <= 1'b0;
      size_r <= '0;
      age_r <= '0;
      wait_r <= '0;
    end else begin
      if (watch_hs) begin
        tag_r <= tag_r + 1'b1;
      end
      pending_r <= watch_hs && !watch_direct;
      pending_tag_r <= tag_r;
      if (size_r != QCNT_W'(QUEUE) || pop) begin
        size_r <= size_r + QCNT_W'(push) - QCNT_W'(pop);
      end
      for (int i = 0; i < QUEUE; i++) begin
        if (pop) begin
          queue_r[i] <= (i + 1 < QUEUE) ? queue_r[i+1] : queue_r[i];
        end
        if (push && (QCNT_W'(i) == size_r - QCNT_W'(pop))) begin
          queue_r[i] <= pending_tag_r;
        end
      end
      age_r <= (size_r == '0 || pop || int'(age_r) == DELIVER) ? '0 : age_r + 1'b1;
      if (watch_valid && !watch_ready && int'(wait_r) != WAIT) begin
        wait_r <= wait_r + 1'b1;
      end else begin
        wait_r <= '0;
      end
    end
  end

  logic direct_arrive;
  logic direct_last_r;
  logic [THREAD_W-1:0] watch_thread;

  assign watch_thread = watch_src_r[THREAD_W-1:0];
  assign direct_arrive = tgt_take[watch_tgt_r] &&
                         (tgt_req[watch_tgt_r] == req[watch_thread]) &&
                         (source_of(
      tgt_req[watch_tgt_r]
  ) == watch_src_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      direct_last_r <= 1'b0;
    end else begin
      direct_last_r <= arrive;
    end
  end

  // grants at the target from the presentation of one watched request to its arrival
  localparam int unsigned PORTS = NUM_QUADS + 1;

  logic track_r;
  logic track_taken_r;
  logic track_accept_r;
  logic [TAG_W-1:0] track_tag_r;
  logic [$clog2(REACH + 1)-1:0] track_grants_r;
  logic track_arrive;
  logic track_start;
  logic track_other;

  // tracking starts with no earlier request of the path in flight
  assign track_start = !track_r && watch_valid && (watch_tidx == watch_tgt_r) &&
                       (size_r == '0) && !pending_r;
  assign track_arrive = arrive && (tgt_req[watch_tgt_r].addr[TAG_W-1:0] ==
                                   (track_r ? track_tag_r : tag_r));
  assign track_other = tgt_take[watch_tgt_r] && !track_arrive;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      track_r <= 1'b0;
      track_taken_r <= 1'b0;
      track_accept_r <= 1'b0;
      track_grants_r <= '0;
    end else begin
      track_accept_r <= watch_hs && (track_start || (track_r && !track_taken_r));
      if (track_start) begin
        track_r <= !track_arrive;
        track_tag_r <= tag_r;
        track_taken_r <= watch_hs;
        track_grants_r <= $bits(track_grants_r)'(track_other);
      end else if (track_r) begin
        track_r <= !track_arrive && !(track_accept_r && watch_kill);
        track_taken_r <= track_taken_r || watch_hs;
        if (track_other && int'(track_grants_r) != REACH) begin
          track_grants_r <= track_grants_r + 1'b1;
        end
      end
    end
  end

  // routing: every request leaves at the target it named
  for (genvar x = 0; x < TARGETS; x++) begin : g_route
    a_route :
    assert property (@(posedge i_clk)
      !checking || !PATHS || !tgt_valid[x] || (tgt_req[x].addr[TAG_W+:TIDX_W] == TIDX_W'(x)));
  end

  // switched path: exactly once, in order, killed ones never
  a_no_phantom :
  assert property (@(posedge i_clk)
    !checking || !PATHS || watch_direct || !arrive || (size_r != '0));
  a_order :
  assert property (@(posedge i_clk)
    !checking || !PATHS || watch_direct || !arrive || (tgt_req[watch_tgt_r].addr[TAG_W-1:0] == queue_r[0]));
  a_in_flight :
  assert property (@(posedge i_clk) !checking || !PATHS || watch_direct || (int'(size_r) < QUEUE));
  a_deliver :
  assert property (@(posedge i_clk) !checking || !LIVE || watch_direct || (int'(age_r) < DELIVER));
  a_reach :
  assert property (@(posedge i_clk)
    !checking || !REACHES || !track_r || (int'(track_grants_r) < REACH));

  // direct path: the request is at the slice in its handshake cycle, and so is its kill
  a_direct_same_cycle :
  assert property (@(posedge i_clk) !checking || !PATHS || !watch_direct || (watch_hs == arrive));
  a_direct_payload :
  assert property (@(posedge i_clk)
    !checking || !PATHS || !watch_direct || !arrive || direct_arrive);
  a_direct_kill :
  assert property (@(posedge i_clk)
    !checking || !PATHS || !watch_direct || !direct_last_r || (o_slice_req_kill[watch_tgt_r] == watch_kill));
  a_kill_only_direct :
  assert property (@(posedge i_clk)
    !checking || !PATHS || watch_direct || watch_mesh || int'(watch_tgt_r) >= NUM_SLICES ||
    !direct_last_r || !o_slice_req_kill[watch_tgt_r]);

  // a slice answer is never refused
  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_answer
    a_answer_taken :
    assert property (@(posedge i_clk) !checking || !PATHS || !i_ans_valid[s] || o_slice_rsp_ready[s]);
  end

  // a waiting requester is taken within the bound
  a_wait :
  assert property (@(posedge i_clk) !checking || !LIVE || (int'(wait_r) < WAIT));

endmodule
