module alp_switch_tb;
  import alp_pkg::*, alp_cfg_pkg::*;

  localparam int NT = NUM_THREADS;
  localparam int NS = NUM_SLICES;
  localparam int NTGT = NS + 2;
  localparam int X_CTRL = NS;
  localparam int X_MEG = NS + 1;
  localparam int NSRC = NT + 1;
  localparam int SRC_MESH = NT;
  localparam int MAX_IDS = 1 << 20;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  // dut ports
  logic [NT-1:0] req_valid;
  creq_t [NT-1:0] req;
  tgt_t [NT-1:0] req_tgt;
  logic [NT-1:0] req_ready;
  logic [NT-1:0] req_kill;
  logic [NT-1:0] lrsp_valid;
  crsp_t [NT-1:0] lrsp;
  logic [NT-1:0] rsp_valid;
  crsp_t [NT-1:0] rsp;

  logic [NS-1:0] slice_req_valid;
  creq_t [NS-1:0] slice_req;
  logic [NS-1:0] slice_req_ready;
  logic [NS-1:0] slice_req_kill;
  logic [NS-1:0] slice_rsp_valid;
  crsp_t [NS-1:0] slice_rsp;
  logic [NS-1:0] slice_rsp_ready;

  logic ctrl_req_valid;
  creq_t ctrl_req;
  logic ctrl_req_ready;
  logic ctrl_rsp_valid;
  crsp_t ctrl_rsp;
  logic ctrl_rsp_ready;

  logic meg_req_valid;
  creq_t meg_req;
  logic meg_req_ready;
  logic meg_rsp_valid;
  crsp_t meg_rsp;
  logic meg_rsp_ready;

  logic min_req_valid;
  creq_t min_req;
  tgt_t min_req_tgt;
  logic min_req_ready;
  logic min_rsp_valid;
  crsp_t min_rsp;
  logic min_rsp_ready;

  alp_cache_switch u_dut (
    .i_clk(clk),
    .i_rst_n(rst_n),
    .i_req_valid(req_valid),
    .i_req(req),
    .i_req_tgt(req_tgt),
    .o_req_ready(req_ready),
    .i_req_kill(req_kill),
    .o_lrsp_valid(lrsp_valid),
    .o_lrsp(lrsp),
    .o_rsp_valid(rsp_valid),
    .o_rsp(rsp),
    .o_slice_req_valid(slice_req_valid),
    .o_slice_req(slice_req),
    .i_slice_req_ready(slice_req_ready),
    .o_slice_req_kill(slice_req_kill),
    .i_slice_rsp_valid(slice_rsp_valid),
    .i_slice_rsp(slice_rsp),
    .o_slice_rsp_ready(slice_rsp_ready),
    .o_ctrl_req_valid(ctrl_req_valid),
    .o_ctrl_req(ctrl_req),
    .i_ctrl_req_ready(ctrl_req_ready),
    .i_ctrl_rsp_valid(ctrl_rsp_valid),
    .i_ctrl_rsp(ctrl_rsp),
    .o_ctrl_rsp_ready(ctrl_rsp_ready),
    .o_meg_req_valid(meg_req_valid),
    .o_meg_req(meg_req),
    .i_meg_req_ready(meg_req_ready),
    .i_meg_rsp_valid(meg_rsp_valid),
    .i_meg_rsp(meg_rsp),
    .o_meg_rsp_ready(meg_rsp_ready),
    .i_min_req_valid(min_req_valid),
    .i_min_req(min_req),
    .i_min_req_tgt(min_req_tgt),
    .o_min_req_ready(min_req_ready),
    .o_min_rsp_valid(min_rsp_valid),
    .o_min_rsp(min_rsp),
    .i_min_rsp_ready(min_rsp_ready)
  );

  // scoreboard: every request carries its id in wdata
  int unsigned rec_src[MAX_IDS];
  int unsigned rec_tgt[MAX_IDS];
  bit rec_killed[MAX_IDS];
  int unsigned rec_delivered[MAX_IDS];
  int unsigned rec_answered[MAX_IDS];
  int unsigned rec_issue_cycle[MAX_IDS];
  bit rec_missed[MAX_IDS];
  int unsigned next_id;

  // answers seen per return path (direct, switched to a thread, to the mesh) and missed bit
  int unsigned missed_seen[3][2];

  int unsigned path_req[NSRC][NTGT][$];
  int unsigned path_rsp[NSRC][NTGT][$];

  int unsigned errors;
  int unsigned cycle;
  int unsigned killed_count;
  int unsigned delivered_count;
  int unsigned answered_count;
  int unsigned mesh_stalls;

  // stimulus knobs
  int unsigned issue_pct;
  int unsigned kill_pct;
  int unsigned drop_pct;
  int unsigned own_pct;
  int unsigned ready_pct;
  int unsigned rsp_hold_pct;
  bit issuing;
  bit fairness_mode;
  int unsigned fair_victim;
  int unsigned fair_target;

  // rate mode: one source (a quad, or NUM_QUADS for the mesh ingress) streams to one target
  bit rate_mode;
  int unsigned rate_src;
  int unsigned rate_tgt;
  int unsigned rate_requests;
  int unsigned rate_answers;
  bit mesh_rsp_block;

  // thread model state
  bit thread_busy[NT];
  int unsigned thread_last_id[NT];
  bit thread_hs[NT];
  int unsigned thread_wait_start[NT];

  // target models: one S1 register and an answer queue each
  bit s1_valid[NTGT];
  int unsigned s1_id[NTGT];
  bit s1_direct[NTGT];
  crsp_t answer_q[NTGT][$];
  int unsigned answer_delay[NTGT];

  bit min_busy;
  int unsigned min_id;
  int unsigned fair_max;
  int unsigned fair_count;

  task automatic fail(string msg);
    errors++;
    if (errors < 20) begin
      $display("ERROR cycle %0d: %s", cycle, msg);
    end
  endtask

  function automatic tgt_t tgt_of(int unsigned x);
    if (x == X_CTRL) begin
      return TGT_CTRL;
    end
    if (x == X_MEG) begin
      return TGT_MESH;
    end
    return tgt_t'(x);
  endfunction

  function automatic creq_t make_req(int unsigned id, int unsigned src, int unsigned x);
    creq_t r;
    r = '0;
    r.op = mop_e'($urandom_range(0, 7));
    r.size = SIZE_D;
    r.space = (x == X_CTRL) ? SPACE_CTRL : (x == X_MEG) ? SPACE_REMOTE : SPACE_MEM;
    r.addr = $urandom;
    r.wdata = 64'(id);
    r.src.mesh = (src == SRC_MESH);
    r.src.id = (src == SRC_MESH) ? TID_W'($urandom_range(0, 7)) : TID_W'(src);
    r.slot = SLOT_W'($urandom);
    r.gen = GEN_W'($urandom);
    r.epoch = EPOCH_W'($urandom);
    return r;
  endfunction

  function automatic int unsigned pick_target(int unsigned t);
    int unsigned roll;
    if (fairness_mode) begin
      return fair_target;
    end
    if (rate_mode) begin
      return rate_tgt;
    end
    roll = $urandom_range(0, 99);
    if (roll < own_pct) begin
      return t / THREADS_PER_QUAD;
    end
    roll = $urandom_range(0, NTGT - 1);
    return roll;
  endfunction

  function automatic int unsigned pick_mesh_target();
    int unsigned x;
    if (rate_mode) begin
      return rate_tgt;
    end
    x = $urandom_range(0, NTGT - 2);
    return x;
  endfunction

  function automatic bit rate_source(int unsigned src);
    if (src == SRC_MESH) begin
      return rate_src == NUM_QUADS;
    end
    return src / THREADS_PER_QUAD == rate_src;
  endfunction

  // whether a requester draws a new request this cycle
  function automatic bit wants_request(int unsigned src);
    if (rate_mode) begin
      return rate_source(src);
    end
    if (fairness_mode) begin
      return src != SRC_MESH;
    end
    return $urandom_range(0, 99) < issue_pct;
  endfunction

  function automatic int unsigned new_id(int unsigned src, int unsigned x);
    int unsigned id;
    id = next_id;
    next_id++;
    if (next_id >= MAX_IDS) begin
      $fatal(1, "id space exhausted");
    end
    rec_src[id] = src;
    rec_tgt[id] = x;
    rec_killed[id] = 1'b0;
    rec_delivered[id] = 0;
    rec_answered[id] = 0;
    rec_issue_cycle[id] = cycle;
    return id;
  endfunction

  // a request arrives at target x
  task automatic arrive(int unsigned x, creq_t r, bit direct);
    int unsigned id;
    int unsigned src;
    id = int'(r.wdata[31:0]);
    if (id >= next_id) begin
      fail($sformatf("target %0d got an unknown id %0d", x, id));
      return;
    end
    src = rec_src[id];
    if (rec_tgt[id] != x) begin
      fail($sformatf("id %0d for target %0d reached target %0d", id, rec_tgt[id], x));
    end
    if (rec_killed[id]) begin
      fail($sformatf("killed id %0d reached target %0d", id, x));
    end
    if (direct != ((src != SRC_MESH) && (src / THREADS_PER_QUAD == x) && (x < NS))) begin
      fail($sformatf("id %0d took the wrong path to target %0d", id, x));
    end
    rec_delivered[id]++;
    if (rec_delivered[id] != 1) begin
      fail($sformatf("id %0d delivered %0d times", id, rec_delivered[id]));
    end
    if (path_req[src][x].size() == 0) begin
      fail($sformatf("id %0d from %0d to %0d not expected", id, src, x));
    end else if (path_req[src][x][0] != id) begin
      fail($sformatf(
           "order: target %0d got id %0d from %0d, expected %0d", x, id, src, path_req[src][x][0]));
    end else begin
      void'(path_req[src][x].pop_front());
    end
    delivered_count++;
    if (rate_mode && rate_source(src) && x == rate_tgt) begin
      rate_requests++;
    end
  endtask

  // the target answers a request it kept
  task automatic commit(int unsigned x, int unsigned id);
    crsp_t a;
    int unsigned src;
    src = rec_src[id];
    a = '0;
    a.dst.mesh = (src == SRC_MESH);
    a.dst.id = (src == SRC_MESH) ? TID_W'($urandom_range(0, 7)) : TID_W'(src);
    a.ack = $urandom_range(0, 1) == 1;
    a.data = 64'(id);
    a.slot = SLOT_W'($urandom);
    a.missed = $urandom_range(0, 1) == 1;
    rec_missed[id] = a.missed;
    path_rsp[src][x].push_back(id);
    answer_q[x].push_back(a);
  endtask

  // an answer reaches its requester
  task automatic answered(int unsigned src, crsp_t a, bit local_path);
    int unsigned id;
    int unsigned x;
    id = int'(a.data[31:0]);
    if (id >= next_id) begin
      fail($sformatf("unknown answer id %0d", id));
      return;
    end
    x = rec_tgt[id];
    if (rec_src[id] != src) begin
      fail($sformatf("answer %0d for %0d reached %0d", id, rec_src[id], src));
    end
    if (local_path != ((src != SRC_MESH) && (src / THREADS_PER_QUAD == x) && (x < NS))) begin
      fail($sformatf("answer %0d on the wrong return path", id));
    end
    if (a.missed != rec_missed[id]) begin
      fail($sformatf("answer %0d changed its missed bit to %0d", id, a.missed));
    end
    missed_seen[local_path ? 0 : (src == SRC_MESH) ? 2 : 1][a.missed]++;
    rec_answered[id]++;
    if (rec_answered[id] != 1) begin
      fail($sformatf("id %0d answered %0d times", id, rec_answered[id]));
    end
    if (path_rsp[src][x].size() == 0 || path_rsp[src][x][0] != id) begin
      fail($sformatf("answer order: %0d from target %0d to %0d", id, x, src));
    end else begin
      void'(path_rsp[src][x].pop_front());
    end
    answered_count++;
    if (rate_mode && rate_source(src) && x == rate_tgt) begin
      rate_answers++;
    end
    if (fairness_mode && src == fair_victim) begin
      int unsigned wait_cycles;
      wait_cycles = cycle - thread_wait_start[src];
      if (wait_cycles > fair_max) begin
        fair_max = wait_cycles;
      end
      fair_count++;
      thread_busy[src] = 1'b0;
    end
  endtask

  // sample everything at the clock edge, before the design updates
  task automatic sample ();
    // kills refer to the handshake of the previous cycle
    for (int t = 0; t < NT; t++) begin
      if (req_kill[t]) begin
        int unsigned id;
        id = thread_last_id[t];
        rec_killed[id] = 1'b1;
        killed_count++;
        if (rec_delivered[id] == 0) begin
          int unsigned x;
          x = rec_tgt[id];
          if (path_req[t][x].size() == 0 || path_req[t][x][$] != id) begin
            fail($sformatf("killed id %0d is not the last of its path", id));
          end else begin
            void'(path_req[t][x].pop_back());
          end
        end
      end
    end

    // handshakes of threads and the mesh ingress
    for (int t = 0; t < NT; t++) begin
      if (req_ready[t] && !req_valid[t]) begin
        fail($sformatf("ready without valid on thread %0d", t));
      end
      thread_hs[t] = req_valid[t] && req_ready[t];
      if (thread_hs[t]) begin
        int unsigned id;
        id = int'(req[t].wdata[31:0]);
        path_req[t][rec_tgt[id]].push_back(id);
        thread_last_id[t] = id;
        if (!(fairness_mode && t == fair_victim)) begin
          thread_busy[t] = 1'b0;
        end
      end
    end
    if (min_req_valid && min_req_ready) begin
      path_req[SRC_MESH][rec_tgt[min_id]].push_back(min_id);
      min_busy = 1'b0;
    end

    // S1 of every target: the kill decides whether the request is kept
    for (int x = 0; x < NTGT; x++) begin
      if (s1_valid[x]) begin
        bit killed;
        killed = (x < NS) ? slice_req_kill[x] : 1'b0;
        if (killed != rec_killed[s1_id[x]]) begin
          fail(
              $sformatf(
              "target %0d kill %0d for id %0d killed %0d", x, killed, s1_id[x], rec_killed[s1_id[x]]
              ));
        end
        if (!killed) begin
          commit(x, s1_id[x]);
        end
        s1_valid[x] = 1'b0;
      end else if (x < NS && slice_req_kill[x]) begin
        fail($sformatf("kill on slice %0d without a request in S1", x));
      end
    end

    // requests taken by the targets
    for (int x = 0; x < NS; x++) begin
      if (slice_req_valid[x] && slice_req_ready[x]) begin
        arrive(x, slice_req[x],
               slice_req[x].src.mesh == 1'b0 && int'(slice_req[x].src.id) / THREADS_PER_QUAD == x);
        s1_valid[x] = 1'b1;
        s1_id[x] = int'(slice_req[x].wdata[31:0]);
      end
    end
    if (ctrl_req_valid && ctrl_req_ready) begin
      arrive(X_CTRL, ctrl_req, 1'b0);
      s1_valid[X_CTRL] = 1'b1;
      s1_id[X_CTRL] = int'(ctrl_req.wdata[31:0]);
    end
    if (meg_req_valid && meg_req_ready) begin
      arrive(X_MEG, meg_req, 1'b0);
      s1_valid[X_MEG] = 1'b1;
      s1_id[X_MEG] = int'(meg_req.wdata[31:0]);
    end

    // answers leaving the targets
    for (int x = 0; x < NS; x++) begin
      if (slice_rsp_valid[x] && slice_rsp_ready[x]) begin
        void'(answer_q[x].pop_front());
      end
    end
    if (ctrl_rsp_valid && ctrl_rsp_ready) begin
      void'(answer_q[X_CTRL].pop_front());
    end
    if (meg_rsp_valid && meg_rsp_ready) begin
      void'(answer_q[X_MEG].pop_front());
    end

    // answers reaching requesters
    for (int t = 0; t < NT; t++) begin
      if (lrsp_valid[t]) begin
        if (lrsp[t].dst.id != TID_W'(t) || lrsp[t].dst.mesh) begin
          fail($sformatf("local answer on thread %0d for %0d", t, lrsp[t].dst.id));
        end
        answered(t, lrsp[t], 1'b1);
      end
      if (rsp_valid[t]) begin
        if (rsp[t].dst.id != TID_W'(t) || rsp[t].dst.mesh) begin
          fail($sformatf("answer on thread %0d for %0d", t, rsp[t].dst.id));
        end
        answered(t, rsp[t], 1'b0);
      end
    end
    if (min_rsp_valid && min_rsp_ready) begin
      if (!min_rsp.dst.mesh) begin
        fail("mesh ingress answer without dst.mesh");
      end
      answered(SRC_MESH, min_rsp, 1'b0);
    end
    if (min_rsp_valid && !min_rsp_ready) begin
      mesh_stalls++;
    end
  endtask

  // new inputs for the next cycle
  task automatic drive();
    for (int t = 0; t < NT; t++) begin
      // a handshake of the last cycle may be killed now
      req_kill[t] = 1'b0;
      if (thread_hs[t]) begin
        req_valid[t] = 1'b0;
        thread_hs[t] = 1'b0;
        if (!fairness_mode && !rate_mode && $urandom_range(0, 99) < kill_pct) begin
          req_kill[t] = 1'b1;
        end
      end
      if (req_valid[t] && !fairness_mode && !rate_mode && $urandom_range(0, 99) < drop_pct) begin
        // the launch register of a failed PMP check is never sent
        req_valid[t] = 1'b0;
      end
      if (!req_valid[t] && issuing && !thread_busy[t] && wants_request(t)) begin
        int unsigned x;
        int unsigned id;
        x = pick_target(t);
        id = new_id(t, x);
        req[t] = make_req(id, t, x);
        req_tgt[t] = tgt_of(x);
        req_valid[t] = 1'b1;
        if (fairness_mode && t == fair_victim) begin
          thread_busy[t] = 1'b1;
          thread_wait_start[t] = cycle;
        end
      end
    end

    if (!min_busy && issuing && !fairness_mode && wants_request(SRC_MESH)) begin
      int unsigned x;
      x = pick_mesh_target();
      min_id = new_id(SRC_MESH, x);
      min_req = make_req(min_id, SRC_MESH, x);
      min_req_tgt = tgt_of(x);
      min_busy = 1'b1;
    end
    min_req_valid = min_busy;
    min_rsp_ready = !mesh_rsp_block && (fairness_mode || ($urandom_range(0, 99) < ready_pct));

    for (int x = 0; x < NS; x++) begin
      slice_req_ready[x] = fairness_mode || ($urandom_range(0, 99) < ready_pct);
    end
    ctrl_req_ready = fairness_mode || ($urandom_range(0, 99) < ready_pct);
    meg_req_ready  = fairness_mode || ($urandom_range(0, 99) < ready_pct);

    // answers: a slice presents its oldest answer, sometimes after a hold
    for (int x = 0; x < NTGT; x++) begin
      bit show;
      show = (answer_q[x].size() != 0) && (fairness_mode || $urandom_range(0, 99) >= rsp_hold_pct);
      if (x < NS) begin
        slice_rsp_valid[x] = show;
        slice_rsp[x] = show ? answer_q[x][0] : '0;
      end else if (x == X_CTRL) begin
        ctrl_rsp_valid = show;
        ctrl_rsp = show ? answer_q[x][0] : '0;
      end else begin
        meg_rsp_valid = show;
        meg_rsp = show ? answer_q[x][0] : '0;
      end
    end
  endtask

  task automatic step();
    @(posedge clk);
    if (rst_n) begin
      sample ();
    end
    cycle++;
    #1;
    drive();
  endtask

  task automatic clear_models();
    for (int t = 0; t < NT; t++) begin
      thread_busy[t] = 1'b0;
      thread_hs[t]   = 1'b0;
    end
    for (int s = 0; s < NSRC; s++) begin
      for (int x = 0; x < NTGT; x++) begin
        path_req[s][x].delete();
        path_rsp[s][x].delete();
      end
    end
    for (int x = 0; x < NTGT; x++) begin
      s1_valid[x] = 1'b0;
      answer_q[x].delete();
    end
    req_valid = '0;
    req_kill = '0;
    min_busy = 1'b0;
    min_req_valid = 1'b0;
    slice_rsp_valid = '0;
    ctrl_rsp_valid = 1'b0;
    meg_rsp_valid = 1'b0;
  endtask

  function automatic int unsigned outstanding();
    int unsigned n;
    n = 0;
    for (int s = 0; s < NSRC; s++) begin
      for (int x = 0; x < NTGT; x++) begin
        n += path_req[s][x].size() + path_rsp[s][x].size();
      end
    end
    for (int t = 0; t < NT; t++) begin
      n += int'(req_valid[t]);
    end
    n += int'(min_busy);
    for (int x = 0; x < NTGT; x++) begin
      n += int'(s1_valid[x]);
    end
    return n;
  endfunction

  task automatic drain(string phase);
    int unsigned limit;
    issuing = 1'b0;
    limit   = 0;
    while ((outstanding() != 0) && (limit < 5000)) begin
      step();
      limit++;
    end
    if (outstanding() != 0) begin
      fail($sformatf("%s: %0d requests or answers never arrived", phase, outstanding()));
    end
    for (int t = 0; t < NT; t++) begin
      thread_busy[t] = 1'b0;
    end
  endtask

  task automatic check_all(int unsigned first_id, string phase);
    int unsigned lost;
    lost = 0;
    for (int unsigned id = first_id; id < next_id; id++) begin
      bit sent;
      sent = rec_delivered[id] != 0 || rec_killed[id];
      if (!rec_killed[id] && rec_delivered[id] != 0 && rec_answered[id] != 1) begin
        lost++;
        if (lost < 5) begin
          $display("%s: id %0d from %0d to %0d delivered %0d answered %0d", phase, id,
                   rec_src[id], rec_tgt[id], rec_delivered[id], rec_answered[id]);
        end
      end
      if (rec_killed[id] && rec_answered[id] != 0) begin
        fail($sformatf("%s: killed id %0d was answered", phase, id));
      end
      if (sent && !rec_killed[id] && rec_delivered[id] != 1) begin
        lost++;
        if (lost < 5) begin
          $display("%s: id %0d from %0d to %0d delivered %0d times", phase, id, rec_src[id],
                   rec_tgt[id], rec_delivered[id]);
        end
      end
    end
    if (lost != 0) begin
      fail($sformatf("%s: %0d requests lost", phase, lost));
    end
  endtask

  task automatic do_reset(int unsigned cycles);
    rst_n = 1'b0;
    repeat (cycles) begin
      @(posedge clk);
      cycle++;
      #1;
      clear_models();
      drive_idle_targets();
    end
    rst_n = 1'b1;
  endtask

  task automatic drive_idle_targets();
    slice_req_ready = '1;
    ctrl_req_ready  = 1'b1;
    meg_req_ready   = 1'b1;
    min_rsp_ready   = 1'b1;
  endtask

  // one request alone, from handshake to answer
  task automatic measure_latency(int unsigned t, int unsigned x, output int unsigned lat,
                                 output int unsigned handshake);
    int unsigned id;
    int unsigned start;
    bit done;
    id = new_id(t, x);
    req[t] = make_req(id, t, x);
    req_tgt[t] = tgt_of(x);
    req_valid[t] = 1'b1;
    start = 0;
    done = 1'b0;
    lat = 0;
    for (int i = 0; i < 100 && !done; i++) begin
      @(posedge clk);
      if (req_valid[t] && req_ready[t]) begin
        start = cycle;
      end
      if ((lrsp_valid[t] && lrsp[t].data[31:0] == id) || (rsp_valid[t] && rsp[t].data[31:0] == id)) begin
        lat  = cycle - start;
        done = 1'b1;
      end
      sample ();
      cycle++;
      #1;
      drive();
    end
    if (!done) begin
      fail($sformatf("latency request from %0d to %0d not answered", t, x));
    end
    handshake = start;
  endtask

  initial begin
    int unsigned first;
    int unsigned lat_local;
    int unsigned lat_remote;
    int unsigned first_after_reset;
    int unsigned fair_remote;
    int unsigned fair_own;
    int unsigned handshake_unused;

    errors = 0;
    cycle = 0;
    missed_seen = '{default: 0};
    next_id = 0;
    killed_count = 0;
    delivered_count = 0;
    answered_count = 0;
    mesh_stalls = 0;
    fair_max = 0;
    fair_count = 0;
    fairness_mode = 1'b0;
    rate_mode = 1'b0;
    mesh_rsp_block = 1'b0;
    issuing = 1'b0;
    req = '0;
    req_tgt = '0;
    min_req = '0;
    min_req_tgt = '0;
    slice_rsp = '0;
    ctrl_rsp = '0;
    meg_rsp = '0;
    clear_models();
    drive_idle_targets();
    do_reset(4);

    // random traffic with kills, drops and backpressure
    issue_pct = 40;
    kill_pct = 15;
    drop_pct = 2;
    own_pct = 30;
    ready_pct = 70;
    rsp_hold_pct = 20;
    first = next_id;
    issuing = 1'b1;
    repeat (6000) step();
    drain("random");
    check_all(first, "random");
    $display("random: %0d requests, %0d killed, %0d delivered, %0d answered, %0d mesh stalls",
             next_id - first, killed_count, delivered_count, answered_count, mesh_stalls);

    // heavy load, little backpressure
    issue_pct = 90;
    ready_pct = 95;
    rsp_hold_pct = 5;
    first = next_id;
    issuing = 1'b1;
    repeat (3000) step();
    drain("saturated");
    check_all(first, "saturated");

    // reset in mid-traffic, then a request in the first cycle after it
    issue_pct = 60;
    ready_pct = 80;
    issuing   = 1'b1;
    repeat (500) step();
    issuing = 1'b0;
    ready_pct = 100;
    rsp_hold_pct = 0;
    kill_pct = 0;
    drop_pct = 0;
    do_reset(3);
    first_after_reset = next_id;
    begin
      int unsigned lat;
      int unsigned first_cycle;
      int unsigned handshake;
      first_cycle = cycle;
      measure_latency(1, 0, lat, handshake);
      if (handshake != first_cycle) begin
        fail($sformatf(
             "no handshake in the first cycle after reset (%0d, %0d)", handshake, first_cycle));
      end
      if (rec_delivered[first_after_reset] != 1) begin
        fail("request in the first cycle after reset not delivered");
      end
    end
    rsp_hold_pct = 20;
    kill_pct = 15;
    drop_pct = 2;
    repeat (20) step();
    issue_pct = 50;
    ready_pct = 80;
    first = next_id;
    issuing = 1'b1;
    repeat (1500) step();
    drain("after reset");
    check_all(first, "after reset");

    // unloaded latency
    issuing = 1'b0;
    ready_pct = 100;
    rsp_hold_pct = 0;
    kill_pct = 0;
    drop_pct = 0;
    repeat (10) step();
    measure_latency(0, 0, lat_local, handshake_unused);
    repeat (10) step();
    measure_latency(THREADS_PER_QUAD, 0, lat_remote, handshake_unused);
    repeat (10) step();
    $display("load-to-use, local hit: %0d cycles (target at most 4)", lat_local + 2);
    $display("load-to-use, remote-slice hit: %0d cycles (target at most 12)", lat_remote + 2);
    if (lat_local + 2 > 4) begin
      fail("local hit load-to-use above 4");
    end
    if (lat_remote + 2 > 12) begin
      fail("remote-slice hit load-to-use above 12");
    end

    // rate of every path with its target free: one request and one answer a cycle
    begin
      localparam int unsigned WINDOW = 64;
      int unsigned slowest;
      int unsigned slowest_answers;
      slowest = WINDOW;
      slowest_answers = WINDOW;
      rate_mode = 1'b1;
      for (int unsigned src = 0; src <= NUM_QUADS; src++) begin
        for (int unsigned x = 0; x < NTGT; x++) begin
          if (src == NUM_QUADS && x == X_MEG) begin
            continue;
          end
          rate_src = src;
          rate_tgt = x;
          issuing = 1'b1;
          repeat (16) step();
          rate_requests = 0;
          rate_answers = 0;
          repeat (WINDOW) step();
          if (rate_requests < slowest) begin
            slowest = rate_requests;
          end
          if (rate_answers < slowest_answers) begin
            slowest_answers = rate_answers;
          end
          if (rate_requests != WINDOW || rate_answers != WINDOW) begin
            fail($sformatf("path %0d to %0d: %0d requests and %0d answers in %0d cycles", src, x,
                           rate_requests, rate_answers, WINDOW));
          end
          issuing = 1'b0;
          drain("rate");
        end
      end
      rate_mode = 1'b0;
      $display("path rate: slowest path %0d requests and %0d answers in %0d cycles (target %0d)",
               slowest, slowest_answers, WINDOW, WINDOW);
    end

    // a local hit meets answers to the mesh ingress that the switch holds
    begin
      int unsigned lat_held;
      int unsigned refused;
      int unsigned first_held;
      first_held = next_id;
      mesh_rsp_block = 1'b1;
      rate_mode = 1'b1;
      rate_src = NUM_QUADS;
      rate_tgt = 0;
      issuing = 1'b1;
      refused = 0;
      repeat (24) begin
        step();
        refused += int'(slice_rsp_valid[0] && !slice_rsp_ready[0]);
      end
      issuing = 1'b0;
      rate_mode = 1'b0;
      repeat (4) step();
      if (!(min_rsp_valid && !min_rsp_ready)) begin
        fail("held case: no answer is held at the mesh ingress");
      end
      measure_latency(0, 0, lat_held, handshake_unused);
      refused += int'(slice_rsp_valid[0] && !slice_rsp_ready[0]);
      $display("local hit behind %0d held mesh answers: load-to-use %0d cycles (unloaded %0d)",
               next_id - first_held - 1, lat_held + 2, lat_local + 2);
      if (lat_held != lat_local) begin
        fail("the local hit waited behind a held answer");
      end
      if (refused != 0) begin
        fail($sformatf("slice 0 answers refused in %0d cycles", refused));
      end
      mesh_rsp_block = 1'b0;
      drain("held answers");
      check_all(first_held, "held answers");
    end

    // fairness: all threads but one saturate slice 0
    fairness_mode = 1'b1;
    fair_target = 0;
    fair_victim = NT - 1;
    fair_max = 0;
    fair_count = 0;
    issuing = 1'b1;
    repeat (3000) step();
    fair_remote = fair_max;
    $display("fairness, remote quad: %0d answers, longest wait %0d cycles (target at most 64)",
             fair_count, fair_remote);
    if (fair_count < 10) begin
      fail("fairness: the odd thread was starved");
    end
    issuing = 1'b0;
    fairness_mode = 1'b0;
    drain("fairness remote");

    fairness_mode = 1'b1;
    fair_victim = THREADS_PER_QUAD - 1;
    fair_max = 0;
    fair_count = 0;
    issuing = 1'b1;
    repeat (3000) step();
    fair_own = fair_max;
    $display("fairness, own quad: %0d answers, longest wait %0d cycles (target at most 64)",
             fair_count, fair_own);
    if (fair_count < 10) begin
      fail("fairness: the own-quad thread was starved");
    end
    issuing = 1'b0;
    fairness_mode = 1'b0;
    drain("fairness own");

    if (fair_remote > 64 || fair_own > 64) begin
      fail("fairness above 64 cycles");
    end

    for (int path = 0; path < 3; path++) begin
      for (int value = 0; value < 2; value++) begin
        if (missed_seen[path][value] == 0) begin
          fail($sformatf("no answer with missed bit %0d on return path %0d", value, path));
        end
      end
    end
    $display("missed bit passed: direct %0d/%0d, switched %0d/%0d, to the mesh %0d/%0d (clear/set)",
             missed_seen[0][0], missed_seen[0][1], missed_seen[1][0], missed_seen[1][1],
             missed_seen[2][0], missed_seen[2][1]);

    if (errors == 0) begin
      $display("switch: PASS (%0d requests)", next_id);
      $display("1 passed, 0 failed");
    end else begin
      $display("switch: FAIL, %0d errors", errors);
      $display("0 passed, 1 failed");
      $fatal(1, "%0d errors", errors);
    end
    $finish;
  end

  initial begin
    #20000000;
    $display("switch: FAIL, watchdog");
    $fatal(1, "watchdog");
  end

endmodule
