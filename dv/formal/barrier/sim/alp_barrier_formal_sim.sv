module alp_barrier_formal_sim
  import alp_pkg::*, alp_cfg_pkg::*;
#(
    parameter int unsigned CYCLES       = 6000,
    parameter int unsigned WATCH_THREAD = 0,
    parameter int unsigned WATCH_BIT    = 0
);

  localparam int unsigned THREAD_W = $clog2(NUM_THREADS);
  localparam int unsigned BIT_W = $clog2(MBAR_W);

  logic                                clk;
  logic                                rst_n;
  logic [ NUM_THREADS-1:0]             enable;
  logic [NUM_BARRIERS-1:0]             scope;
  logic [ NUM_THREADS-1:0][MBAR_W-1:0] mbar;
  logic [      MBAR_W-1:0]             global_or;
  logic [    THREAD_W-1:0]             watch_thread;
  logic [       BIT_W-1:0]             watch_bit;

  alp_barrier_formal u_harness (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_thread_enable(enable),
      .i_scope        (scope),
      .i_mbar         (mbar),
      .i_global_or    (global_or),
      .i_watch_thread (watch_thread),
      .i_watch_bit    (watch_bit)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // enables change only in reset and always keep the watched thread
  function automatic logic [NUM_THREADS-1:0] draw_enables();
    logic [NUM_THREADS-1:0] map;
    map = ($urandom_range(0, 2) == 0) ? '1 : NUM_THREADS'({$urandom, $urandom});
    map[watch_thread] = 1'b1;
    return map;
  endfunction

  // Each barrier bit runs in rounds: every thread raises it, then drops it at a
  // random time, and once all are low the round ends after a short hold. A few
  // threads raise their bit again early, so that a release can be cut short.
  logic [MBAR_W-1:0] rising;
  int unsigned hold[MBAR_W];

  task automatic step_bits();
    logic low;
    for (int b = 0; b < MBAR_W; b++) begin
      low = 1'b1;
      for (int t = 0; t < NUM_THREADS; t++) begin
        if (enable[t] && mbar[t][b]) low = 1'b0;
      end
      if (rising[b]) begin
        for (int t = 0; t < NUM_THREADS; t++) begin
          if ($urandom_range(0, 99) < 40) mbar[t][b] = 1'b1;
        end
        if ($urandom_range(0, 99) < 15) rising[b] = 1'b0;
      end else if (low) begin
        if (hold[b] == 0) begin
          hold[b]   = $urandom_range(0, 6);
          rising[b] = (hold[b] == 0);
        end else begin
          hold[b]--;
          if (hold[b] == 0) rising[b] = 1'b1;
        end
      end else begin
        for (int t = 0; t < NUM_THREADS; t++) begin
          if (mbar[t][b] && $urandom_range(0, 99) < 12) mbar[t][b] = 1'b0;
          else if (!mbar[t][b] && $urandom_range(0, 999) < 3) mbar[t][b] = 1'b1;
        end
      end
    end
  endtask

  initial begin
    watch_thread = THREAD_W'(WATCH_THREAD % NUM_THREADS);
    watch_bit = BIT_W'(WATCH_BIT % MBAR_W);
    rst_n = 1'b0;
    enable = draw_enables();
    scope = '0;
    mbar = '0;
    global_or = '0;
    rising = '0;
    foreach (hold[b]) hold[b] = 0;
    repeat (3) @(negedge clk);
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      rst_n = ($urandom_range(0, 999) != 0);
      if (!rst_n) enable = draw_enables();
      // the watched barrier stays local; the others may be global
      if (cycle % 300 == 0) scope = NUM_BARRIERS'($urandom);
      scope[watch_bit[BIT_W-1:1]] = 1'b0;
      global_or = MBAR_W'($urandom) & MBAR_W'($urandom);
      step_bits();
      @(negedge clk);
    end
    finish_run();
  end

  // exercise counts
  int unsigned n_held;
  int unsigned n_release;
  int unsigned n_follow_set;
  int unsigned n_follow_clear;
  int unsigned n_reset;

  always @(posedge clk) begin
    if (u_harness.checking) begin
      if (u_harness.arrived && !u_harness.own_bit && !u_harness.seen) n_held++;
      if (u_harness.all_zero_r[1] && !u_harness.own_bit && !u_harness.own_prev_r &&
          !u_harness.own_prev2_r) begin
        n_release++;
      end
      if (u_harness.live_r[1] && u_harness.own_bit) begin
        if (u_harness.all_zero_r[1]) n_follow_clear++;
        else n_follow_set++;
      end
    end
    if (u_harness.reset_seen_r && !rst_n) n_reset++;
  end

  task automatic need(string name, int unsigned count);
    if (count == 0) $error("%s was never exercised", name);
    $display("  %s: %0d", name, count);
  endtask

  task automatic finish_run();
    $display("barrier %0d threads, watched thread %0d bit %0d, %0d cycles", NUM_THREADS,
             watch_thread, watch_bit, CYCLES);
    need("a_no_early_release (arrived, not all seen)", n_held);
    need("a_release (all low)", n_release);
    need("a_follow (OR set)", n_follow_set);
    need("a_follow (OR clear)", n_follow_clear);
    need("reset after start", n_reset);
    if (n_held && n_release && n_follow_set && n_follow_clear && n_reset) begin
      $display("PASS barrier_formal");
    end else begin
      $display("FAIL barrier_formal");
    end
    $finish;
  endtask

endmodule
