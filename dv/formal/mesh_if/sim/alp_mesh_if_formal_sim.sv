module alp_mesh_if_formal_sim
  import alp_pkg::*, alp_cfg_pkg::*;
#(
  parameter int unsigned CYCLES = 8000,
  parameter int unsigned SCOPE = 0,
  parameter int unsigned WATCH = 0
);

  localparam int unsigned TABLE_ENTRIES = 8;
  localparam int unsigned SLICE_CAP = 4;
  localparam int unsigned SLOT_IDX_W = $clog2(TABLE_ENTRIES);
  localparam int unsigned OWN = 5;
  localparam int unsigned LINE_LSB = OFFSET_W - LINE_W;

  logic                     clk;
  logic                     rst_n;
  logic                     cluster_rst_n;
  logic                     run_valid;
  logic [(1<<RUN_W)-1:0]    run_idle;
  mem_size_t                mem_size;
  subst_t                   slice_subst;
  logic [NUM_VCS-1:0]       inj_credit;
  logic                     ej_valid;
  flit_t                    ej_flit;
  logic                     meg_req_valid;
  creq_t                    meg_req;
  logic                     meg_rsp_ready;
  logic                     min_req_ready;
  logic                     answer;
  logic [SLOT_IDX_W-1:0]    answer_pick;
  crsp_t                    answer_rsp;
  logic                     be_tx_valid;
  flit_t                    be_tx_flit;
  logic                     be_rx_ready;
  logic                     be_rx_done_valid;
  logic                     be_rx_done_err;
  logic [PKT_RET_W-1:0]     watch_ret;
  logic [TID_W-1:0]         watch_thread;
  logic [CLUSTER_W-1:0]     watch_cluster;
  logic [TID_W-1:0]         watch_remote;
  logic [REMOTE_ADDR_W-1:0] watch_addr;
  logic [RUN_W-1:0]         run;

  alp_mesh_if_formal #(
    .TABLE_ENTRIES(TABLE_ENTRIES),
    .SLICE_CAP(SLICE_CAP),
    .SCOPE(SCOPE)
  ) u_harness (
    .i_clk(clk),
    .i_rst_n(rst_n),
    .i_cluster_rst_n(cluster_rst_n),
    .i_mem_size(mem_size),
    .i_slice_subst(slice_subst),
    .i_inj_credit(inj_credit),
    .i_ej_valid(ej_valid),
    .i_ej_flit(ej_flit),
    .i_meg_req_valid(meg_req_valid),
    .i_meg_req(meg_req),
    .i_meg_rsp_ready(meg_rsp_ready),
    .i_min_req_ready(min_req_ready),
    .i_answer(answer),
    .i_answer_pick(answer_pick),
    .i_answer_rsp(answer_rsp),
    .i_be_tx_valid(be_tx_valid),
    .i_be_tx_flit(be_tx_flit),
    .i_be_rx_ready(be_rx_ready),
    .i_be_rx_done_valid(be_rx_done_valid),
    .i_be_rx_done_err(be_rx_done_err),
    .i_watch_ret(watch_ret),
    .i_watch_thread(watch_thread),
    .i_watch_cluster(watch_cluster),
    .i_watch_remote(watch_remote),
    .i_watch_addr(watch_addr),
    .i_run_valid(run_valid),
    .i_run(run),
    .i_run_idle(run_idle)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  int pct_ej;
  int pct_ready;
  int pct_answer;
  int pct_credit;
  int watch_at;
  int ej_left[2];
  int cluster_left;
  bit last_rst_n;
  int stray_left[NUM_VCS];

  function automatic int pick(int lo, int hi);
    return int'($urandom_range(hi, lo));
  endfunction

  function automatic bit chance(int pct);
    return $urandom_range(0, 99) < pct;
  endfunction

  // a head on the request network with the restricted payload of the harness
  function automatic flit_t request_head(int vc, bit watched);
    pkt_req_t p;
    flit_t f;
    int roll;
    p = '0;
    roll = pick(0, 99);
    p.head.kind = (roll < 75) ? PKT_REQ : (roll < 90 && vc == 0) ? PKT_LINE : pkt_e'(pick(0, 7));
    p.head.dst = (pick(0, 19) == 0) ? CLUSTER_W'(pick(0, 15)) : CLUSTER_W'(OWN);
    {p.head.src, p.head.id, p.head.slot, p.head.gen, p.head.epoch, p.head.run} = PKT_RET_W'($urandom);
    if (pick(0, 3) == 0 && vc == int'(watch_remote[0])) begin
      p.head.src = watch_cluster;
      p.head.id = watch_remote;
    end else if (p.head.src == watch_cluster && p.head.id == watch_remote) begin
      p.head.src = p.head.src + 1'b1;
    end
    p.op = mop_e'((pick(0, 9) == 0) ? pick(5, 15) : pick(0, 4));
    p.amo = AMO_SWAP;
    p.size = SIZE_D;
    p.addr[OFFSET_W+:PTAG_W] = PTAG_W'((pick(0, 9) == 0) ? pick(0, 31) : pick(1, 15));
    p.addr[LINE_LSB+:3] = 3'(pick(0, 7));
    p.addr[OFFSET_W-1] = (pick(0, 9) == 0);
    if (p.head.src == watch_cluster && p.head.id == watch_remote) begin
      p.addr = watch_addr;
      p.wdata[u_harness.SEQ_W-1:0] = u_harness.remote_in_r;
    end
    if (watched) begin
      {p.head.src, p.head.id, p.head.slot, p.head.gen, p.head.epoch, p.head.run} = watch_ret;
      if (p.head.src == watch_cluster && p.head.id == watch_remote) begin
        p.addr = watch_addr;
        p.wdata[u_harness.SEQ_W-1:0] = u_harness.remote_in_r;
      end
    end else if ({p.head.src, p.head.id, p.head.slot, p.head.gen, p.head.epoch, p.head.run} == watch_ret) begin
      p.head.epoch = p.head.epoch + 1'b1;
    end
    p.head.ret_par = pkt_ret_parity(p.head) ^ (pick(0, 29) == 0);
    p.head.hdr_par = pkt_hdr_parity(p) ^ (pick(0, 29) == 0);
    p.head.undeliv = (pick(0, 39) == 0);
    if (!watched && {p.head.src, p.head.id, p.head.slot, p.head.gen, p.head.epoch, p.head.run} == watch_ret) begin
      p.head.ret_par = !pkt_ret_parity(p.head);
    end
    f.head = 1'b1;
    f.vc = VC_W'(vc);
    f.poison = '0;
    f.data = p;
    f.tail = (p.head.kind != PKT_LINE) || (pick(0, 19) == 0);
    return f;
  endfunction

  task automatic drive_eject();
    int v;
    ej_valid = 1'b0;
    ej_flit = '0;
    if (!chance(pct_ej)) return;
    v = pick(0, (SCOPE == 1) ? 1 : NUM_VCS - 1);
    if (SCOPE == 2 || u_harness.ej_credits_r[v] == '0) return;
    ej_valid = 1'b1;
    ej_flit.vc = VC_W'(v);
    if (v < 2 && ej_left[v] > 0) begin
      // data flits of a line write, the last one sometimes an error tail
      ej_left[v]--;
      ej_flit.head = 1'b0;
      ej_flit.tail = (ej_left[v] == 0) || (pick(0, 29) == 0);
      if (ej_flit.tail) ej_left[v] = 0;
      ej_flit.data = (ej_flit.tail && pick(0, 9) == 0) ? '1 : '0;
      ej_flit.poison = (ej_flit.data == '1) ? ERR_TAIL_POISON : 2'(pick(0, 2));
    end else if (stray_left[v] > 0 || pick(0, 49) == 0) begin
      // flits without a head
      if (stray_left[v] == 0) stray_left[v] = pick(1, 2);
      stray_left[v]--;
      ej_flit.head = 1'b0;
      ej_flit.tail = (stray_left[v] == 0);
      ej_flit.data = '0;
    end else if (v < 2) begin
      bit watched;
      // the watched remote thread sends on its own VC only
      if (v != int'(watch_remote[0]) && chance(50)) begin
        ej_valid = 1'b0;
        return;
      end
      watched = !u_harness.watch_sent_r && (int'(u_harness.remote_in_r) >= watch_at % 8)
        && chance(30) && !((watch_ret[PKT_RET_W-1-:CLUSTER_W+TID_W] == {watch_cluster, watch_remote})
        && (v != int'(watch_remote[0])));
      ej_flit = request_head(v, watched);
      if (!ej_flit.tail) ej_left[v] = LINE_DATA_FLITS;
    end else begin
      pkt_rsp_t r;
      r = '0;
      r.head.kind = (pick(0, 3) == 0) ? PKT_LINE_ACK : PKT_RSP;
      r.head.dst = CLUSTER_W'(OWN);
      {r.head.src, r.head.id, r.head.slot, r.head.gen, r.head.epoch, r.head.run} = PKT_RET_W'($urandom);
      if (chance(80)) r.head.run = run;
      r.head.ret_par = pkt_ret_parity(r.head);
      r.head.hdr_par = pkt_hdr_parity(r) ^ (pick(0, 19) == 0);
      ej_flit.head = 1'b1;
      ej_flit.tail = 1'b1;
      ej_flit.data = r;
      ej_flit.data[XLEN-1+FLIT_W-PKT_HEAD_W-3-:XLEN] = '0;
    end
  endtask

  task automatic drive_egress();
    if (u_harness.meg_wait_r) begin
      meg_req_valid = 1'b1;
      meg_req = u_harness.meg_req_r;
      return;
    end
    meg_req_valid = (SCOPE != 1) && chance(pct_ej);
    meg_req = '0;
    meg_req.op = mop_e'(pick(0, 4));
    meg_req.space = SPACE_REMOTE;
    meg_req.addr = 32'hC000_0000 | 32'($urandom_range(0, 32'h03FF_FFFF)) | (32'(pick(0, 15)) << 26);
    meg_req.src.id = (pick(0, 2) == 0) ? watch_thread : TID_W'(pick(0, 31));
    meg_req.slot = SLOT_W'(pick(0, 3));
    meg_req.wdata[u_harness.SEQ_W-1:0] = (meg_req.src.id == watch_thread) ? u_harness.egress_in_r : 6'(pick(0, 63));
  endtask

  task automatic drive_engine();
    pkt_line_t h;
    if (u_harness.tx_wait_r) begin
      be_tx_valid = 1'b1;
      be_tx_flit = u_harness.tx_flit_r;
      return;
    end
    be_tx_valid = (SCOPE != 1) && ((u_harness.tx_left_r != '0) ? chance(80) : chance(pct_ej / 4));
    be_tx_flit = '0;
    be_tx_flit.vc = VC_W'(pick(0, 3));
    be_tx_flit.head = (u_harness.tx_left_r == '0);
    be_tx_flit.tail = (u_harness.tx_left_r == 3'd1);
    if (be_tx_flit.head) begin
      h = '0;
      h.head.kind = PKT_LINE;
      h.head.dst = CLUSTER_W'(pick(0, 15));
      h.head.id = TID_W'(pick(0, 31));
      h.line = LINE_W'($urandom);
      be_tx_flit.data = h;
    end
  endtask

  task automatic drive();
    for (int v = 0; v < NUM_VCS; v++) begin
      inj_credit[v] = (u_harness.inj_fill_r[v] != '0) && chance(pct_credit);
    end
    drive_eject();
    drive_egress();
    drive_engine();
    meg_rsp_ready = chance(pct_ready);
    min_req_ready = chance(pct_ready);
    answer_pick = SLOT_IDX_W'(pick(0, TABLE_ENTRIES - 1));
    answer = u_harness.held_r[answer_pick] && chance(pct_answer);
    answer_rsp = '0;
    answer_rsp.ack = 1'(pick(0, 1));
    answer_rsp.err = (pick(0, 9) == 0);
    be_rx_ready = chance(pct_ready);
    be_rx_done_valid = (u_harness.heads_r != '0) && chance(pct_answer);
    be_rx_done_err = (pick(0, 9) == 0);
  endtask

  initial begin
    rst_n = 1'b0;
    cluster_rst_n = 1'b0;
    cluster_left = 0;
    run = RUN_W'(pick(0, 3));
    run_valid = 1'b1;
    run_idle = '0;
    mem_size = mem_size_t'((NUM_SLICES == 8) ? 32'h0018_0000 : 32'h0000_8000);
    for (int s = 0; s < MAX_SLICES; s++) slice_subst[s] = SLICE_W'(pick(0, NUM_SLICES - 1));
    watch_ret = PKT_RET_W'($urandom);
    watch_thread = TID_W'(WATCH % 32);
    watch_cluster = CLUSTER_W'(pick(0, 15));
    watch_remote = TID_W'(pick(0, 31));
    watch_addr = '0;
    watch_addr[OFFSET_W+:PTAG_W] = PTAG_W'(pick(1, 15));
    watch_addr[LINE_LSB+:3] = 3'(pick(0, 7));
    watch_at = pick(0, 7);
    ej_valid = 1'b0;
    ej_flit = '0;
    meg_req_valid = 1'b0;
    meg_req = '0;
    be_tx_valid = 1'b0;
    be_tx_flit = '0;
    inj_credit = '0;
    answer = 1'b0;
    answer_pick = '0;
    answer_rsp = '0;
    be_rx_done_valid = 1'b0;
    be_rx_done_err = 1'b0;
    be_rx_ready = 1'b0;
    meg_rsp_ready = 1'b0;
    min_req_ready = 1'b0;
    ej_left = '{0, 0};
    foreach (stray_left[v]) stray_left[v] = 0;
    repeat (3) @(negedge clk);
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      if (cycle % 400 == 0) begin
        pct_ej = pick(20, 100);
        pct_ready = pick(10, 100);
        pct_answer = pick(5, 60);
        pct_credit = pick(10, 100);
      end
      rst_n = (pick(0, 2999) != 0);
      if (!rst_n) begin
        ej_left = '{0, 0};
        foreach (stray_left[v]) stray_left[v] = 0;
        watch_at = pick(0, 7);
      end
      // Cluster resets of one to eight cycles. The run may change in the cycle after one, or
      // while there is none.
      last_rst_n = cluster_rst_n;
      if (cluster_left > 0) cluster_left--;
      else if (pick(0, 299) == 0) cluster_left = pick(1, 8);
      cluster_rst_n = rst_n && (cluster_left == 0);
      if ((!last_rst_n || !run_valid) && chance(30)) begin
        run = RUN_W'(pick(0, 3));
        run_valid = chance(80);
      end
      run_idle = (1 << RUN_W)'(pick(0, 15));
      drive();
      @(negedge clk);
    end
    finish_run();
  end

  // the properties of the harness again, as implications
  s_answer_once :
  assert property (@(posedge clk) disable iff (!u_harness.checking)
    u_harness.watch_answer |-> u_harness.watch_sent_r && (u_harness.answers_r == '0));
  s_table :
  assert property (@(posedge clk) disable iff (!u_harness.checking)
    u_harness.min_take |-> !u_harness.held_full);
  s_answer_room :
  assert property (@(posedge clk) disable iff (!u_harness.checking)
    u_harness.min_rsp_valid && !u_harness.in_reset |-> u_harness.min_rsp_ready);
  s_vc :
  assert property (@(posedge clk) disable iff (!u_harness.checking)
    u_harness.inj_valid |-> u_harness.vc_ok);
  s_egress_order :
  assert property (@(posedge clk) disable iff (!u_harness.checking)
    u_harness.egress_out |-> u_harness.inj_req.wdata[u_harness.SEQ_W-1:0] == u_harness.egress_out_r);
  s_egress_phantom :
  assert property (@(posedge clk) disable iff (!u_harness.checking)
    u_harness.egress_out |-> u_harness.egress_out_r != u_harness.egress_in_r);
  s_remote_order :
  assert property (@(posedge clk) disable iff (!u_harness.checking)
    u_harness.remote_out && u_harness.remote_seen_r |->
      (u_harness.remote_step != '0) && !u_harness.remote_step[u_harness.SEQ_W-1]);

  s_run :
  assert property (@(posedge clk) disable iff (!u_harness.checking) u_harness.run_ok);
  s_reset_quiet :
  assert property (@(posedge clk) disable iff (!u_harness.checking)
    u_harness.in_reset |-> u_harness.quiet_ok);

  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_cap
    s_slice_cap :
    assert property (@(posedge clk) disable iff (!u_harness.checking)
      u_harness.min_take && (u_harness.min_req_tgt == TGT_W'(s)) |->
        u_harness.at_slice[s] < SLICE_CAP);
  end

  // exercise counts, one for the antecedent of every property
  int unsigned n_answers;
  int unsigned n_watch_answers;
  int unsigned n_taken;
  int unsigned n_capped;
  int unsigned n_slice_answers;
  int unsigned n_injected;
  int unsigned n_egress;
  int unsigned n_remote;
  int unsigned n_reset;
  int unsigned n_cluster_reset;
  int unsigned n_no_run;

  always @(posedge clk) begin
    if (u_harness.checking) begin
      if (u_harness.inj_answer) n_answers++;
      if (u_harness.watch_answer) n_watch_answers++;
      if (u_harness.min_take) n_taken++;
      for (int s = 0; s < NUM_SLICES; s++) begin
        if (u_harness.at_slice[s] == SLICE_CAP) n_capped++;
      end
      if (u_harness.min_rsp_valid) n_slice_answers++;
      if (u_harness.inj_valid) n_injected++;
      if (u_harness.egress_out) n_egress++;
      if (u_harness.remote_out && u_harness.remote_seen_r) n_remote++;
    end
    if (!rst_n) n_reset++;
    if (u_harness.checking && !cluster_rst_n) n_cluster_reset++;
    if (u_harness.checking && !run_valid) n_no_run++;
  end

  task automatic need(string name, int unsigned count);
    if (count == 0) $error("%s was never exercised", name);
    $display("  %s: %0d", name, count);
  endtask

  task automatic finish_run();
    bit ok;
    $display("mesh_if scope %0d, watch %0d, %0d cycles", SCOPE, WATCH, CYCLES);
    need("a_vc (flits injected)", n_injected);
    need("a_reset (resets after start)", n_reset);
    need("a_reset_quiet (cycles of cluster reset)", n_cluster_reset);
    need("a_run (cycles without a run)", n_no_run);
    ok = (n_injected != 0) && (n_reset != 0) && (n_cluster_reset != 0) && (n_no_run != 0);
    if (SCOPE != 2) begin
      need("answers injected", n_answers);
      need("a_answer_once (watched answers)", n_watch_answers);
      need("a_table (requests taken by slices)", n_taken);
      need("a_table (a slice at its cap)", n_capped);
      need("a_answer_room (slice answers)", n_slice_answers);
      need("a_remote_order (watched remote requests after the first)", n_remote);
      ok = ok && (n_answers != 0) && (n_watch_answers != 0) && (n_taken != 0) && (n_capped != 0)
        && (n_slice_answers != 0) && (n_remote != 0);
    end
    if (SCOPE != 1) begin
      need("a_egress_order and a_egress_phantom (watched requests out)", n_egress);
      ok = ok && (n_egress != 0);
    end
    if (ok) $display("PASS mesh_if_formal");
    else $display("FAIL mesh_if_formal");
    $finish;
  endtask

endmodule
