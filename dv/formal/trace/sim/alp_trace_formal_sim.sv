module alp_trace_formal_sim
  import alp_pkg::*;
#(
    parameter int unsigned CYCLES  = 20000,
    parameter int unsigned THREADS = 2,
    parameter int unsigned WATCH   = 0,
    parameter bit          STALL   = 1'b1
);

  localparam int unsigned PUSH_MAX = 4;
  localparam int unsigned PUSH_W = $clog2(PUSH_MAX + 1);
  localparam int unsigned THREAD_W = (THREADS > 1) ? $clog2(THREADS) : 1;
  localparam int unsigned INFLIGHT = 4;

  logic                            clk;
  logic                            rst_n;
  trc_evt_t    [ THREADS-1:0]      evt;
  logic        [ THREADS-1:0]      issue;
  logic                            enable;
  logic        [ THREADS-1:0]      mask;
  logic                            stall;
  logic                            ready;
  logic        [THREAD_W-1:0]      watch;
  logic                            mark;
  logic        [  PUSH_W-1:0]      mark_slot;

  alp_trace_formal #(
      .THREADS (THREADS),
      .INFLIGHT(INFLIGHT)
  ) u_harness (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_evt      (evt),
      .i_issue    (issue),
      .i_enable   (enable),
      .i_mask     (mask),
      .i_stall    (stall),
      .i_ready    (ready),
      .i_watch    (watch),
      .i_mark     (mark),
      .i_mark_slot(mark_slot)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Every thread follows the harness rules: events only for what it issued, nothing issued
  // with a trap, a stop once drained, starts and stops as host actions, and issue only while
  // the thread's register of the hold is low. The retiring count is read after the events
  // are set, because it depends on them.
  task automatic drive_threads();
    trc_evt_t e;
    int r;
    for (int t = 0; t < int'(THREADS); t++) begin
      e = '0;
      r = $urandom_range(0, 99);
      if (u_harness.running_r[t] && u_harness.flight_r[t] != 0 && r < 70) begin
        if ($urandom_range(0, 99) < 4) begin
          e.trap = 1'b1;
          e.cause_irq = 1'($urandom_range(0, 1));
          e.cause_code = 6'($urandom_range(0, 11));
        end else begin
          e.retire = 1'b1;
          r = $urandom_range(0, 99);
          e.taken = (r < 35);
          e.mret = (r >= 35 && r < 40);
        end
        e.epc = TRACE_TARGET_W'($urandom);
        e.target = TRACE_TARGET_W'($urandom);
      end else if (!u_harness.running_r[t] && u_harness.gap_r == 0 && r < 8) begin
        e.start = 1'b1;
        e.target = TRACE_TARGET_W'($urandom);
      end else if (u_harness.running_r[t] && u_harness.flight_r[t] == 0 && u_harness.gap_r == 0 &&
                   r < 2) begin
        e.stop = 1'b1;
      end
      evt[t] = e;
    end
    issue = '0;
    #1;
    for (int t = 0; t < int'(THREADS); t++) begin
      if (u_harness.running_r[t] && !evt[t].stop && !evt[t].trap && !u_harness.hold_seen_r[t] &&
          int'(u_harness.flight_r[t]) - int'(u_harness.retiring[t]) < int'(INFLIGHT) &&
          $urandom_range(0, 99) < 85) begin
        issue[t] = 1'b1;
      end
    end
  endtask

  initial begin
    watch = THREAD_W'(WATCH % THREADS);
    stall = STALL;
    rst_n = 1'b0;
    evt = '0;
    issue = '0;
    enable = 1'b0;
    mask = '0;
    ready = 1'b0;
    mark = 1'b0;
    mark_slot = '0;
    repeat (3) @(negedge clk);
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      rst_n = ($urandom_range(0, 1999) != 0);
      if (u_harness.gap_r == 0 && $urandom_range(0, 99) < 3) begin
        if ($urandom_range(0, 3) == 0) begin
          if (enable || (u_harness.queue_valid == '0 && !u_harness.out_valid)) enable = !enable;
        end
        else mask = THREADS'($urandom);
      end
      // drop mode takes fewer records, so that the queues overflow
      ready = ($urandom_range(0, 99) < (STALL ? 60 : 20)) ||
          (u_harness.out_valid && u_harness.wait_r + 1 >= u_harness.READY_GAP);
      mark = ($urandom_range(0, 99) < 5);
      mark_slot = PUSH_W'($urandom_range(0, PUSH_MAX - 1));
      drive_threads();
      @(negedge clk);
    end
    finish_run();
  end

  // full reference: every pushed record of every thread, in order
  trc_rec_t pushed[THREADS][$];
  trc_rec_t head;
  logic head_valid;
  logic out_fire;

  assign out_fire = u_harness.out_valid && ready;

  always_comb begin
    head = '0;
    head_valid = 1'b0;
    if (int'(u_harness.out_rec.thread) < int'(THREADS) &&
        pushed[u_harness.out_rec.thread].size() != 0) begin
      head = pushed[u_harness.out_rec.thread][0];
      head_valid = 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int t = 0; t < int'(THREADS); t++) pushed[t].delete();
    end else begin
      if (out_fire && head_valid) void'(pushed[u_harness.out_rec.thread].pop_front());
      for (int t = 0; t < int'(THREADS); t++) begin
        for (int s = 0; s < int'(u_harness.push_count[t]); s++) begin
          pushed[t].push_back(u_harness.push_rec[t][s]);
        end
      end
    end
  end

  // the two properties over every record, not only the marked one
  a_sim_order :
  assert property (@(posedge clk) disable iff (!rst_n || !u_harness.reset_seen_r)
    out_fire |-> head_valid && (u_harness.out_rec == head));

  a_sim_no_loss :
  assert property (@(posedge clk) disable iff (!rst_n || !u_harness.reset_seen_r)
    stall |-> !u_harness.any_lost && !u_harness.over_room);

  // exercise counts
  int unsigned n_held;
  int unsigned n_low_room;
  int min_room = 99;
  int unsigned n_marked;
  int unsigned n_out;
  int unsigned n_multi;
  int unsigned n_lost;
  int unsigned n_reset;

  always @(posedge clk) begin
    if (u_harness.checking) begin
      if (u_harness.hold != '0) n_held++;
      for (int t = 0; t < int'(THREADS); t++) begin
        if (int'(u_harness.room[t]) < 12) n_low_room++;
        if (int'(u_harness.room[t]) < min_room) min_room = u_harness.room[t];
        if (u_harness.push_count[t] > 1) n_multi++;
      end
      if (u_harness.out_watched && u_harness.marked_r &&
          u_harness.out_seq_r == u_harness.mark_seq_r) begin
        n_marked++;
      end
      if (out_fire) n_out++;
      if (u_harness.any_lost) n_lost++;
    end
    if (u_harness.reset_seen_r && !rst_n) n_reset++;
  end

  task automatic need(string name, int unsigned count);
    if (count == 0) $error("%s was never exercised", name);
    $display("  %s: %0d", name, count);
  endtask

  task automatic finish_run();
    bit ok;
    $display("trace %0d threads, %s mode, watched thread %0d, %0d cycles", THREADS,
             STALL ? "stall" : "drop", watch, CYCLES);
    need("records out", n_out);
    need("a_order (marked record out)", n_marked);
    need("several records in one cycle", n_multi);
    need("reset after start", n_reset);
    ok = n_out && n_marked && n_multi && n_reset;
    if (STALL) begin
      need("a_no_loss (held)", n_held);
      need("a_no_loss (room below the hold level of 12)", n_low_room);
      $display("  least room: %0d", min_room);
      ok = ok && n_held && n_low_room;
    end else begin
      need("records lost in drop mode", n_lost);
      ok = ok && n_lost;
    end
    if (ok) $display("PASS trace_formal");
    else $display("FAIL trace_formal");
    $finish;
  endtask

endmodule
