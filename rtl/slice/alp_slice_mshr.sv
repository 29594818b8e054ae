module alp_slice_mshr
  import alp_pkg::*;
#(
  parameter int unsigned MSHRS = 8,
  parameter int unsigned QDEPTH = 4,
  parameter int unsigned VB_ENTRIES = 4,
  parameter int unsigned GEN_BITS = 2,
  localparam int unsigned MSHR_W = $clog2(MSHRS)
) (
  input logic i_clk,
  input logic i_rst_n,

  // lookup of the S2 line
  input  line_t                  i_line,
  output logic                   o_match,
  output logic  [    MSHR_W-1:0] o_match_idx,
  output logic                   o_match_full,
  output logic                   o_match_drained,
  output logic                   o_free,
  output logic  [SLICE_WAYS-1:0] o_bound,
  output logic  [SLICE_WAYS-1:0] o_ways_busy,

  // allocation and secondary requests from S2
  input  logic               i_alloc,
  input  logic  [ WAY_W-1:0] i_alloc_way,
  input  logic               i_alloc_evict,
  input  creq_t              i_alloc_req,
  output logic  [MSHR_W-1:0] o_alloc_idx,
  input  logic               i_push,
  input  logic  [MSHR_W-1:0] i_push_idx,
  input  creq_t              i_push_req,

  input logic              i_evict_done,
  input logic [MSHR_W-1:0] i_evict_idx,

  // line read, one row per handshake, after any write-back of the line has left
  input  logic  [VB_ENTRIES-1:0] i_vb_unsent,
  input  line_t [VB_ENTRIES-1:0] i_vb_line,
  input  logic                   i_credit,
  output logic                   o_rd_valid,
  output row_t                   o_rd_row,
  output logic                   o_rd_first,
  output logic  [    MSHR_W-1:0] o_rd_idx,
  input  logic                   i_rd_ready,

  // fill beats in arrival order
  input  logic               i_beat,
  input  logic  [MSHR_W-1:0] i_beat_idx,
  output logic               o_beat_half,
  output logic  [ WAY_W-1:0] o_beat_way,
  output line_t              o_beat_line,

  input logic              i_fill_done,
  input logic [MSHR_W-1:0] i_fill_idx,

  // queued requests replay in order
  output logic                 o_replay_valid,
  output logic  [  MSHR_W-1:0] o_replay_idx,
  output creq_t                o_replay_req,
  output logic  [GEN_BITS-1:0] o_replay_gen,
  input  logic                 i_replay_issue,
  input  logic  [  MSHR_W-1:0] i_head_idx,
  output logic                 o_head_valid,
  output creq_t                o_head_req,
  input  logic                 i_pop,
  input  logic  [  MSHR_W-1:0] i_pop_idx,
  input  logic                 i_refetch,
  input  logic                 i_retry,
  input  logic  [  MSHR_W-1:0] i_refetch_idx,
  input  logic                 i_kick,

  // replays issued before a failure of their MSHR are dropped in S2
  input  logic [  MSHR_W-1:0] i_check_idx,
  output logic [GEN_BITS-1:0] o_check_gen,

  output logic o_released,
  output logic o_popped
);

  localparam int unsigned QPTR_W = $clog2(QDEPTH);
  localparam int unsigned QCNT_W = $clog2(QDEPTH + 1);

  typedef enum logic [2:0] {
    ST_EVICT,
    ST_ISSUE,
    ST_ROW1,
    ST_WAIT,
    ST_REPLAY
  } state_e;

  logic [MSHRS-1:0] valid_r;
  state_e [MSHRS-1:0] state_r;
  line_t [MSHRS-1:0] line_r;
  logic [MSHRS-1:0][WAY_W-1:0] way_r;
  logic [MSHRS-1:0] beat_r;
  creq_t [MSHRS-1:0][QDEPTH-1:0] queue_r;
  logic [MSHRS-1:0][QPTR_W-1:0] head_r;
  logic [MSHRS-1:0][QCNT_W-1:0] count_r;

  logic [MSHRS-1:0] match;
  logic [MSHRS-1:0] blocked;
  logic [MSHRS-1:0] want_rd;
  logic [MSHRS-1:0] want_replay;
  logic [MSHRS-1:0][GEN_BITS-1:0] gen_r;
  logic [MSHRS-1:0][QCNT_W-1:0] issued_r;
  logic [MSHRS-1:0] hold_r;
  logic [MSHRS-1:0][QCNT_W-1:0] issued_nxt;
  logic [MSHRS-1:0] fail_here;
  logic [MSHRS-1:0] release_now;
  logic [MSHR_W-1:0] free_idx;
  logic rd_fire;
  logic [MSHRS-1:0][QPTR_W-1:0] tail;
  logic [MSHRS-1:0] push_here;
  logic [MSHRS-1:0] pop_here;

  // lookup
  always_comb begin
    o_match = 1'b0;
    o_match_idx = '0;
    o_free = 1'b0;
    free_idx = '0;
    o_bound = '0;
    o_ways_busy = '0;
    for (int m = MSHRS - 1; m >= 0; m--) begin
      match[m] = valid_r[m] && (line_r[m] == i_line);
      if (match[m]) begin
        o_match = 1'b1;
        o_match_idx = MSHR_W'(m);
      end
      if (!valid_r[m]) begin
        o_free   = 1'b1;
        free_idx = MSHR_W'(m);
      end
      if (valid_r[m]) begin
        o_ways_busy[way_r[m]] = 1'b1;
        if (line_r[m][SET_W-1:0] == i_line[SET_W-1:0]) begin
          o_bound[way_r[m]] = 1'b1;
        end
      end
    end
  end

  assign o_match_full = (count_r[o_match_idx] == QCNT_W'(QDEPTH));
  // every queued request has replayed, and the entry is released in this cycle
  assign o_match_drained = (state_r[o_match_idx] == ST_REPLAY) && (count_r[o_match_idx] == '0);
  assign o_alloc_idx  = free_idx;

  // read issue
  always_comb begin
    for (int m = 0; m < MSHRS; m++) begin
      blocked[m] = 1'b0;
      for (int v = 0; v < VB_ENTRIES; v++) begin
        if (i_vb_unsent[v] && (i_vb_line[v] == line_r[m])) begin
          blocked[m] = 1'b1;
        end
      end
      want_rd[m] = valid_r[m] && (((state_r[m] == ST_ISSUE) && !blocked[m] && i_credit) ||
                                  (state_r[m] == ST_ROW1));
      want_replay[m] = valid_r[m] && (state_r[m] == ST_REPLAY) && (issued_r[m] != count_r[m]) &&
                       !hold_r[m];
      // a request pushed in this cycle keeps the entry
      release_now[m] = valid_r[m] && (state_r[m] == ST_REPLAY) && (count_r[m] == '0) &&
                       !(i_push && (i_push_idx == MSHR_W'(m)));
    end
  end

  always_comb begin
    o_rd_valid = 1'b0;
    o_rd_idx   = '0;
    for (int m = MSHRS - 1; m >= 0; m--) begin
      if (want_rd[m]) begin
        o_rd_valid = 1'b1;
        o_rd_idx   = MSHR_W'(m);
      end
    end
    o_rd_first = (state_r[o_rd_idx] == ST_ISSUE);
    o_rd_row   = {line_r[o_rd_idx], !o_rd_first};
  end

  assign rd_fire = o_rd_valid && i_rd_ready;

  // replay
  always_comb begin
    o_replay_valid = 1'b0;
    o_replay_idx   = '0;
    for (int m = MSHRS - 1; m >= 0; m--) begin
      if (want_replay[m]) begin
        o_replay_valid = 1'b1;
        o_replay_idx   = MSHR_W'(m);
      end
    end
  end

  assign o_replay_req = queue_r[o_replay_idx][head_r[o_replay_idx]+QPTR_W'(issued_r[o_replay_idx])];
  assign o_replay_gen = gen_r[o_replay_idx];
  assign o_check_gen = gen_r[i_check_idx];
  assign o_head_req = queue_r[i_head_idx][head_r[i_head_idx]];
  assign o_head_valid = valid_r[i_head_idx] && (count_r[i_head_idx] != '0);

  assign o_beat_half = beat_r[i_beat_idx];
  assign o_beat_way = way_r[i_beat_idx];
  assign o_beat_line = line_r[i_beat_idx];

  assign o_released = |release_now;

  // queue tails
  always_comb begin
    for (int m = 0; m < MSHRS; m++) begin
      tail[m] = head_r[m] + QPTR_W'(count_r[m]);
      push_here[m] = i_push && (i_push_idx == MSHR_W'(m));
      pop_here[m] = i_pop && (i_pop_idx == MSHR_W'(m));
    end
  end
  assign o_popped = i_pop;

  // replays issued ahead of the queue head
  always_comb begin
    for (int m = 0; m < MSHRS; m++) begin
      fail_here[m]  = (i_refetch || i_retry) && (i_refetch_idx == MSHR_W'(m));
      issued_nxt[m] = issued_r[m];
      if (pop_here[m] && (issued_r[m] != '0)) begin
        issued_nxt[m] = issued_nxt[m] - 1'b1;
      end
      if (i_replay_issue && (o_replay_idx == MSHR_W'(m))) begin
        issued_nxt[m] = issued_nxt[m] + 1'b1;
      end
      if (fail_here[m] || (i_alloc && (free_idx == MSHR_W'(m)))) begin
        issued_nxt[m] = '0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
      for (int m = 0; m < MSHRS; m++) begin
        state_r[m] <= ST_ISSUE;
        count_r[m] <= '0;
        head_r[m] <= '0;
        beat_r[m] <= 1'b0;
        gen_r[m] <= '0;
        issued_r[m] <= '0;
        hold_r[m] <= 1'b0;
      end
    end else begin
      issued_r <= issued_nxt;
      for (int m = 0; m < MSHRS; m++) begin
        // a failed replay drops the younger ones and waits for a freed resource
        if (i_kick) begin
          hold_r[m] <= 1'b0;
        end
        if (fail_here[m]) begin
          gen_r[m] <= gen_r[m] + 1'b1;
          // a resource freed in this very cycle is not waited for
          if (i_retry && !i_kick) begin
            hold_r[m] <= 1'b1;
          end
        end
      end

      for (int m = 0; m < MSHRS; m++) begin
        // released only after every queued request has replayed
        if (release_now[m]) begin
          valid_r[m] <= 1'b0;
        end
      end

      if (i_alloc) begin
        valid_r[free_idx] <= 1'b1;
        state_r[free_idx] <= i_alloc_evict ? ST_EVICT : ST_ISSUE;
        line_r[free_idx] <= i_alloc_req.addr[OFFSET_W-1:6];
        way_r[free_idx] <= i_alloc_way;
        beat_r[free_idx] <= 1'b0;
        queue_r[free_idx][head_r[free_idx]] <= i_alloc_req;
        count_r[free_idx] <= QCNT_W'(1);
        gen_r[free_idx] <= gen_r[free_idx] + 1'b1;
        hold_r[free_idx] <= 1'b0;
      end

      if (i_evict_done && (state_r[i_evict_idx] == ST_EVICT)) begin
        state_r[i_evict_idx] <= ST_ISSUE;
      end

      if (rd_fire) begin
        state_r[o_rd_idx] <= o_rd_first ? ST_ROW1 : ST_WAIT;
      end

      if (i_beat) begin
        beat_r[i_beat_idx] <= !beat_r[i_beat_idx];
      end

      if (i_fill_done) begin
        state_r[i_fill_idx] <= ST_REPLAY;
      end

      if (i_refetch) begin
        state_r[i_refetch_idx] <= ST_ISSUE;
      end

      for (int m = 0; m < MSHRS; m++) begin
        if (push_here[m]) begin
          queue_r[m][tail[m]] <= i_push_req;
        end
        if (pop_here[m]) begin
          head_r[m] <= head_r[m] + 1'b1;
        end
        if (push_here[m] && !pop_here[m]) begin
          count_r[m] <= count_r[m] + 1'b1;
        end else if (pop_here[m] && !push_here[m]) begin
          count_r[m] <= count_r[m] - 1'b1;
        end
      end
    end
  end

  a_alloc_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_alloc |-> o_free && !o_match);
  a_push_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_push |-> valid_r[i_push_idx] && (count_r[i_push_idx] != QCNT_W'(QDEPTH)));
  a_pop_nonempty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_pop |-> valid_r[i_pop_idx] && (count_r[i_pop_idx] != '0));
  a_one_per_line :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $countones(match) <= 1);
  a_alloc_not_push_same :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(i_alloc && i_push && (i_push_idx == free_idx)));
  a_issue_queued :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_replay_issue |-> o_replay_valid);
  a_one_failure :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_refetch && i_retry));
  a_beat_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_beat |-> valid_r[i_beat_idx] && (state_r[i_beat_idx] == ST_WAIT ||
                                       state_r[i_beat_idx] == ST_ROW1));

endmodule
