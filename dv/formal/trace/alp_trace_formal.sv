module alp_trace_formal
  import alp_pkg::*;
#(
    parameter  int unsigned THREADS   = 2,
    parameter  int unsigned DEPTH     = 16,
    parameter  int unsigned HOLD_ROOM = 12,
    // instructions past issue that a held thread still retires
    parameter  int unsigned INFLIGHT  = 4,
    // cycles between two host actions: a change of the enable or the mask, a start, a stop
    parameter  int unsigned WRITE_GAP = 16,
    // cycles within which the cluster merge takes an offered record
    parameter  int unsigned READY_GAP = 8,
    localparam int unsigned PUSH_MAX  = 4,
    localparam int unsigned PUSH_W    = $clog2(PUSH_MAX + 1),
    localparam int unsigned ROOM_W    = $clog2(DEPTH + 1),
    localparam int unsigned THREAD_W  = (THREADS > 1) ? $clog2(THREADS) : 1,
    localparam int unsigned FLIGHT_W  = $clog2(INFLIGHT + 1),
    localparam int unsigned GAP_W     = $clog2(WRITE_GAP + 1),
    localparam int unsigned WAIT_W    = $clog2(READY_GAP + 1),
    localparam int unsigned SEQ_W     = 8
) (
    input logic                              i_clk,
    input logic                              i_rst_n,
    input trc_evt_t    [THREADS-1:0]         i_evt,
    input logic        [THREADS-1:0]         i_issue,
    input logic                              i_enable,
    input logic        [THREADS-1:0]         i_mask,
    input logic                              i_stall,
    input logic                              i_ready,
    input logic        [THREAD_W-1:0]        i_watch,
    input logic                              i_mark,
    input logic        [  PUSH_W-1:0]        i_mark_slot
);

  // the unit registers the enable into its state and the mask, and reads both unregistered
  // for the hold
  logic trace_on_r;
  logic [THREADS-1:0] mask_r;

  // formers and queues of the threads, one merge
  logic [THREADS-1:0][ROOM_W-1:0] room;
  logic [THREADS-1:0][PUSH_W-1:0] push_count;
  trc_rec_t [THREADS-1:0][PUSH_MAX-1:0] push_rec;
  logic [THREADS-1:0][PUSH_W-1:0] lost;
  logic [THREADS-1:0] hold;
  logic [THREADS-1:0] queue_valid;
  logic [THREADS-1:0] queue_ready;
  trc_rec_t [THREADS-1:0] queue_rec;
  logic out_valid;
  trc_rec_t out_rec;

  for (genvar t = 0; t < THREADS; t++) begin : g_thread
    alp_trace_former #(
        .QUEUE_DEPTH(DEPTH),
        .HOLD_ROOM  (HOLD_ROOM)
    ) u_former (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_thread    (tid_t'(t)),
        .i_evt       (i_evt[t]),
        .i_trace_on  (trace_on_r),
        .i_mask      (mask_r[t]),
        .i_hold_allow(i_stall && i_enable && i_mask[t]),
        .i_room      (room[t]),
        .o_push_count(push_count[t]),
        .o_push_rec  (push_rec[t]),
        .o_lost      (lost[t]),
        .o_hold      (hold[t])
    );

    alp_trace_queue #(
        .DEPTH   (DEPTH),
        .PUSH_MAX(PUSH_MAX)
    ) u_queue (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_push_count(push_count[t]),
        .i_push_rec  (push_rec[t]),
        .o_room      (room[t]),
        .o_valid     (queue_valid[t]),
        .i_ready     (queue_ready[t]),
        .o_rec       (queue_rec[t])
    );
  end

  alp_trace_merge #(
      .INPUTS(THREADS)
  ) u_merge (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(queue_valid),
      .o_ready(queue_ready),
      .i_rec  (queue_rec),
      .o_valid(out_valid),
      .i_ready(i_ready),
      .o_rec  (out_rec)
  );

  // start in reset
  logic reset_seen_r = 1'b0;

  always_ff @(posedge i_clk) begin
    reset_seen_r <= reset_seen_r || !i_rst_n;
  end

  // threads: started and stopped, and the instructions each has past issue
  logic [THREADS-1:0] running_r;
  logic [THREADS-1:0] hold_seen_r;
  logic [THREADS-1:0][FLIGHT_W-1:0] flight_r;
  logic [THREADS-1:0] retiring;
  logic [GAP_W-1:0] gap_r;
  logic [WAIT_W-1:0] wait_r;
  logic host_action;
  logic stall_r;
  logic [THREAD_W-1:0] watch_r;

  always_comb begin
    host_action = (i_enable != trace_on_r) || (i_mask != mask_r);
    for (int t = 0; t < THREADS; t++) begin
      retiring[t] = i_evt[t].retire || i_evt[t].trap;
      host_action = host_action || i_evt[t].start || i_evt[t].stop;
    end
  end

  always_ff @(posedge i_clk) begin
    stall_r <= i_stall;
    watch_r <= i_watch;
    mask_r <= i_mask;
    if (!i_rst_n) begin
      trace_on_r <= 1'b0;
      running_r <= '0;
      hold_seen_r <= '0;
      flight_r <= '0;
      gap_r <= '0;
      wait_r <= '0;
    end else begin
      trace_on_r <= i_enable;
      hold_seen_r <= hold;
      for (int t = 0; t < THREADS; t++) begin
        if (i_evt[t].start) running_r[t] <= 1'b1;
        if (i_evt[t].stop) running_r[t] <= 1'b0;

        // a trap flushes every younger instruction, also the one issued with it
        if (i_evt[t].trap) flight_r[t] <= '0;
        else flight_r[t] <= flight_r[t] + FLIGHT_W'(i_issue[t]) - FLIGHT_W'(retiring[t]);
      end
      if (host_action) gap_r <= GAP_W'(WRITE_GAP);
      else if (gap_r != '0) gap_r <= gap_r - 1'b1;
      if (!out_valid || i_ready) wait_r <= '0;
      else wait_r <= wait_r + 1'b1;
    end
  end

  // Input rules. A thread issues only while its own register of the hold is low, and it
  // retires or traps only what it issued. A stop comes once the thread has drained, and a
  // start only while it is stopped. The modes and the watched thread hold from reset. Host
  // actions come far enough apart that the records they form alone cannot fill a queue, and
  // the cluster merge takes the group's record within its round.
  logic inputs_ok;
  trc_evt_t e;

  always_comb begin
    if (!reset_seen_r) begin
      assume (!i_rst_n);
    end
    inputs_ok = int'(i_watch) < THREADS;
    if (reset_seen_r) begin
      inputs_ok = inputs_ok && (i_watch == watch_r) && (!i_rst_n || i_stall == stall_r);
      if (i_rst_n && host_action) begin
        inputs_ok = inputs_ok && (gap_r == '0);
      end
      // a new trace starts only once the last one has drained
      if (i_rst_n && i_enable && !trace_on_r) begin
        inputs_ok = inputs_ok && (queue_valid == '0) && !out_valid;
      end
      if (i_rst_n && out_valid && int'(wait_r) + 1 >= int'(READY_GAP)) begin
        inputs_ok = inputs_ok && i_ready;
      end
    end
    for (int t = 0; t < THREADS; t++) begin
      e = i_evt[t];
      inputs_ok = inputs_ok && (int'(e.retire) + int'(e.trap) + int'(e.start) + int'(e.stop) <= 1)
        && (!e.taken || e.retire) && (!e.mret || e.retire) && !(e.taken && e.mret);
      if (reset_seen_r) begin
        inputs_ok = inputs_ok && (!retiring[t] || (running_r[t] && flight_r[t] != '0))
          && (!e.start || !running_r[t])
          && (!e.stop || (running_r[t] && flight_r[t] == '0 && !i_issue[t]))
          && (!i_issue[t] || (running_r[t] && !e.stop && !e.trap && !hold_seen_r[t]))
          && (int'(flight_r[t]) + int'(i_issue[t]) - int'(retiring[t]) <= int'(INFLIGHT));
      end
    end
  end

  m_inputs :
  assume property (@(posedge i_clk) inputs_ok);

  // reference: the watched thread's records in, counted, and one at a time marked by the proof
  logic [SEQ_W-1:0] in_seq_r;
  logic [SEQ_W-1:0] out_seq_r;
  logic [SEQ_W-1:0] mark_seq_r;
  trc_rec_t mark_rec_r;
  logic marked_r;
  logic [PUSH_W-1:0] watch_push;
  logic take_mark;
  logic out_watched;

  assign watch_push = push_count[i_watch];
  assign take_mark = i_mark && !marked_r && (i_mark_slot < watch_push);
  assign out_watched = out_valid && i_ready && (out_rec.thread == tid_t'(i_watch));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_seq_r <= '0;
      out_seq_r <= '0;
      marked_r <= 1'b0;
    end else begin
      in_seq_r <= in_seq_r + SEQ_W'(watch_push);
      if (out_watched) out_seq_r <= out_seq_r + 1'b1;

      // the mark is freed once its record has left, so a long run marks again
      if (out_watched && marked_r && out_seq_r == mark_seq_r) marked_r <= 1'b0;
      if (take_mark) begin
        marked_r <= 1'b1;
        mark_seq_r <= in_seq_r + SEQ_W'(i_mark_slot);
        mark_rec_r <= push_rec[i_watch][i_mark_slot];
      end
    end
  end

  logic checking;
  logic any_lost;
  logic over_room;

  assign checking = reset_seen_r && i_rst_n;

  always_comb begin
    any_lost  = 1'b0;
    over_room = 1'b0;
    for (int t = 0; t < THREADS; t++) begin
      if (lost[t] != '0) any_lost = 1'b1;
      if (int'(push_count[t]) > int'(room[t])) over_room = 1'b1;
    end
  end

  // stall mode: no record is lost, and none is pushed beyond the queue's room
  a_no_loss :
  assert property (@(posedge i_clk) !checking || !i_stall || (!any_lost && !over_room));

  // the watched thread's records leave in the order they were pushed, each once
  a_order :
  assert property (@(posedge i_clk)
    !checking || !out_watched || !marked_r || (out_seq_r != mark_seq_r) || (out_rec == mark_rec_r));

  a_no_phantom :
  assert property (@(posedge i_clk) !checking || !out_watched || (out_seq_r != in_seq_r));

  // reach: a held thread whose queue takes more than four records past the hold level, and
  // a marked record that leaves
  c_held :
  cover property (@(posedge i_clk) checking && i_stall && (hold != '0));

  c_tight :
  cover property (@(posedge i_clk) checking && i_stall && (int'(room[i_watch]) + 4 < HOLD_ROOM));

  c_marked_out :
  cover property (@(posedge i_clk) checking && out_watched && marked_r && (out_seq_r == mark_seq_r));

endmodule
