module alp_mesh_if_formal
  import alp_pkg::*, alp_cfg_pkg::*;
#(
  parameter  int unsigned TABLE_ENTRIES = 8,
  parameter  int unsigned SLICE_CAP = 4,
  // traffic: 0 all, 1 the request network and the slices only, 2 the local requests and
  // line writes only
  parameter  int unsigned SCOPE = 0,
  localparam int unsigned SEQ_W = 6,
  localparam int unsigned SLOT_IDX_W = $clog2(TABLE_ENTRIES)
) (
  input logic i_clk,
  // mesh fabric reset, and the cluster reset, which may come at any cycle
  input logic i_rst_n,
  input logic i_cluster_rst_n,

  input mem_size_t i_mem_size,
  input subst_t    i_slice_subst,

  // router local port
  input logic  [NUM_VCS-1:0] i_inj_credit,
  input logic                i_ej_valid,
  input flit_t               i_ej_flit,

  // cache switch
  input logic  i_meg_req_valid,
  input creq_t i_meg_req,
  input logic  i_meg_rsp_ready,
  input logic  i_min_req_ready,

  // home slices: which held request is answered, and the answer's own fields
  input logic                  i_answer,
  input logic [SLOT_IDX_W-1:0] i_answer_pick,
  input crsp_t                 i_answer_rsp,

  // block engine
  input logic  i_be_tx_valid,
  input flit_t i_be_tx_flit,
  input logic  i_be_rx_ready,
  input logic  i_be_rx_done_valid,
  input logic  i_be_rx_done_err,

  // watched return fields, watched local thread, watched remote thread and address
  input logic [PKT_RET_W-1:0]     i_watch_ret,
  input logic [TID_W-1:0]         i_watch_thread,
  input logic [CLUSTER_W-1:0]     i_watch_cluster,
  input logic [TID_W-1:0]         i_watch_remote,
  input logic [REMOTE_ADDR_W-1:0] i_watch_addr,

  // run of the cluster, changed only after a cluster reset or while there is none
  input logic                   i_run_valid,
  input logic [      RUN_W-1:0] i_run,
  input logic [(1<<RUN_W)-1:0] i_run_idle
);

  localparam int unsigned MESH_X = 1;
  localparam int unsigned MESH_Y = 1;
  localparam int unsigned OWN = MESH_Y * 4 + MESH_X;
  localparam int unsigned CREDIT_W = $clog2(MESH_VC_DEPTH + 1);
  localparam int unsigned HELD_W = $clog2(TABLE_ENTRIES + 1);
  localparam int unsigned LINE_LSB = OFFSET_W - LINE_W;

  logic               inj_valid;
  flit_t              inj_flit;
  logic [NUM_VCS-1:0] ej_credit;
  logic               meg_req_ready;
  logic               meg_rsp_valid;
  crsp_t              meg_rsp;
  logic               min_req_valid;
  creq_t              min_req;
  tgt_t               min_req_tgt;
  logic               min_rsp_valid;
  crsp_t              min_rsp;
  logic               min_rsp_ready;
  logic               be_tx_ready;
  logic               be_ack_valid;
  logic [TID_W-1:0]   be_ack_id;
  logic [GEN_W-1:0]   be_ack_gen;
  logic               be_ack_err;
  logic               be_rx_valid;
  flit_t              be_rx_flit;
  logic               err_drop;
  logic               sent_valid;
  logic [RUN_W-1:0]   sent_run;
  logic               answered_valid;
  logic [RUN_W-1:0]   answered_run;

  alp_mesh_if #(
    .MESH_X(MESH_X),
    .MESH_Y(MESH_Y),
    .TABLE_ENTRIES(TABLE_ENTRIES),
    .SLICE_CAP(SLICE_CAP)
  ) u_dut (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_cluster_rst_n(i_cluster_rst_n),
    .i_mem_size(i_mem_size),
    .i_slice_subst(i_slice_subst),
    .i_run_valid(i_run_valid),
    .i_run(i_run),
    .i_run_idle(i_run_idle),
    .o_sent_valid(sent_valid),
    .o_sent_run(sent_run),
    .o_answered_valid(answered_valid),
    .o_answered_run(answered_run),
    .o_inj_valid(inj_valid),
    .o_inj_flit(inj_flit),
    .i_inj_credit(i_inj_credit),
    .i_ej_valid(i_ej_valid),
    .i_ej_flit(i_ej_flit),
    .o_ej_credit(ej_credit),
    .i_meg_req_valid(i_meg_req_valid),
    .i_meg_req(i_meg_req),
    .o_meg_req_ready(meg_req_ready),
    .o_meg_rsp_valid(meg_rsp_valid),
    .o_meg_rsp(meg_rsp),
    .i_meg_rsp_ready(i_meg_rsp_ready),
    .o_min_req_valid(min_req_valid),
    .o_min_req(min_req),
    .o_min_req_tgt(min_req_tgt),
    .i_min_req_ready(i_min_req_ready),
    .i_min_rsp_valid(min_rsp_valid),
    .i_min_rsp(min_rsp),
    .o_min_rsp_ready(min_rsp_ready),
    .i_be_tx_valid(i_be_tx_valid),
    .i_be_tx_flit(i_be_tx_flit),
    .o_be_tx_ready(be_tx_ready),
    .o_be_ack_valid(be_ack_valid),
    .o_be_ack_id(be_ack_id),
    .o_be_ack_gen(be_ack_gen),
    .o_be_ack_err(be_ack_err),
    .o_be_rx_valid(be_rx_valid),
    .o_be_rx_flit(be_rx_flit),
    .i_be_rx_ready(i_be_rx_ready),
    .i_be_rx_done_valid(i_be_rx_done_valid),
    .i_be_rx_done_err(i_be_rx_done_err),
    .o_err_drop(err_drop)
  );

  // start in reset
  logic reset_seen_r = 1'b0;

  always_ff @(posedge i_clk) begin
    reset_seen_r <= reset_seen_r || !i_rst_n;
  end

  logic checking;
  logic in_reset;
  // the cluster state of the last cycle, as the run register saw it
  logic cluster_rst_n_r;
  logic run_valid_r;

  assign checking = reset_seen_r && i_rst_n;
  assign in_reset = !i_cluster_rst_n;

  always_ff @(posedge i_clk) begin
    cluster_rst_n_r <= i_cluster_rst_n;
    run_valid_r <= i_run_valid;
  end

  // watch choice held from reset
  logic [PKT_RET_W-1:0] watch_ret_r;
  logic [TID_W-1:0] watch_thread_r;
  logic [CLUSTER_W-1:0] watch_cluster_r;
  logic [TID_W-1:0] watch_remote_r;
  logic [REMOTE_ADDR_W-1:0] watch_addr_r;
  mem_size_t mem_size_r;
  subst_t subst_r;
  logic [RUN_W-1:0] run_r;

  always_ff @(posedge i_clk) begin
    watch_ret_r <= i_watch_ret;
    watch_thread_r <= i_watch_thread;
    watch_cluster_r <= i_watch_cluster;
    watch_remote_r <= i_watch_remote;
    watch_addr_r <= i_watch_addr;
    mem_size_r <= i_mem_size;
    subst_r <= i_slice_subst;
    run_r <= i_run;
  end

  // fields of the flits at both ports
  pkt_head_t ej_head;
  pkt_req_t ej_req;
  pkt_head_t inj_head;
  pkt_req_t inj_req;
  logic [PKT_RET_W-1:0] ej_ret;
  logic [PKT_RET_W-1:0] inj_ret;

  assign ej_req = i_ej_flit.data;
  assign ej_head = ej_req.head;
  assign inj_req = inj_flit.data;
  assign inj_head = inj_req.head;
  assign ej_ret = {ej_head.src, ej_head.id, ej_head.slot, ej_head.gen, ej_head.epoch, ej_head.run};
  assign inj_ret = {
    inj_head.src, inj_head.id, inj_head.slot, inj_head.gen, inj_head.epoch, inj_head.run
  };

  // router: ejection on credits, and injection buffers that return a credit per flit
  logic [NUM_VCS-1:0][CREDIT_W-1:0] ej_credits_r;
  logic [NUM_VCS-1:0][CREDIT_W-1:0] inj_fill_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int v = 0; v < NUM_VCS; v++) begin
        ej_credits_r[v] <= CREDIT_W'(MESH_VC_DEPTH);
        inj_fill_r[v] <= '0;
      end
    end else begin
      for (int v = 0; v < NUM_VCS; v++) begin
        ej_credits_r[v] <= ej_credits_r[v] + CREDIT_W'(ej_credit[v])
          - CREDIT_W'(i_ej_valid && (i_ej_flit.vc == VC_W'(v)));
        inj_fill_r[v] <= inj_fill_r[v] - CREDIT_W'(i_inj_credit[v])
          + CREDIT_W'(inj_valid && (inj_flit.vc == VC_W'(v)));
      end
    end
  end

  // home slices: every request taken is held in one place until it is answered
  logic [TABLE_ENTRIES-1:0] held_r;
  src_t [TABLE_ENTRIES-1:0] held_src_r;
  logic [TABLE_ENTRIES-1:0][SLOT_W+GEN_W+EPOCH_W-1:0] held_tag_r;
  tgt_t [TABLE_ENTRIES-1:0] held_tgt_r;
  logic [SLOT_IDX_W-1:0] held_free;
  logic min_take;
  logic held_full;
  logic [HELD_W-1:0] at_slice[MAX_SLICES];

  assign min_take = min_req_valid && i_min_req_ready;
  assign held_full = (held_r == '1);

  always_comb begin
    held_free = '0;
    for (int e = TABLE_ENTRIES - 1; e >= 0; e--) begin
      if (!held_r[e]) begin
        held_free = SLOT_IDX_W'(e);
      end
    end
    for (int s = 0; s < MAX_SLICES; s++) begin
      at_slice[s] = '0;
      for (int e = 0; e < TABLE_ENTRIES; e++) begin
        at_slice[s] = at_slice[s] + HELD_W'(held_r[e] && (held_tgt_r[e] == TGT_W'(s)));
      end
    end
  end

  assign min_rsp_valid = i_answer && held_r[i_answer_pick];

  always_comb begin
    min_rsp = i_answer_rsp;
    min_rsp.dst = held_src_r[i_answer_pick];
    {min_rsp.slot, min_rsp.gen, min_rsp.epoch} = held_tag_r[i_answer_pick];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || in_reset) begin
      held_r <= '0;
    end else begin
      if (min_rsp_valid && min_rsp_ready) begin
        held_r[i_answer_pick] <= 1'b0;
      end
      if (min_take && !held_full) begin
        held_r[held_free] <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (min_take && !held_full) begin
      held_src_r[held_free] <= min_req.src;
      held_tag_r[held_free] <= {min_req.slot, min_req.gen, min_req.epoch};
      held_tgt_r[held_free] <= min_req_tgt;
    end
  end

  // block engine: line writes framed as a head and four data flits, and one done per head
  logic [2:0] tx_left_r;
  logic tx_wait_r;
  flit_t tx_flit_r;
  pkt_head_t tx_head;
  logic meg_wait_r;
  creq_t meg_req_r;
  logic [2:0] heads_r;

  assign tx_head = i_be_tx_flit.data[FLIT_W-1-:PKT_HEAD_W];

  // the switch and the engine are reset with the cluster
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || in_reset) begin
      tx_left_r <= '0;
      tx_wait_r <= 1'b0;
      meg_wait_r <= 1'b0;
      heads_r <= '0;
    end else begin
      if (be_tx_ready) begin
        tx_left_r <= i_be_tx_flit.tail ? 3'd0 : (i_be_tx_flit.head ? 3'(LINE_DATA_FLITS) : tx_left_r - 1'b1);
      end
      tx_wait_r <= i_be_tx_valid && !be_tx_ready;
      meg_wait_r <= i_meg_req_valid && !meg_req_ready;
      heads_r <= heads_r + 3'(be_rx_valid && i_be_rx_ready && be_rx_flit.head) - 3'(i_be_rx_done_valid);
    end
  end

  always_ff @(posedge i_clk) begin
    tx_flit_r <= i_be_tx_flit;
    meg_req_r <= i_meg_req;
  end

  // watched request network packet, at most one after each reset
  logic watch_in;
  logic watch_sent_r;
  logic watch_answer;
  logic [1:0] answers_r;
  logic inj_answer;

  assign watch_in = i_ej_valid && !i_ej_flit.vc[1] && i_ej_flit.head && (ej_ret == watch_ret_r)
    && (ej_head.ret_par == pkt_ret_parity(ej_head));
  assign inj_answer = inj_valid && inj_flit.head
    && ((inj_head.kind == PKT_RSP) || (inj_head.kind == PKT_LINE_ACK));
  assign watch_answer = inj_answer && (inj_ret == watch_ret_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      watch_sent_r <= 1'b0;
      answers_r <= '0;
    end else begin
      watch_sent_r <= watch_sent_r || watch_in;
      answers_r <= answers_r + 2'(watch_answer);
    end
  end

  // watched local thread, its requests numbered in the low store data bits
  logic egress_in;
  logic egress_out;
  logic [SEQ_W-1:0] egress_in_r;
  logic [SEQ_W-1:0] egress_out_r;

  // a request refused for want of a run is answered at once and not numbered
  assign egress_in = i_meg_req_valid && meg_req_ready && i_run_valid
    && (i_meg_req.src.id == watch_thread_r);
  assign egress_out = inj_valid && inj_flit.head && (inj_head.kind == PKT_REQ)
    && (inj_head.id == watch_thread_r);

  // a cluster reset discards the requests not yet sent, and the thread numbers from zero again
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || in_reset) begin
      egress_in_r <= '0;
      egress_out_r <= '0;
    end else begin
      egress_in_r <= egress_in_r + SEQ_W'(egress_in);
      egress_out_r <= egress_out_r + SEQ_W'(egress_out);
    end
  end

  // watched remote thread to the watched address, its requests numbered the same way
  logic remote_in;
  logic remote_out;
  logic [SEQ_W-1:0] remote_in_r;
  logic [SEQ_W-1:0] remote_last_r;
  logic remote_seen_r;
  logic [SEQ_W-1:0] remote_step;

  assign remote_in = i_ej_valid && !i_ej_flit.vc[1] && i_ej_flit.head
    && (ej_head.src == watch_cluster_r) && (ej_head.id == watch_remote_r);
  assign remote_out = min_take && min_req.src.mesh && (min_req.src.cluster == watch_cluster_r)
    && (min_req.src.id == watch_remote_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      remote_in_r <= '0;
      remote_seen_r <= 1'b0;
    end else begin
      remote_in_r <= remote_in_r + SEQ_W'(remote_in);
      if (remote_out) begin
        remote_seen_r <= 1'b1;
        remote_last_r <= min_req.wdata[SEQ_W-1:0];
      end
    end
  end

  // environment rules, sampled at the clock edge so that the simulation driver can change
  // the inputs away from it
  logic inputs_ok;

  always_comb begin
    if (!reset_seen_r) begin
      assume (!i_rst_n);
    end
    inputs_ok = 1'b1;
    if (reset_seen_r) begin
      inputs_ok = (i_watch_ret == watch_ret_r) && (i_watch_thread == watch_thread_r)
        && (i_watch_cluster == watch_cluster_r) && (i_watch_remote == watch_remote_r)
        && (i_watch_addr == watch_addr_r) && (i_mem_size == mem_size_r)
        && (i_slice_subst == subst_r);
    end
    if (reset_seen_r && i_rst_n && cluster_rst_n_r && run_valid_r) begin
      inputs_ok = inputs_ok && (i_run == run_r) && i_run_valid;
    end
    if (reset_seen_r && i_rst_n) begin
      // router
      if (i_ej_valid) begin
        inputs_ok = inputs_ok && (ej_credits_r[i_ej_flit.vc] != '0);
      end
      for (int v = 0; v < NUM_VCS; v++) begin
        inputs_ok = inputs_ok && (!i_inj_credit[v] || (inj_fill_r[v] != '0));
      end
      // requests of the switch are held until taken and name a remote address
      inputs_ok = inputs_ok && (!i_meg_req_valid || (i_meg_req.space == SPACE_REMOTE))
        && (!meg_wait_r || (i_meg_req_valid && (i_meg_req == meg_req_r)));
      // home slices answer with mesh destinations only, which their held requests carry
      inputs_ok = inputs_ok && (!i_answer || held_r[i_answer_pick]);
      for (int s = 0; s < MAX_SLICES; s++) begin
        inputs_ok = inputs_ok && (int'(i_slice_subst[s]) < NUM_SLICES);
      end
      // block engine
      inputs_ok = inputs_ok && (!tx_wait_r || (i_be_tx_valid && (i_be_tx_flit == tx_flit_r)));
      if (i_be_tx_valid) begin
        inputs_ok = inputs_ok && (i_be_tx_flit.head == (tx_left_r == '0))
          && (i_be_tx_flit.tail == (tx_left_r == 3'd1))
          && (!i_be_tx_flit.head || (tx_head.kind == PKT_LINE));
      end
      inputs_ok = inputs_ok && (!i_be_rx_done_valid || (heads_r != '0));
      // payload bits that no property reads are zero, and a body flit is all zeros or all
      // ones, which an error tail needs
      if (i_ej_valid && i_ej_flit.head && !i_ej_flit.vc[1]) begin
        inputs_ok = inputs_ok && (ej_req.wdata[XLEN-1:SEQ_W] == '0)
          && (ej_req.amo == AMO_SWAP) && (ej_req.size == SIZE_D) && !ej_req.wpoison
          && (ej_req.addr[OFFSET_W-2:LINE_LSB+3] == '0) && (ej_req.addr[LINE_LSB-1:0] == '0);
      end
      if (i_ej_valid && !i_ej_flit.head) begin
        inputs_ok = inputs_ok && ((i_ej_flit.data == '0) || (i_ej_flit.data == '1));
      end
      if (i_be_tx_valid && !i_be_tx_flit.head) begin
        inputs_ok = inputs_ok && (i_be_tx_flit.data == '0);
      end
      inputs_ok = inputs_ok && (i_meg_req.wdata[XLEN-1:SEQ_W] == '0) && (i_answer_rsp.data == '0);
      if (SCOPE == 1) begin
        inputs_ok = inputs_ok && !i_meg_req_valid && !i_be_tx_valid
          && (!i_ej_valid || (!i_ej_flit.vc[1] && i_ej_flit.tail && (ej_head.kind != PKT_LINE)));
      end
      if (SCOPE == 2) begin
        inputs_ok = inputs_ok && !i_ej_valid;
      end
      // one watched packet, and the watched threads number their requests
      inputs_ok = inputs_ok && !(watch_in && watch_sent_r);
      if (egress_in) begin
        inputs_ok = inputs_ok && (i_meg_req.wdata[SEQ_W-1:0] == egress_in_r);
      end
      if (remote_in) begin
        inputs_ok = inputs_ok && (ej_req.addr == watch_addr_r)
          && (ej_req.wdata[SEQ_W-1:0] == remote_in_r) && (i_ej_flit.vc[0] == watch_remote_r[0]);
      end
    end
  end

  m_inputs :
  assume property (@(posedge i_clk) inputs_ok);

  // checks
  logic vc_ok;
  logic slices_ok;
  logic egress_ok;
  logic remote_ok;
  logic run_ok;
  logic quiet_ok;

  always_comb begin
    vc_ok = 1'b1;
    if (inj_valid && inj_flit.head) begin
      case (inj_head.kind)
        PKT_REQ: vc_ok = (inj_flit.vc == {1'b0, inj_head.id[0]});
        PKT_RSP: vc_ok = (inj_flit.vc == {1'b1, inj_head.id[0]});
        PKT_LINE: vc_ok = (inj_flit.vc == VC_REQ0);
        PKT_LINE_ACK: vc_ok = (inj_flit.vc == VC_RSP0);
        default: vc_ok = 1'b0;
      endcase
    end else if (inj_valid) begin
      vc_ok = (inj_flit.vc == VC_REQ0);
    end
    slices_ok = !(min_take && held_full);
    for (int s = 0; s < MAX_SLICES; s++) begin
      slices_ok = slices_ok && (at_slice[s] <= HELD_W'(SLICE_CAP));
    end
    egress_ok = !egress_out || (inj_req.wdata[SEQ_W-1:0] == egress_out_r);
    // a later request is ahead by less than half the number space
    remote_step = min_req.wdata[SEQ_W-1:0] - remote_last_r;
    remote_ok = !remote_out || !remote_seen_r || ((remote_step != '0) && !remote_step[SEQ_W-1]);
    run_ok = !(inj_valid && inj_flit.head && ((inj_head.kind == PKT_REQ) || (inj_head.kind == PKT_LINE)))
      || ((inj_head.run == run_r) && run_valid_r && cluster_rst_n_r);
    quiet_ok = i_cluster_rst_n || !(meg_req_ready || min_req_valid || min_rsp_ready || be_rx_valid
      || be_tx_ready || meg_rsp_valid || be_ack_valid);
  end

  // Every packet on the request network with good return parity is answered at most once,
  // and nothing else carries its return fields.
  a_answer_once :
  assert property (@(posedge i_clk) !checking || (answers_r + 2'(watch_answer) <= 2'(watch_sent_r)));

  // the slices hold at most TABLE_ENTRIES requests, and one slice at most SLICE_CAP
  a_table :
  assert property (@(posedge i_clk) !checking || slices_ok);

  // every slice answer out of reset finds room
  a_answer_room :
  assert property (@(posedge i_clk) !checking || in_reset || !min_rsp_valid || min_rsp_ready);

  // every packet leaves on the VC of its kind and thread, and line data only on VC 0
  a_vc :
  assert property (@(posedge i_clk) !checking || vc_ok);

  // a thread's requests leave in order, none lost or doubled, and a remote thread's
  // requests to one address reach the slice in order, none doubled
  a_egress_order :
  assert property (@(posedge i_clk) !checking || egress_ok);
  a_egress_phantom :
  assert property (@(posedge i_clk) !checking || !egress_out || (egress_out_r != egress_in_r));
  a_remote_order :
  assert property (@(posedge i_clk) !checking || remote_ok);

  // every request and line write of this cluster is sent with a run, out of reset, and
  // carries that run
  a_run :
  assert property (@(posedge i_clk) !checking || run_ok);

  // nothing is offered to or taken from the cluster while it is in reset
  a_reset_quiet :
  assert property (@(posedge i_clk) !checking || quiet_ok);

endmodule
