module alp_mesh_if
  import alp_pkg::*, alp_cfg_pkg::*;
#(
  parameter int unsigned MESH_X = 0,
  parameter int unsigned MESH_Y = 0,
  // remote request table, and the entries that one home slice may hold
  parameter int unsigned TABLE_ENTRIES = 8,
  parameter int unsigned SLICE_CAP = 4
) (
  input logic i_clk,
  // mesh fabric reset, and the cluster's own reset, under which the interface keeps running
  input logic i_rst_n,
  input logic i_cluster_rst_n,

  input mem_size_t i_mem_size,
  input subst_t    i_slice_subst,

  // run of this cluster, written into every request and line write it sends
  input  logic             i_run_valid,
  input  logic [RUN_W-1:0] i_run,
  input  logic [(1<<RUN_W)-1:0] i_run_idle,
  output logic             o_sent_valid,
  output logic [RUN_W-1:0] o_sent_run,
  output logic             o_answered_valid,
  output logic [RUN_W-1:0] o_answered_run,

  // router local port
  output logic               o_inj_valid,
  output flit_t              o_inj_flit,
  input  logic [NUM_VCS-1:0] i_inj_credit,
  input  logic               i_ej_valid,
  input  flit_t              i_ej_flit,
  output logic [NUM_VCS-1:0] o_ej_credit,

  // cache switch mesh egress: this cluster's requests to other clusters
  input  logic  i_meg_req_valid,
  input  creq_t i_meg_req,
  output logic  o_meg_req_ready,
  output logic  o_meg_rsp_valid,
  output crsp_t o_meg_rsp,
  input  logic  i_meg_rsp_ready,

  // cache switch mesh ingress: other clusters' requests to this one
  output logic  o_min_req_valid,
  output creq_t o_min_req,
  output tgt_t  o_min_req_tgt,
  input  logic  i_min_req_ready,
  input  logic  i_min_rsp_valid,
  input  crsp_t i_min_rsp,
  output logic  o_min_rsp_ready,

  // block engine: outgoing line writes and their acknowledgments
  input  logic              i_be_tx_valid,
  input  flit_t             i_be_tx_flit,
  output logic              o_be_tx_ready,
  output logic              o_be_ack_valid,
  output logic [TID_W-1:0]  o_be_ack_id,
  output logic [GEN_W-1:0]  o_be_ack_gen,
  output logic              o_be_ack_err,

  // block engine: incoming line writes, and one done per accepted head in order
  output logic  o_be_rx_valid,
  output flit_t o_be_rx_flit,
  input  logic  i_be_rx_ready,
  input  logic  i_be_rx_done_valid,
  input  logic  i_be_rx_done_err,

  // one packet dropped in this cycle
  output logic o_err_drop
);

  localparam logic [CLUSTER_W-1:0] CLUSTER_ID = CLUSTER_W'(MESH_Y * 4 + MESH_X);
  localparam int unsigned ENTRY_W = $clog2(TABLE_ENTRIES);
  localparam int unsigned EGRESS_DEPTH = 2;
  localparam int unsigned LINE_ACKS = 4;
  localparam int unsigned REQ_VCS = 2;
  localparam int unsigned SLICE_SPAN = 1 << SLICE_W;

  // injection sources, in arbitration order, with one request source per VC
  localparam int unsigned SRC_REQ = 0;
  localparam int unsigned SRC_LINE = 2;
  localparam int unsigned SRC_RSP = 3;
  localparam int unsigned SRC_ANS = 4;
  localparam int unsigned SRC_ACK = 5;
  localparam int unsigned SRC_OWED = 6;
  localparam int unsigned SOURCES = 7;

  localparam flit_t ERR_TAIL = '{
      head: 1'b0,
      tail: 1'b1,
      vc: VC_REQ0,
      poison: ERR_TAIL_POISON,
      data: ERR_TAIL_DATA
  };

  logic [NUM_VCS-1:0] ej_valid;
  flit_t [NUM_VCS-1:0] ej_flit;
  slice_id_t [REQ_VCS-1:0] ej_slice;
  logic [NUM_VCS-1:0] ej_pop;
  logic [NUM_VCS-1:0] ej_room;
  logic [NUM_VCS-1:0] ej_credit_r;
  slice_id_t arriving_slice;

  logic [SOURCES-1:0] src_valid;
  flit_t [SOURCES-1:0] src_flit;
  logic [SOURCES-1:0] src_take;

  logic in_reset;
  logic egress_rst_n;
  logic [REQ_VCS-1:0] egress_room;
  logic [REQ_VCS-1:0] egress_valid;
  logic egress_vc;
  logic refuse_req_ready;
  logic rsp_room;
  crsp_t rsp_head;
  logic [RUN_W-1:0] rsp_run;
  logic [ENTRY_W-1:0] rsp_entry;

  logic [SLICE_SPAN-1:0] table_room;
  logic table_push;
  creq_t table_push_req;
  logic [RUN_W-1:0] table_push_run;
  slice_id_t table_push_slice;
  crsp_t answer;
  logic [RUN_W-1:0] answer_run;
  logic [ENTRY_W-1:0] answer_entry;
  crsp_t owed;
  logic [RUN_W-1:0] owed_run;

  logic line_open;
  logic cut_r;
  logic cut;
  logic sink_r;
  logic sink_take;
  logic [TID_W-1:0] sink_id_r;
  logic [GEN_W-1:0] sink_gen_r;
  logic refuse_line;
  logic [TID_W-1:0] refuse_line_id;
  logic [GEN_W-1:0] refuse_line_gen;
  // only the kind, id, gen and run of these heads are read
  // verilator lint_off UNUSEDSIGNAL
  pkt_head_t be_tx_head;
  pkt_head_t inj_head;
  // verilator lint_on UNUSEDSIGNAL

  logic line_store;
  logic line_commit;
  logic line_abort;
  flit_t line_flit;
  logic line_free;

  logic req_drop;
  logic rsp_drop;
  logic drop_held_r;
  logic err_drop_r;

  // the space field is always SPACE_REMOTE here
  // verilator lint_off UNUSEDSIGNAL
  function automatic flit_t request_flit(creq_t r, logic [RUN_W-1:0] run);
    pkt_req_t p;
    p = '0;
    p.head.kind = PKT_REQ;
    p.head.dst = r.addr[CLUSTER_LSB+:CLUSTER_W];
    p.head.src = CLUSTER_ID;
    p.head.id = r.src.id;
    p.head.slot = r.slot;
    p.head.gen = r.gen;
    p.head.epoch = r.epoch;
    p.head.run = run;
    p.op = r.op;
    p.amo = r.amo;
    p.size = r.size;
    p.addr = r.addr[REMOTE_ADDR_W-1:0];
    p.wpoison = r.wpoison;
    p.wdata = r.wdata;
    p.head.ret_par = pkt_ret_parity(p.head);
    p.head.hdr_par = pkt_hdr_parity(p);
    return '{head: 1'b1, tail: 1'b1, vc: VC_REQ0 | VC_W'(r.src.id[0]), poison: '0, data: p};
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  function automatic flit_t response_flit(crsp_t r, logic [RUN_W-1:0] run);
    pkt_rsp_t p;
    p = '0;
    p.head.kind = PKT_RSP;
    p.head.dst = r.dst.cluster;
    p.head.src = r.dst.cluster;
    p.head.id = r.dst.id;
    p.head.slot = r.slot;
    p.head.gen = r.gen;
    p.head.epoch = r.epoch;
    p.head.run = run;
    p.ack = r.ack;
    p.poison = r.poison;
    p.err = r.err;
    p.data = r.data;
    p.missed = r.missed;
    p.head.ret_par = pkt_ret_parity(p.head);
    p.head.hdr_par = pkt_hdr_parity(p);
    return '{head: 1'b1, tail: 1'b1, vc: VC_RSP0 | VC_W'(r.dst.id[0]), poison: '0, data: p};
  endfunction

  // the engine leaves src, run and both parities of its line head to the interface
  function automatic flit_t line_flit_out(flit_t f, logic [RUN_W-1:0] run);
    flit_t o;
    pkt_line_t p;
    o = f;
    o.vc = VC_REQ0;
    if (f.head) begin
      p = f.data;
      p.head.undeliv = 1'b0;
      p.head.src = CLUSTER_ID;
      p.head.run = run;
      p.head.ret_par = pkt_ret_parity(p.head);
      p.head.hdr_par = pkt_hdr_parity(p);
      o.data = p;
    end
    return o;
  endfunction

  // Only a request reads its home slice, and then only its tag and line.
  // verilator lint_off UNUSEDSIGNAL
  function automatic slice_id_t request_slice(flit_t f, subst_t subst);
    pkt_req_t p;
    p = f.data;
    return subst[home_slice(p.addr[OFFSET_W+:PTAG_W], p.addr[OFFSET_W-1-:LINE_W], '0)];
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  assign in_reset = !i_cluster_rst_n;

  // The home slice is looked up as a request enters its buffer, to keep the substitution
  // table off the path from the buffer head to the table. SLICE_SUBST changes only with a
  // defect map, which moves every offset anyway.
  assign arriving_slice = request_slice(i_ej_flit, i_slice_subst);

  // ejection buffers, one credit back per flit that leaves
  for (genvar v = 0; v < NUM_VCS; v++) begin : g_eject
    localparam int unsigned SIDE_W = (v < REQ_VCS) ? SLICE_W : 0;

    logic [SIDE_W+$bits(flit_t)-1:0] entry_in;
    logic [SIDE_W+$bits(flit_t)-1:0] entry_out;

    if (v < REQ_VCS) begin : g_request
      assign entry_in = {arriving_slice, i_ej_flit};
      assign ej_slice[v] = entry_out[$bits(flit_t)+:SLICE_W];
    end else begin : g_response
      assign entry_in = i_ej_flit;
    end

    // verilator lint_off PINCONNECTEMPTY
    alp_fifo #(
      .WIDTH(SIDE_W + $bits(flit_t)),
      .DEPTH(MESH_VC_DEPTH)
    ) u_buffer (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_ej_valid && (i_ej_flit.vc == VC_W'(v))),
      .o_ready(ej_room[v]),
      .i_data(entry_in),
      .o_valid(ej_valid[v]),
      .i_ready(ej_pop[v]),
      .o_data(entry_out),
      .o_count()
    );
    // verilator lint_on PINCONNECTEMPTY

    assign ej_flit[v] = entry_out[$bits(flit_t)-1:0];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ej_credit_r <= '0;
    end else begin
      ej_credit_r <= ej_pop;
    end
  end

  assign o_ej_credit = ej_credit_r;

  // request network: requests to this cluster and incoming line writes
  alp_mesh_if_rx_req #(
    .CLUSTER_ID(CLUSTER_ID)
  ) u_rx_req (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_cluster_rst_n(i_cluster_rst_n),
    .i_mem_size(i_mem_size),
    .i_valid(ej_valid[1:0]),
    .i_flit(ej_flit[1:0]),
    .i_slice(ej_slice),
    .o_pop(ej_pop[1:0]),
    .i_room(table_room),
    .o_push(table_push),
    .o_push_req(table_push_req),
    .o_push_run(table_push_run),
    .o_push_slice(table_push_slice),
    .o_ans_valid(src_valid[SRC_ANS]),
    .o_ans_flit(src_flit[SRC_ANS]),
    .i_ans_take(src_take[SRC_ANS]),
    .o_line_store(line_store),
    .o_line_commit(line_commit),
    .o_line_abort(line_abort),
    .o_line_flit(line_flit),
    .i_line_free(line_free),
    .i_drop_ok(!drop_held_r),
    .o_drop(req_drop)
  );

  alp_mesh_if_line #(
    .ACK_DEPTH(LINE_ACKS)
  ) u_line (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_cluster_rst_n(i_cluster_rst_n),
    .i_store(line_store),
    .i_flit(line_flit),
    .i_commit(line_commit),
    .i_abort(line_abort),
    .o_free(line_free),
    .o_be_rx_valid(o_be_rx_valid),
    .o_be_rx_flit(o_be_rx_flit),
    .i_be_rx_ready(i_be_rx_ready),
    .i_be_rx_done_valid(i_be_rx_done_valid),
    .i_be_rx_done_err(i_be_rx_done_err),
    .o_ack_valid(src_valid[SRC_ACK]),
    .o_ack_flit(src_flit[SRC_ACK]),
    .i_ack_take(src_take[SRC_ACK])
  );

  // response network: answers to this cluster's threads and block engine
  alp_mesh_if_rx_rsp #(
    .CLUSTER_ID(CLUSTER_ID)
  ) u_rx_rsp (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_cluster_rst_n(i_cluster_rst_n),
    .i_run_valid(i_run_valid),
    .i_run(i_run),
    .i_run_idle(i_run_idle),
    .i_valid(ej_valid[3:2]),
    .i_flit(ej_flit[3:2]),
    .o_pop(ej_pop[3:2]),
    .o_meg_rsp_valid(o_meg_rsp_valid),
    .o_meg_rsp(o_meg_rsp),
    .i_meg_rsp_ready(i_meg_rsp_ready),
    .o_be_ack_valid(o_be_ack_valid),
    .o_be_ack_id(o_be_ack_id),
    .o_be_ack_gen(o_be_ack_gen),
    .o_be_ack_err(o_be_ack_err),
    .i_refuse_req_valid(i_meg_req_valid && !i_run_valid && !in_reset),
    .i_refuse_req(i_meg_req),
    .o_refuse_req_ready(refuse_req_ready),
    .i_refuse_line_valid(refuse_line),
    .i_refuse_line_id(refuse_line_id),
    .i_refuse_line_gen(refuse_line_gen),
    .o_answered_valid(o_answered_valid),
    .o_answered_run(o_answered_run),
    .o_drop(rsp_drop)
  );

  // Both networks share one drop pulse. A request drop waits while a pulse is held.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      drop_held_r <= 1'b0;
      err_drop_r <= 1'b0;
    end else begin
      err_drop_r <= req_drop || rsp_drop || drop_held_r;
      drop_held_r <= drop_held_r ? rsp_drop : (req_drop && rsp_drop);
    end
  end

  assign o_err_drop = err_drop_r;

  // remote request table and the slice queues behind it
  alp_mesh_if_table #(
    .TABLE_ENTRIES(TABLE_ENTRIES),
    .SLICE_CAP(SLICE_CAP)
  ) u_table (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_cluster_rst_n(i_cluster_rst_n),
    .o_room(table_room),
    .i_push(table_push),
    .i_push_req(table_push_req),
    .i_push_run(table_push_run),
    .i_push_slice(table_push_slice),
    .o_min_req_valid(o_min_req_valid),
    .o_min_req(o_min_req),
    .o_min_req_tgt(o_min_req_tgt),
    .i_min_req_ready(i_min_req_ready),
    .i_answer_valid(i_min_rsp_valid && o_min_rsp_ready),
    .i_answer(i_min_rsp),
    .o_answer(answer),
    .o_answer_run(answer_run),
    .o_answer_entry(answer_entry),
    .i_free(src_take[SRC_RSP]),
    .i_free_entry(rsp_entry),
    .o_owed_valid(src_valid[SRC_OWED]),
    .o_owed(owed),
    .o_owed_run(owed_run),
    .i_owed_take(src_take[SRC_OWED])
  );

  assign src_flit[SRC_OWED] = response_flit(owed, owed_run);

  // Egress requests, one queue per VC. A cluster reset discards the requests not yet sent.
  assign egress_vc = i_meg_req.src.id[0];
  assign egress_rst_n = i_rst_n && i_cluster_rst_n;

  // verilator lint_off PINCONNECTEMPTY
  for (genvar v = 0; v < REQ_VCS; v++) begin : g_egress
    alp_fifo #(
      .WIDTH($bits(flit_t)),
      .DEPTH(EGRESS_DEPTH)
    ) u_queue (
      .i_clk(i_clk),
      .i_rst_n(egress_rst_n),
      .i_valid(i_meg_req_valid && o_meg_req_ready && i_run_valid && (egress_vc == 1'(v))),
      .o_ready(egress_room[v]),
      .i_data(request_flit(i_meg_req, i_run)),
      .o_valid(egress_valid[v]),
      .i_ready(src_take[SRC_REQ+v]),
      .o_data(src_flit[SRC_REQ+v]),
      .o_count()
    );

    assign src_valid[SRC_REQ+v] = egress_valid[v] && !in_reset;
  end

  // The table bounds the slice responses, so this queue never refuses one.
  alp_fifo #(
    .WIDTH(ENTRY_W + RUN_W + $bits(crsp_t)),
    .DEPTH(TABLE_ENTRIES)
  ) u_response (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_valid(i_min_rsp_valid && o_min_rsp_ready),
    .o_ready(rsp_room),
    .i_data({answer_entry, answer_run, answer}),
    .o_valid(src_valid[SRC_RSP]),
    .i_ready(src_take[SRC_RSP]),
    .o_data({rsp_entry, rsp_run, rsp_head}),
    .o_count()
  );
  // verilator lint_on PINCONNECTEMPTY

  // Without a run every request is answered at once with an error response.
  assign o_meg_req_ready = i_rst_n && !in_reset && (i_run_valid ? egress_room[egress_vc] :
      refuse_req_ready);
  assign o_min_rsp_ready = rsp_room && i_rst_n && !in_reset;
  assign src_flit[SRC_RSP] = response_flit(rsp_head, rsp_run);

  // A line write that a cluster reset cuts is closed with an error tail before the engine may
  // send again.
  assign cut = line_open && (cut_r || in_reset);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cut_r <= 1'b0;
    end else begin
      cut_r <= cut && !src_take[SRC_LINE];
    end
  end

  // Without a run the engine's line writes are taken whole and refused at their tail. A line
  // taken this way is finished the same way even if a run comes back meanwhile.
  assign be_tx_head = i_be_tx_flit.data[FLIT_W-1-:PKT_HEAD_W];
  assign sink_take = i_be_tx_valid && !in_reset && !line_open && (sink_r || !i_run_valid);
  assign refuse_line = sink_take && i_be_tx_flit.tail;
  assign refuse_line_id = i_be_tx_flit.head ? be_tx_head.id : sink_id_r;
  assign refuse_line_gen = i_be_tx_flit.head ? be_tx_head.gen : sink_gen_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || in_reset) begin
      sink_r <= 1'b0;
    end else if (sink_take) begin
      sink_r <= !i_be_tx_flit.tail;
    end
  end

  always_ff @(posedge i_clk) begin
    if (sink_take && i_be_tx_flit.head) begin
      sink_id_r  <= be_tx_head.id;
      sink_gen_r <= be_tx_head.gen;
    end
  end

  assign src_valid[SRC_LINE] = cut || (i_be_tx_valid && !in_reset && i_run_valid && !sink_r);
  assign src_flit[SRC_LINE] = cut ? ERR_TAIL : line_flit_out(i_be_tx_flit, i_run);
  assign o_be_tx_ready = (src_take[SRC_LINE] && !cut) || sink_take;

  alp_mesh_if_inject #(
    .SOURCES(SOURCES),
    .LINE_SOURCE(SRC_LINE),
    .SHARE_SOURCE(SRC_REQ)
  ) u_inject (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_valid(src_valid),
    .i_flit(src_flit),
    .o_take(src_take),
    .o_line_open(line_open),
    .o_inj_valid(o_inj_valid),
    .o_inj_flit(o_inj_flit),
    .i_inj_credit(i_inj_credit)
  );

  // run accounting: the heads of this cluster's requests and line writes entering the router
  assign inj_head = o_inj_flit.data[FLIT_W-1-:PKT_HEAD_W];
  assign o_sent_valid = o_inj_valid && o_inj_flit.head &&
      ((inj_head.kind == PKT_REQ) || (inj_head.kind == PKT_LINE));
  assign o_sent_run = inj_head.run;

  a_ej_no_overrun :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_ej_valid |-> ej_room[i_ej_flit.vc]);
  a_ej_credit_pop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (ej_pop & ~ej_valid) == '0);
  a_min_rsp_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_min_rsp_valid && !in_reset |-> o_min_rsp_ready);
  a_min_rsp_mesh :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_min_rsp_valid |-> i_min_rsp.dst.mesh);
  a_meg_req_remote :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_meg_req_valid |-> i_meg_req.space == SPACE_REMOTE);
  a_drop_held_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) drop_held_r |-> !req_drop);
  a_be_tx_handshake :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_be_tx_ready |-> i_be_tx_valid);
  a_inj_idle_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> !o_inj_valid);
  a_sent_with_run :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_sent_valid |-> i_run_valid && (o_sent_run == i_run));
  a_nothing_taken_in_reset :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    in_reset |-> !o_meg_req_ready && !o_min_rsp_ready && !o_be_tx_ready && !o_min_req_valid &&
      !o_meg_rsp_valid && !o_be_ack_valid && !o_be_rx_valid);
  a_no_request_in_reset :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    in_reset |-> !src_take[SRC_REQ] && !src_take[SRC_REQ+1] && (!src_take[SRC_LINE] || cut));
  a_cut_tail :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cut |-> !sink_take);

endmodule
