module alp_slice
  import alp_pkg::*;
  import alp_slice_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,

  input slice_id_t i_slice_id,

  input  logic  i_req_valid,
  input  creq_t i_req,
  output logic  o_req_ready,
  input  logic  i_req_kill,

  output logic  o_rsp_valid,
  output crsp_t o_rsp,
  input  logic  i_rsp_ready,

  output logic  o_mreq_valid,
  output mreq_t o_mreq,
  input  logic  i_mreq_ready,
  input  logic  i_mrsp_valid,
  input  mrsp_t i_mrsp,

  output logic o_err_corrected,
  output logic o_err_uncorrected,
  output logic o_err_tag,
  output logic o_err_stale
);

  localparam int unsigned CNT_W = 4;
  localparam int unsigned ERR_PEND_W = 4;

  // reset and pipeline state
  logic running_r;

  // request accepted beside a late write in S1 that may not enter S0 then
  logic req_hold_valid_r;
  creq_t req_hold_r;

  logic s1_valid_r;
  op_t s1_op_r;
  beat_t s1_fill_r;
  logic s1_hold_kill_r;

  logic s2_valid_r;
  op_t s2_op_r;
  logic [SLICE_WAYS-1:0] s2_hit_r;
  logic [SLICE_WAYS-1:0] s2_terr_r;
  logic [SLICE_WAYS-1:0] s2_lost_r;
  logic [WAY_W-1:0] s2_sel_r;
  logic s2_late_row_r;
  beat_t s2_row_r;
  logic [CHK_W-1:0] s2_syn_r;
  logic [CTAG_W-1:0] s2_evtag_r;
  beat_t s2_fill_r;
  logic [BEAT_WORDS-1:0][CHK_W-1:0] s2_fill_syn_r;

  logic s3_valid_r;
  logic s3_amo_valid_r;
  logic [WAY_W-1:0] s3_way_r;
  logic [ROW_AW-1:0] s3_row_r;
  beat_t s3_data_r;
  logic [1:0] s3_word_r;
  logic [BEAT_WORDS-1:0] s3_poison_r;
  logic [63:0] s3_new_r;

  // writes of the last two edges, for reads that missed them
  logic [1:0] h_valid_r;
  wr_t [1:0] h_r;

  // invalidations of the last edge, for the lookup behind
  logic [SLICE_WAYS-1:0] xr_inval_r;
  logic [SET_W-1:0] xr_set_r;

  // replay queue: a retry is due, retries in flight, generation of the current pass
  logic rq_kick_r;
  logic [RQ_W:0] rq_inflight_r;
  logic [REPLAY_GEN_W-1:0] rq_gen_r;

  // evict queue and the second half of an issued evict
  evict_t [EVQ_DEPTH-1:0] evq_r;
  logic evq_head_r;
  logic [1:0] evq_count_r;
  logic evict_second_r;
  evict_t evict_cur_r;
  logic evict_ok_r;

  logic [CNT_W:0] fill_credit_r;
  logic [WAY_W-1:0] victim_rr_r;
  logic rsp_released;
  logic err_corrected_r;
  logic err_uncorrected_r;
  logic err_tag_r;
  logic [ERR_PEND_W-1:0] err_corrected_pend_r;
  logic [ERR_PEND_W-1:0] err_uncorrected_pend_r;
  logic [ERR_PEND_W:0] err_corrected_sum;
  logic [ERR_PEND_W:0] err_uncorrected_sum;

  // submodule connections
  beat_t [SLICE_WAYS-1:0] ram_row;
  logic [SLICE_WAYS-1:0][CHK_W-1:0] ram_syn;
  logic ram_rd;
  logic [ROW_AW-1:0] ram_rd_row;
  logic [1:0] ram_rd_word;
  logic [SLICE_WAYS-1:0] ram_wr;
  logic [ROW_AW-1:0] ram_wr_row;
  beat_t ram_wr_data;

  line_t mshr_line;
  logic mshr_match;
  logic [MSHR_W-1:0] mshr_match_idx;
  logic mshr_match_full;
  logic mshr_match_drained;
  logic mshr_wait;
  logic mshr_free;
  logic [SLICE_WAYS-1:0] mshr_bound;
  logic [SLICE_WAYS-1:0] mshr_ways_busy;
  logic mshr_alloc;
  logic [WAY_W-1:0] mshr_alloc_way;
  logic mshr_alloc_evict;
  logic [MSHR_W-1:0] mshr_alloc_idx;
  logic mshr_push;
  logic mshr_rd_valid;
  row_t mshr_rd_row;
  logic mshr_rd_first;
  logic [MSHR_W-1:0] mshr_rd_idx;
  logic mshr_rd_ready;
  logic mshr_beat;
  logic mshr_beat_half;
  logic [WAY_W-1:0] mshr_beat_way;
  line_t mshr_beat_line;
  logic mshr_replay_valid;
  logic [MSHR_W-1:0] mshr_replay_idx;
  creq_t mshr_replay_req;
  logic mshr_head_valid;
  creq_t mshr_head_req;
  logic mshr_pop;
  logic [MSHR_W-1:0] mshr_pop_idx;
  logic mshr_refetch;
  logic mshr_retry;
  logic mshr_kick;
  logic [REPLAY_GEN_W-1:0] mshr_replay_gen;
  logic [REPLAY_GEN_W-1:0] mshr_check_gen;
  logic s2_replay_stale;
  logic s2_rq_stale;
  logic s2_stale;
  logic s2_live;
  logic mshr_released;
  logic mshr_popped;

  logic vb_reserve;
  logic vb_free_valid;
  logic [VB_W-1:0] vb_free_idx;
  logic [VB_W-1:0] vb_cap_idx;
  line_t vb_cap_line;
  logic [VB_ENTRIES-1:0] vb_busy;
  logic [VB_ENTRIES-1:0] vb_held;
  logic [VB_ENTRIES-1:0] vb_unsent;
  line_t [VB_ENTRIES-1:0] vb_line;
  logic [VB_ENTRIES-1:0] vb_freed;
  logic [VB_ENTRIES-1:0] vb_reserved;

  logic walk_cmd;
  logic walk_busy;
  logic [2:0] alloc_k;
  logic [2:0] scratch_k;
  logic [SET_W-1:0] walk_set;
  logic walk_evict;
  logic [WAY_W-1:0] walk_evict_way;
  logic walk_evict_grant;
  logic walk_op;
  logic walk_op_half;
  logic walk_op_zero;
  logic [SLICE_WAYS-1:0] walk_op_ways;
  logic walk_op_grant;
  logic walk_aborted;
  logic walk_rsp_valid;
  crsp_t walk_rsp;
  logic walk_rsp_taken;
  logic [SLICE_WAYS-1:0] walk_valid;
  logic [SLICE_WAYS-1:0] walk_dirty;

  logic resv_ok;

  logic fillq_push;
  logic fillq_valid;
  logic fillq_pop;
  logic [BEAT_W+MSHR_W+1+WAY_W+LINE_W-1:0] fillq_in;
  logic [BEAT_W+MSHR_W+1+WAY_W+LINE_W-1:0] fillq_out;
  beat_t fillq_data;
  logic [MSHR_W-1:0] fillq_mshr;
  logic fillq_half;
  logic [WAY_W-1:0] fillq_way;
  line_t fillq_line;


  // -------- S0 --------

  logic late_s1;
  logic req_fire;
  logic req_passes;
  logic req_park;
  logic s0_hold;
  logic [2:0] in_flight;
  logic [2:0] ext_in_flight;
  logic rq_room;
  logic rsp_room;
  logic replay_go;
  logic rq_go;
  logic rq_valid;
  logic [RQ_W-1:0] rq_head_idx;
  creq_t rq_next;
  logic rq_next_missed;
  logic [RQ_W-1:0] rq_next_idx;
  logic [RQ_W:0] rq_count;
  logic rq_head_due;
  logic evq_go;
  logic s0_valid;
  op_t s0_op;
  logic s0_fill;
  logic s0_replay;
  logic s0_rq;
  logic s0_evict_first;

  assign late_s1 = s1_valid_r && is_request(s1_op_r.kind) &&
                   ((s1_op_r.req.op == MOP_AMO) || s1_op_r.late);
  assign in_flight = 3'(req_hold_valid_r) + 3'(s1_valid_r) + 3'(s2_valid_r);
  assign ext_in_flight = 3'(req_hold_valid_r) + 3'(s1_valid_r && (s1_op_r.kind == OP_REQ)) +
                         3'(s2_valid_r && (s2_op_r.kind == OP_REQ));
  assign rq_room = (32'(rq_count) + 32'(ext_in_flight) + 1) <= RQ_DEPTH;

  assign evq_go = (evq_count_r != '0);
  assign replay_go = mshr_replay_valid && rsp_room;
  // The head is retried after a kick. While its retry is in flight, the entries behind it
  // follow one a cycle without a kick, so that a pass empties the queue unless one fails.
  assign rq_head_due = rq_valid && rq_kick_r && (rq_inflight_r == '0);
  assign rq_go = (rq_head_due || ((rq_inflight_r != '0) && (rq_inflight_r != rq_count))) &&
                 rsp_room;

  assign o_req_ready = i_rst_n && running_r && !req_hold_valid_r && !evict_second_r &&
                       !fillq_valid && !evq_go && !walk_op && !replay_go && !rq_go && rq_room &&
                       rsp_room;
  assign req_fire = i_req_valid && o_req_ready;

  // An AMO, and a request that follows a late write at once, writes at the end of its S3,
  // while the op behind it is in S2 and takes the new words from S3. Only a load, LR, AMO,
  // store or SC may follow it at once, and it writes late as well, which for a load or LR is
  // the write-back of a bad word. Any other request waits one cycle in the hold register.
  assign req_passes = (i_req.op == MOP_LOAD) || (i_req.op == MOP_LR) || (i_req.op == MOP_AMO) ||
                      (i_req.op == MOP_STORE) || (i_req.op == MOP_SC);
  assign req_park = req_fire && late_s1 && !req_passes;

  assign fillq_data = fillq_out[BEAT_W+MSHR_W+1+WAY_W+LINE_W-1-:BEAT_W];
  assign fillq_mshr = fillq_out[MSHR_W+1+WAY_W+LINE_W-1-:MSHR_W];
  assign fillq_half = fillq_out[WAY_W+LINE_W];
  assign fillq_way = fillq_out[LINE_W+:WAY_W];
  assign fillq_line = fillq_out[LINE_W-1:0];

  always_comb begin
    s0_valid = 1'b0;
    s0_op = '0;
    s0_fill = 1'b0;
    s0_replay = 1'b0;
    s0_rq = 1'b0;
    s0_evict_first = 1'b0;
    s0_hold = 1'b0;
    walk_op_grant = 1'b0;
    if (req_hold_valid_r) begin
      s0_valid = 1'b1;
      s0_hold = 1'b1;
      s0_op = op_from_req(req_hold_r, OP_REQ, '0);
    end else if (late_s1) begin
      s0_valid = req_fire && req_passes;
      s0_op = op_from_req(i_req, OP_REQ, '0);
      s0_op.late = 1'b1;
    end else if (evict_second_r) begin
      s0_valid = 1'b1;
      s0_op.kind = OP_EVICT;
      s0_op.set = evict_cur_r.set;
      s0_op.half = 1'b1;
      s0_op.way = evict_cur_r.way;
      s0_op.vb = evict_cur_r.vb;
      s0_op.keep = evict_cur_r.keep;
      s0_op.link_mshr = evict_cur_r.link_mshr;
      s0_op.mshr = evict_cur_r.mshr;
      s0_op.link_walker = evict_cur_r.link_walker;
    end else if (fillq_valid && rsp_room) begin
      // a fill may answer the load at the head of its queue
      s0_valid = 1'b1;
      s0_fill = 1'b1;
      s0_op.kind = OP_FILL;
      s0_op.mshr = fillq_mshr;
      s0_op.set = fillq_line[SET_W-1:0];
      s0_op.half = fillq_half;
      s0_op.way = fillq_way;
      s0_op.req.addr = 32'({fillq_line, 6'd0});
    end else if (evq_go) begin
      s0_valid = 1'b1;
      s0_evict_first = 1'b1;
      s0_op.kind = OP_EVICT;
      s0_op.set = evq_r[evq_head_r].set;
      s0_op.half = 1'b0;
      s0_op.way = evq_r[evq_head_r].way;
      s0_op.vb = evq_r[evq_head_r].vb;
      s0_op.keep = evq_r[evq_head_r].keep;
      s0_op.link_mshr = evq_r[evq_head_r].link_mshr;
      s0_op.mshr = evq_r[evq_head_r].mshr;
      s0_op.link_walker = evq_r[evq_head_r].link_walker;
    end else if (walk_op) begin
      s0_valid = 1'b1;
      walk_op_grant = 1'b1;
      s0_op.kind = OP_WALK;
      s0_op.set = walk_set;
      s0_op.half = walk_op_half;
      s0_op.ways = walk_op_ways;
      s0_op.zero = walk_op_zero;
    end else if (replay_go) begin
      s0_valid = 1'b1;
      s0_replay = 1'b1;
      s0_op = op_from_req(mshr_replay_req, OP_REPLAY, mshr_replay_idx);
      s0_op.gen = mshr_replay_gen;
    end else if (rq_go) begin
      s0_valid = 1'b1;
      s0_rq = 1'b1;
      // the queue slot rides in the MSHR field, for the assertion that S2 retries the head
      s0_op = op_from_req(rq_next, OP_RQ, MSHR_W'(rq_next_idx));
      s0_op.missed = rq_next_missed;
      s0_op.gen = rq_gen_r;
    end else if (req_fire) begin
      s0_valid = 1'b1;
      s0_op = op_from_req(i_req, OP_REQ, '0);
    end
  end

  assign fillq_pop = s0_fill;
  // a parked request is read as well, which keeps the op decode off the read enable
  assign ram_rd = s0_valid || req_park;
  assign ram_rd_row = {s0_op.set, s0_op.half};
  assign ram_rd_word = s0_op.word;

  // -------- S1 --------

  logic [SLICE_WAYS-1:0] s1_hit;
  logic [SLICE_WAYS-1:0] s1_terr;
  logic [SLICE_WAYS-1:0] s1_lost;
  logic [SLICE_WAYS-1:0][CTAG_W-1:0] s1_good;
  logic s1_mem_req;
  logic [WAY_W-1:0] s1_sel;
  logic [BEAT_WORDS-1:0][CHK_W-1:0] s1_fill_syn;
  logic s1_kill;

  assign s1_mem_req = is_request(s1_op_r.kind) && (s1_op_r.req.space == SPACE_MEM);

  always_comb begin
    if (s1_mem_req) begin
      s1_sel = way_index(first_one(s1_hit));
    end else if (is_request(s1_op_r.kind)) begin
      s1_sel = s1_op_r.req.addr[14:12];
    end else begin
      s1_sel = s1_op_r.way;
    end
  end

  for (genvar p = 0; p < BEAT_WORDS; p++) begin : g_fill_syn
    alp_secded_syn u_syn (
      .i_cw(s1_fill_r[p*CW_W+:CW_W]),
      .o_syndrome(s1_fill_syn[p])
    );
  end

  // the kill of a parked request comes while it is in S0
  assign s1_kill = (s1_op_r.kind == OP_REQ) && (i_req_kill || s1_hold_kill_r);

  // -------- S2 --------

  logic s2_req;
  logic s2_mem;
  creq_t s2_q;
  line_t s2_line;
  logic [KEY_W-1:0] s2_key;
  logic [ROW_AW-1:0] s2_row_addr;
  logic [SLICE_WAYS-1:0] s2_valid_now;
  logic [SLICE_WAYS-1:0] s2_dirty_now;
  logic [SLICE_WAYS-1:0] s2_hit;
  logic [SLICE_WAYS-1:0] s2_terr;
  logic [SLICE_WAYS-1:0] s2_lost_dirty;
  logic [SLICE_WAYS-1:0] s2_fix_dirty;
  logic s2_hit_any;
  logic s2_lookup_miss;
  logic [WAY_W-1:0] s2_way;
  beat_t s2_row;
  logic [63:0] s2_word;
  logic s2_corrected;
  logic s2_unc;
  logic s2_poison;
  logic s2_new_bad;
  logic s2_late_write;
  logic s2_late_fwd;
  cw_t s3_cw;
  logic [63:0] amo_new;
  cw_t amo_cw;
  logic [BEAT_WORDS-1:0][63:0] fill_word;
  logic [BEAT_WORDS-1:0] fill_corrected;
  logic [BEAT_WORDS-1:0] fill_unc;
  logic [BEAT_WORDS-1:0] fill_poison;
  beat_t fill_row;
  logic [63:0] load_data;
  logic store_poison;
  cw_t store_cw;
  cw_t scrub_cw;
  logic rq_match;
  logic [VB_ENTRIES-1:0] vb_match;
  logic [SLICE_WAYS-1:0] alloc_ways;
  logic [SLICE_WAYS-1:0] victim;
  logic [WAY_W-1:0] victim_way;
  logic victim_found;
  logic victim_dirty;
  logic evq_room;
  logic [SLICE_WAYS-1:0] evict_pending;
  logic ackw_free;
  logic [11:0] reg_addr;

  assign s2_q = s2_op_r.req;
  assign s2_req = s2_valid_r && is_request(s2_op_r.kind);
  assign s2_mem = s2_req && (s2_q.space == SPACE_MEM);
  assign s2_line = s2_q.addr[OFFSET_W-1:6];
  assign s2_key = req_key(s2_q.space, s2_q.addr[OFFSET_W-1:6]);
  assign s2_row_addr = {s2_op_r.set, s2_op_r.half};

  // replays and retries issued behind a failed one of their MSHR or of the replay queue
  assign s2_replay_stale = (s2_op_r.kind == OP_REPLAY) && (s2_op_r.gen != mshr_check_gen);
  assign s2_rq_stale = (s2_op_r.kind == OP_RQ) && (s2_op_r.gen != rq_gen_r);
  assign s2_stale = s2_replay_stale || s2_rq_stale;
  assign s2_live = s2_valid_r && !s2_stale;

  // the op ahead may have invalidated a way since the S1 compare
  always_comb begin
    logic [SLICE_WAYS-1:0] gone;
    gone = (xr_set_r == s2_op_r.set) ? xr_inval_r : '0;
    s2_hit = s2_hit_r & ~gone;
    s2_terr = s2_terr_r & ~gone & s2_valid_now;
  end

  assign s2_lost_dirty = s2_terr & s2_lost_r & s2_dirty_now;
  assign s2_fix_dirty = s2_terr & ~s2_lost_r & s2_dirty_now;
  assign s2_hit_any = (s2_hit != '0);

  // An MSHR whose queue has replayed completely is released at the end of this cycle. A
  // request that hits its line then is performed at once, or a stream of requests of the line
  // keeps the MSHR alive. One that misses still queues, because its tag compare may have
  // preceded the fill.
  assign mshr_wait = mshr_match && !(mshr_match_drained && s2_hit_any);

  // a request that finds its line absent or still owned by an MSHR is answered as missed
  assign s2_lookup_miss = s2_mem && (!s2_hit_any || mshr_wait);

  always_comb begin
    if (s2_mem) begin
      s2_way = way_index(s2_hit);
    end else begin
      s2_way = s2_sel_r;
    end
  end

  // the op in S1 is in the way and row of this op, whose late write it meets in its own S2
  logic s1_late_row;

  assign s1_late_row = (s1_sel == s2_way) && (s1_op_r.set == s2_op_r.set) &&
                       (s1_op_r.half == s2_op_r.half);

  assign s2_late_fwd = s3_valid_r && s2_late_row_r;

  alp_slice_word u_word (
    .i_row(s2_row_r),
    .i_syndrome(s2_syn_r),
    .i_way(s2_way),
    .i_row_addr(s2_row_addr),
    .i_word(s2_op_r.word),
    .i_hist_valid(h_valid_r),
    .i_hist(h_r),
    .i_late_valid(s2_late_fwd),
    .i_late_word(s3_word_r),
    .i_late_cw(s3_cw),
    .i_late_poison(s3_poison_r[s3_word_r]),
    .i_size(s2_q.size),
    .i_offset(s2_q.addr[2:0]),
    .i_wdata(s2_q.wdata),
    .i_wpoison(s2_q.wpoison),
    .o_row(s2_row),
    .o_word(s2_word),
    .o_corrected(s2_corrected),
    .o_unc(s2_unc),
    .o_poison(s2_poison),
    .o_load(load_data),
    .o_store_cw(store_cw),
    .o_store_poison(store_poison),
    .o_scrub_cw(scrub_cw)
  );

  assign s2_new_bad = s2_unc && !s2_poison;

  alp_slice_fill u_fill (
    .i_row(s2_fill_r),
    .i_syndrome(s2_fill_syn_r),
    .o_row(fill_row),
    .o_word(fill_word),
    .o_corrected(fill_corrected),
    .o_unc(fill_unc),
    .o_poison(fill_poison)
  );

  // queues and tables seen by this op
  always_comb begin
    for (int v = 0; v < VB_ENTRIES; v++) begin
      vb_match[v] = vb_held[v] && (vb_line[v] == s2_line);
    end
  end

  assign mshr_line = s2_line;

  // victim among cache ways with no fill pending: an invalid way first, then round robin
  always_comb begin
    logic [SLICE_WAYS-1:0] free_ways;
    logic [WAY_W-1:0] w;
    w = '0;
    for (int i = 0; i < SLICE_WAYS; i++) begin
      alloc_ways[i] = (i < (SLICE_WAYS - int'(alloc_k))) && !mshr_bound[i];
    end
    free_ways = alloc_ways & ~s2_valid_now;
    victim = first_one(free_ways);
    if (free_ways == '0) begin
      for (int i = SLICE_WAYS - 1; i >= 0; i--) begin
        w = victim_rr_r + WAY_W'(i);
        if (alloc_ways[w]) begin
          victim = '0;
          victim[w] = 1'b1;
        end
      end
    end
    victim_found = (alloc_ways != '0);
    victim_way   = way_index(victim);
    victim_dirty = s2_valid_now[victim_way] && s2_dirty_now[victim_way];
  end

  // evictions queued or just issued for ways of the S2 set
  always_comb begin
    evict_pending = '0;
    for (int e = 0; e < EVQ_DEPTH; e++) begin
      if ((e < int'(evq_count_r)) && (evq_r[evq_head_r+1'(e)].set == s2_op_r.set)) begin
        evict_pending[evq_r[evq_head_r+1'(e)].way] = 1'b1;
      end
    end
    if (s1_valid_r && (s1_op_r.kind == OP_EVICT) && !s1_op_r.half &&
        (s1_op_r.set == s2_op_r.set)) begin
      evict_pending[s1_op_r.way] = 1'b1;
    end
  end

  assign evq_room = (evq_count_r != 2'(EVQ_DEPTH)) && vb_free_valid;
  assign reg_addr = s2_q.addr[11:0];

  // -------- S2 decision --------

  act_t act;

  alp_slice_decide u_decide (
    .i_valid(s2_live),
    .i_op(s2_op_r),
    .i_valid_ways(s2_valid_now),
    .i_dirty_ways(s2_dirty_now),
    .i_terr(s2_terr),
    .i_fix_dirty(s2_fix_dirty),
    .i_lost_dirty(s2_lost_dirty),
    .i_hit_any(s2_hit_any),
    .i_way(s2_way),
    .i_row(s2_row),
    .i_data(s2_word),
    .i_corrected(s2_corrected),
    .i_unc(s2_unc),
    .i_new_bad(s2_new_bad),
    .i_load(load_data),
    .i_store_cw(store_cw),
    .i_store_poison(store_poison),
    .i_scrub_cw(scrub_cw),
    .i_fill_row(fill_row),
    .i_fill_word(fill_word),
    .i_fill_corrected(fill_corrected),
    .i_fill_unc(fill_unc),
    .i_fill_poison(fill_poison),
    .i_head_valid(mshr_head_valid),
    .i_head(mshr_head_req),
    .i_rq_match(rq_match),
    .i_mshr_match(mshr_wait),
    .i_mshr_full(mshr_match_full),
    .i_mshr_free(mshr_free),
    .i_mshr_alloc_idx(mshr_alloc_idx),
    .i_vb_match(vb_match),
    .i_vb_reserved(vb_reserved),
    .i_vb_free_idx(vb_free_idx),
    .i_evict_room(evq_room),
    .i_evict_pending(evict_pending),
    .i_evict_ok(evict_ok_r),
    .i_hold_free(ackw_free),
    .i_victim_found(victim_found),
    .i_victim_dirty(victim_dirty),
    .i_victim_way(victim_way),
    .i_resv_ok(resv_ok),
    .i_walk_busy(walk_busy),
    .i_walk_aborted(walk_aborted),
    .i_alloc_k(alloc_k),
    .i_scratch_k(scratch_k),
    .o_act(act)
  );

  logic act_to_rq;
  logic act_rq_pop;
  logic act_rq_fail;
  logic [RQ_W:0] rq_inflight_next;
  logic rq_kick_set;

  // outcomes by kind
  logic s2_is_replay;
  logic s2_is_rq;
  assign s2_is_replay = s2_live && (s2_op_r.kind == OP_REPLAY);
  assign s2_is_rq = s2_live && (s2_op_r.kind == OP_RQ);

  assign mshr_alloc = act.alloc;
  assign mshr_alloc_way = victim_way;
  assign mshr_alloc_evict = victim_dirty;
  assign mshr_push = act.push;
  assign mshr_pop = (s2_is_replay && act.done && !act.push) || act.fill_pop;
  assign mshr_pop_idx = s2_op_r.mshr;
  assign mshr_refetch = s2_is_replay && act.refetch;
  assign mshr_retry = s2_is_replay && act.retry;
  // any event that can free what a waiting request needs
  assign mshr_kick = mshr_released || mshr_popped || (vb_freed != '0) || s0_evict_first ||
                     rsp_released || (s2_valid_r && (s2_op_r.kind == OP_EVICT) && s2_op_r.half);
  assign act_to_rq = s2_valid_r && (s2_op_r.kind == OP_REQ) && act.retry;
  assign act_rq_pop = s2_is_rq && act.done;
  assign act_rq_fail = s2_is_rq && !act.done;

  // a failed retry leaves the head in place and makes every retry behind it stale,
  // including one issued in this cycle
  assign rq_inflight_next = act_rq_fail ? '0 :
      rq_inflight_r + (RQ_W + 1)'(s0_rq) - (RQ_W + 1)'(act_rq_pop);

  // A pop kicks only when no live retry is left, and a push only into an empty queue. A pass
  // retries every entry it finds, so a pop or push inside it would only repeat a failed pass
  // with nothing freed. The last pop still kicks, for entries pushed after the last issue.
  assign rq_kick_set = mshr_kick || (act_to_rq && !rq_valid) ||
                       (act_rq_pop && (rq_inflight_next == '0));

  alp_slice_rq #(
    .DEPTH(RQ_DEPTH),
    .KEY_W(KEY_W)
  ) u_rq (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_push(act_to_rq),
    .i_push_req(s2_q),
    .i_push_key(s2_key),
    .i_push_missed(s2_lookup_miss),
    .i_pop(act_rq_pop),
    .i_head_missed(act_rq_fail && s2_lookup_miss),
    .i_ahead(rq_inflight_r),
    .i_key(s2_key),
    .o_match(rq_match),
    .o_valid(rq_valid),
    .o_head_idx(rq_head_idx),
    .o_next(rq_next),
    .o_next_missed(rq_next_missed),
    .o_next_idx(rq_next_idx),
    .o_count(rq_count)
  );
  assign walk_cmd = act.walk;

  // the evict queue takes S2 first, the walker when S2 does not push
  assign walk_evict_grant = walk_evict && !act.evict &&
                            (evq_count_r != 2'(EVQ_DEPTH)) && vb_free_valid;
  assign vb_reserve = act.evict || walk_evict_grant;
  assign vb_cap_idx = s2_op_r.vb;
  assign vb_cap_line = {s2_evtag_r, s2_op_r.set};
  assign vb_reserved = vb_busy & ~vb_held;

  // -------- S3: AMOs and late writes --------

  assign s2_late_write = act.write && s2_op_r.late;

  // new value found in S2, encoded and written in S3
  alp_slice_amo u_amo (
    .i_op(s2_q.amo),
    .i_word(s2_q.size == SIZE_W),
    .i_upper(s2_q.addr[2]),
    .i_old(s2_word),
    .i_operand(s2_q.wdata),
    .o_new(amo_new)
  );

  alp_secded_enc u_amo_enc (
    .i_data(s3_new_r),
    .i_poison(1'b0),
    .o_cw(amo_cw)
  );

  assign s3_cw = s3_amo_valid_r ? amo_cw : s3_data_r[s3_word_r*CW_W+:CW_W];

  // -------- write port --------

  wr_t  wr_now;
  logic wr_now_valid;

  always_comb begin
    wr_now = '0;
    wr_now_valid = 1'b0;
    if (s3_valid_r) begin
      wr_now_valid = 1'b1;
      wr_now.ways[s3_way_r] = 1'b1;
      wr_now.row = s3_row_r;
      wr_now.words[s3_word_r] = 1'b1;
      wr_now.poison = s3_poison_r;
      wr_now.data = s3_data_r;
      wr_now.data[s3_word_r*CW_W+:CW_W] = s3_cw;
    end else if (act.write && !s2_op_r.late) begin
      wr_now_valid = 1'b1;
      wr_now.ways = act.write_ways;
      wr_now.row = s2_row_addr;
      wr_now.words = act.write_words;
      wr_now.poison = act.write_poison;
      wr_now.data = act.write_data;
    end
  end

  assign ram_wr = wr_now_valid ? wr_now.ways : '0;
  assign ram_wr_row = wr_now.row;
  assign ram_wr_data = wr_now.data;

  // -------- responses --------

  alp_slice_rsp #(
    .DEPTH(RSPQ_DEPTH),
    .HOLD_ENTRIES(HOLD_ENTRIES),
    .VB_ENTRIES(VB_ENTRIES)
  ) u_rsp (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_slice_id(i_slice_id),
    .i_s2_valid(act.rsp),
    .i_s2_rsp(act.rsp_data),
    .i_hold(act.ackw),
    .i_hold_mask(act.ackw_mask),
    .o_hold_free(ackw_free),
    .i_vb_freed(vb_freed),
    .i_vb_busy(vb_busy),
    .i_walk_valid(walk_rsp_valid),
    .i_walk_rsp(walk_rsp),
    .o_walk_taken(walk_rsp_taken),
    .i_in_flight(in_flight),
    .o_room(rsp_room),
    .o_released(rsp_released),
    .o_rsp_valid(o_rsp_valid),
    .o_rsp(o_rsp),
    .i_rsp_ready(i_rsp_ready)
  );

  // -------- fills --------

  assign fillq_push = i_mrsp_valid && !i_mrsp.ack;
  assign mshr_beat = fillq_push;
  assign fillq_in = {
    i_mrsp.rdata, i_mrsp.id[MSHR_W-1:0], mshr_beat_half, mshr_beat_way, mshr_beat_line
  };

  logic fillq_ready;
  // occupancy is bounded by the read credits instead
  /* verilator lint_off UNUSEDSIGNAL */
  logic [$clog2(FILLQ_DEPTH+1)-1:0] fillq_count;
  /* verilator lint_on UNUSEDSIGNAL */

  alp_fifo #(
    .WIDTH(BEAT_W + MSHR_W + 1 + WAY_W + LINE_W),
    .DEPTH(FILLQ_DEPTH)
  ) u_fillq (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_valid(fillq_push),
    .o_ready(fillq_ready),
    .i_data (fillq_in),
    .o_valid(fillq_valid),
    .i_ready(fillq_pop),
    .o_data (fillq_out),
    .o_count(fillq_count)
  );

  // -------- submodules --------

  alp_slice_tags u_tags (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_set(s1_op_r.set),
    .i_ctag(s1_op_r.req.addr[OFFSET_W-1:12]),
    .i_compare(s1_mem_req),
    .o_hit(s1_hit),
    .o_terr(s1_terr),
    .o_lost(s1_lost),
    .o_good(s1_good),
    .i_s2_set(s2_op_r.set),
    .o_s2_valid(s2_valid_now),
    .o_s2_dirty(s2_dirty_now),
    .i_walk_set(walk_set),
    .o_walk_valid(walk_valid),
    .o_walk_dirty(walk_dirty),
    .i_fill(act.tag_write),
    .i_fill_way(s2_op_r.way),
    .i_fill_tag(s2_q.addr[OFFSET_W-1:12]),
    .i_inval(act.inval),
    .i_set_dirty(act.set_dirty),
    .i_set_dirty_way(s2_way),
    .i_clear_dirty(act.clear_dirty),
    .i_clear_dirty_way(s2_op_r.way)
  );

  alp_slice_data #(
    .ROW_AW(ROW_AW)
  ) u_data (
    .i_clk(i_clk),
    .i_rd_en(ram_rd),
    .i_rd_row(ram_rd_row),
    .i_rd_word(ram_rd_word),
    .o_row(ram_row),
    .o_syndrome(ram_syn),
    .i_wr_en(ram_wr),
    .i_wr_row(ram_wr_row),
    .i_wr_data(ram_wr_data)
  );

  alp_slice_mshr #(
    .MSHRS(MSHRS),
    .QDEPTH(QDEPTH),
    .GEN_BITS(REPLAY_GEN_W),
    .VB_ENTRIES(VB_ENTRIES)
  ) u_mshr (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_line(mshr_line),
    .o_match(mshr_match),
    .o_match_idx(mshr_match_idx),
    .o_match_full(mshr_match_full),
    .o_match_drained(mshr_match_drained),
    .o_free(mshr_free),
    .o_bound(mshr_bound),
    .o_ways_busy(mshr_ways_busy),
    .i_alloc(mshr_alloc),
    .i_alloc_way(mshr_alloc_way),
    .i_alloc_evict(mshr_alloc_evict),
    .i_alloc_req(s2_q),
    .o_alloc_idx(mshr_alloc_idx),
    .i_push(mshr_push),
    .i_push_idx(mshr_match_idx),
    .i_push_req(s2_q),
    .i_evict_done(act.evict_done_mshr),
    .i_evict_idx(s2_op_r.mshr),
    .i_vb_unsent(vb_unsent),
    .i_vb_line(vb_line),
    .i_credit(fill_credit_r >= (CNT_W + 1)'(2)),
    .o_rd_valid(mshr_rd_valid),
    .o_rd_row(mshr_rd_row),
    .o_rd_first(mshr_rd_first),
    .o_rd_idx(mshr_rd_idx),
    .i_rd_ready(mshr_rd_ready),
    .i_beat(mshr_beat),
    .i_beat_idx(i_mrsp.id[MSHR_W-1:0]),
    .o_beat_half(mshr_beat_half),
    .o_beat_way(mshr_beat_way),
    .o_beat_line(mshr_beat_line),
    .i_fill_done(act.fill_done),
    .i_fill_idx(s2_op_r.mshr),
    .o_replay_valid(mshr_replay_valid),
    .o_replay_idx(mshr_replay_idx),
    .o_replay_req(mshr_replay_req),
    .o_replay_gen(mshr_replay_gen),
    .i_replay_issue(s0_replay),
    .i_head_idx(s2_op_r.mshr),
    .o_head_valid(mshr_head_valid),
    .o_head_req(mshr_head_req),
    .i_pop(mshr_pop),
    .i_pop_idx(mshr_pop_idx),
    .i_refetch(mshr_refetch),
    .i_retry(mshr_retry),
    .i_refetch_idx(s2_op_r.mshr),
    .i_kick(mshr_kick),
    .i_check_idx(s2_op_r.mshr),
    .o_check_gen(mshr_check_gen),
    .o_released(mshr_released),
    .o_popped(mshr_popped)
  );

  alp_slice_victim #(
    .VB_ENTRIES(VB_ENTRIES),
    .MSHRS(MSHRS)
  ) u_victim (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_reserve(vb_reserve),
    .o_free_valid(vb_free_valid),
    .o_free_idx(vb_free_idx),
    .i_cap(act.vb_cap),
    .i_cap_half(act.vb_cap_half),
    .i_cap_idx(vb_cap_idx),
    .i_cap_line(vb_cap_line),
    .i_cap_data(s2_row),
    .i_cap_abort(act.vb_cap_abort),
    .o_busy(vb_busy),
    .o_held(vb_held),
    .o_unsent(vb_unsent),
    .o_line(vb_line),
    .o_freed(vb_freed),
    .i_rd_valid(mshr_rd_valid),
    .i_rd_row(mshr_rd_row),
    .i_rd_idx(mshr_rd_idx),
    .o_rd_ready(mshr_rd_ready),
    .o_mreq_valid(o_mreq_valid),
    .o_mreq(o_mreq),
    .i_mreq_ready(i_mreq_ready),
    .i_ack(i_mrsp_valid && i_mrsp.ack),
    .i_ack_id(i_mrsp.id)
  );

  alp_slice_walker #(
    .VB_ENTRIES(VB_ENTRIES)
  ) u_walker (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_cmd(walk_cmd),
    .i_cmd_flush(reg_addr == REG_SLICE_FLUSH),
    .i_cmd_k(s2_q.wdata[2:0]),
    .i_cmd_rsp(act.rsp_data),
    .o_busy(walk_busy),
    .o_alloc_k(alloc_k),
    .o_scratch_k(scratch_k),
    .o_set(walk_set),
    .i_valid(walk_valid),
    .i_dirty(walk_dirty),
    .i_ways_busy(mshr_ways_busy),
    .o_evict(walk_evict),
    .o_evict_way(walk_evict_way),
    .i_evict_grant(walk_evict_grant),
    .i_evict_done(act.evict_done_walker),
    .o_op(walk_op),
    .o_op_half(walk_op_half),
    .o_op_zero(walk_op_zero),
    .o_op_ways(walk_op_ways),
    .i_op_grant(walk_op_grant),
    .i_op_done(act.walk_done),
    .i_op_last(s2_op_r.half || !s2_op_r.zero),
    .i_op_abort(act.walk_abort),
    .o_aborted(walk_aborted),
    .i_vb_busy(vb_busy),
    .i_vb_freed(vb_freed),
    .o_rsp_valid(walk_rsp_valid),
    .o_rsp(walk_rsp),
    .i_rsp_taken(walk_rsp_taken)
  );

  alp_slice_resv #(
    .KEY_W(KEY_W)
  ) u_resv (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_src(s2_q.src),
    .i_key(s2_key),
    .i_set(act.resv_set),
    .i_sc(act.resv_sc),
    .o_sc_ok(resv_ok),
    .i_clear(act.resv_clear)
  );

  // -------- registers --------

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      running_r <= 1'b0;
      req_hold_valid_r <= 1'b0;
      s1_valid_r <= 1'b0;
      s1_hold_kill_r <= 1'b0;
      s2_valid_r <= 1'b0;
      s3_valid_r <= 1'b0;
      s3_amo_valid_r <= 1'b0;
      h_valid_r <= '0;
      xr_inval_r <= '0;
      rq_kick_r <= 1'b0;
      rq_inflight_r <= '0;
      rq_gen_r <= '0;
      evq_head_r <= 1'b0;
      evq_count_r <= '0;
      evict_second_r <= 1'b0;
      evict_ok_r <= 1'b0;
      fill_credit_r <= (CNT_W + 1)'(FILLQ_DEPTH);
      victim_rr_r <= '0;
      err_corrected_r <= 1'b0;
      err_uncorrected_r <= 1'b0;
      err_tag_r <= 1'b0;
      err_corrected_pend_r <= '0;
      err_uncorrected_pend_r <= '0;
    end else begin
      running_r <= 1'b1;

      // pipeline
      if (req_park) begin
        req_hold_valid_r <= 1'b1;
      end else if (s0_hold) begin
        req_hold_valid_r <= 1'b0;
      end
      s1_valid_r <= s0_valid;
      s1_hold_kill_r <= s0_hold && i_req_kill;
      if (ram_rd) begin
        s1_op_r <= s0_op;
      end
      s2_valid_r <= s1_valid_r && !s1_kill;
      s3_valid_r <= act.amo || s2_late_write;
      s3_amo_valid_r <= act.amo;

      // write history and invalidations seen by the ops behind
      h_valid_r  <= {h_valid_r[0], wr_now_valid};
      xr_inval_r <= act.inval;
      xr_set_r   <= s2_op_r.set;

      if (s0_rq && rq_head_due) begin
        rq_kick_r <= 1'b0;
      end
      if (rq_kick_set) begin
        rq_kick_r <= 1'b1;
      end

      rq_inflight_r <= rq_inflight_next;
      if (act_rq_fail) begin
        rq_gen_r <= rq_gen_r + 1'b1;
      end

      // evict queue
      if (vb_reserve) begin
        evq_r[evq_head_r+1'(evq_count_r)] <= act.evict ? act.evict_entry : '{
            set: walk_set,
            way: walk_evict_way,
            vb: vb_free_idx,
            keep: 1'b0,
            link_mshr: 1'b0,
            mshr: '0,
            link_walker: 1'b1
        };
      end
      if (s0_evict_first) begin
        evq_head_r  <= !evq_head_r;
        evict_cur_r <= evq_r[evq_head_r];
      end
      if (vb_reserve && !s0_evict_first) begin
        evq_count_r <= evq_count_r + 1'b1;
      end else if (s0_evict_first && !vb_reserve) begin
        evq_count_r <= evq_count_r - 1'b1;
      end
      evict_second_r <= s0_evict_first;
      if (s2_valid_r && (s2_op_r.kind == OP_EVICT) && !s2_op_r.half) begin
        evict_ok_r <= act.vb_cap;
      end

      // read credits cover every beat the fill queue may have to hold
      fill_credit_r <= fill_credit_r - ((mshr_rd_valid && mshr_rd_ready && mshr_rd_first) ?
                                         (CNT_W + 1)'(2) : '0) + (CNT_W + 1)'(fillq_pop);

      if (act.alloc) begin
        victim_rr_r <= victim_rr_r + 1'b1;
      end

      err_corrected_r <= (err_corrected_pend_r != '0) || (s2_valid_r && act.corrected);
      err_uncorrected_r <= (err_uncorrected_pend_r != '0) || (s2_valid_r && act.uncorrected);
      err_corrected_pend_r <= err_pend_next(err_corrected_sum);
      err_uncorrected_pend_r <= err_pend_next(err_uncorrected_sum);
      err_tag_r <= s2_valid_r && act.tag_err;
    end
  end

  // error words, one pulse a cycle
  // A fill beat can find up to four bad words, so the words beyond the first wait in a
  // saturating count and pulse in the following cycles.
  always_comb begin
    err_corrected_sum   = {1'b0, err_corrected_pend_r};
    err_uncorrected_sum = {1'b0, err_uncorrected_pend_r};
    if (s2_valid_r && (s2_op_r.kind == OP_FILL)) begin
      err_corrected_sum = err_corrected_sum + (ERR_PEND_W + 1)'($countones(fill_corrected));
      err_uncorrected_sum = err_uncorrected_sum +
          (ERR_PEND_W + 1)'($countones(fill_unc & ~fill_poison));
    end else begin
      err_corrected_sum   = err_corrected_sum + (ERR_PEND_W + 1)'(s2_valid_r && act.corrected);
      err_uncorrected_sum = err_uncorrected_sum + (ERR_PEND_W + 1)'(s2_valid_r && act.uncorrected);
    end
  end

  function automatic logic [ERR_PEND_W-1:0] err_pend_next(logic [ERR_PEND_W:0] sum);
    if (sum == '0) begin
      return '0;
    end
    if (sum > (ERR_PEND_W + 1)'({ERR_PEND_W{1'b1}})) begin
      return '1;
    end
    return ERR_PEND_W'(sum - 1'b1);
  endfunction

  // data-path registers without reset
  always_ff @(posedge i_clk) begin
    if (req_park) begin
      req_hold_r <= i_req;
    end
    if (s0_fill) begin
      s1_fill_r <= fillq_data;
    end
    if (s1_valid_r) begin
      s2_op_r <= s1_op_r;
      s2_hit_r <= s1_hit;
      s2_terr_r <= s1_terr;
      s2_lost_r <= s1_lost;
      s2_sel_r <= s1_sel;
      s2_late_row_r <= s1_late_row;
      s2_row_r <= ram_row[s1_sel];
      s2_syn_r <= ram_syn[s1_sel];
      s2_evtag_r <= s1_good[s1_op_r.way];
      s2_fill_r <= s1_fill_r;
      s2_fill_syn_r <= s1_fill_syn;
    end
    if (act.amo || s2_late_write) begin
      s3_way_r <= s2_way;
      s3_row_r <= s2_row_addr;
      s3_data_r <= act.write_data;
      s3_word_r <= s2_op_r.word;
      s3_poison_r <= act.write_poison;
      s3_new_r <= amo_new;
    end
    h_r <= {h_r[0], wr_now};
  end

  assign o_err_corrected = err_corrected_r;
  assign o_err_uncorrected = err_uncorrected_r;
  assign o_err_tag = err_tag_r;

  // stale scratchpad access, answered with an error in S2
  logic err_stale_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_stale_r <= 1'b0;
    end else begin
      err_stale_r <= s2_live && s2_req && (s2_q.space == SPACE_SCRATCH)
                     && (({1'b0, s2_q.addr[14:12]} + {1'b0, scratch_k}) < 4'(SLICE_WAYS));
    end
  end

  assign o_err_stale = err_stale_r;

  // -------- assertions --------

  a_no_ready_in_reset :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !running_r |-> !o_req_ready);
  a_fillq_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fillq_push |-> fillq_ready);
  a_one_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(s3_valid_r && act.write && !s2_op_r.late));
  a_late_follower :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    s3_valid_r && s2_valid_r |-> (s2_op_r.kind == OP_REQ) &&
      (s2_q.op inside {MOP_LOAD, MOP_LR, MOP_AMO, MOP_STORE, MOP_SC}));
  a_late_row :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    s3_valid_r && s2_mem && s2_hit_any |->
      s2_late_row_r == ((s2_way == s3_way_r) && (s2_row_addr == s3_row_r)));
  a_late_store :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    s2_valid_r && s2_op_r.late |-> (s2_op_r.kind == OP_REQ) &&
      (s2_q.op inside {MOP_LOAD, MOP_LR, MOP_AMO, MOP_STORE, MOP_SC}));
  a_hold_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    req_hold_valid_r |-> !s1_valid_r && !evict_second_r && !o_req_ready);
  a_hit_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s2_mem |-> $onehot0(s2_hit));
  a_evict_second :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    evict_second_r |-> s0_valid && (s0_op.kind == OP_EVICT));
  a_kill_external :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_req_kill |-> (s1_valid_r && (s1_op_r.kind == OP_REQ)) || s0_hold);
  a_rq_live_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    s2_is_rq |-> (s2_op_r.mshr == MSHR_W'(rq_head_idx)) && (rq_inflight_r != '0));
  a_rq_inflight_queued :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rq_inflight_r <= rq_count);
  a_rq_issue_queued :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s0_rq |-> rq_inflight_r < rq_count);
  a_rq_ready_closed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rq_go |-> !o_req_ready);
  a_mreq_handshake :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_mreq_valid && !i_mreq_ready |=> o_mreq_valid);

endmodule
