module alp_barrier_tb
  import alp_pkg::*, alp_cfg_pkg::*;
;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  logic [NUM_THREADS-1:0] enable;
  logic [NUM_BARRIERS-1:0] scope;
  logic [NUM_THREADS-1:0][MBAR_W-1:0] mbar;
  logic [NUM_THREADS-1:0][MBAR_W-1:0] view;
  logic [MBAR_W-1:0] cluster_or;
  logic [MBAR_W-1:0] global_or;

  alp_barrier u_barrier (
    .i_clk(clk),
    .i_rst_n(rst_n),
    .i_thread_enable(enable),
    .i_scope(scope),
    .i_mbar(mbar),
    .o_mbar_view(view),
    .o_cluster_or(cluster_or),
    .i_global_or(global_or)
  );

  int errors = 0;
  int checks = 0;
  longint cycle = 0;

  always @(posedge clk) begin
    cycle++;
  end

  task automatic fail(string msg);
    errors++;
    if (errors <= 20) begin
      $display("FAIL cycle %0d: %s", cycle, msg);
    end
  endtask

  // Thread model of the two-phase protocol on barrier k: arrive by clearing the current bit and
  // setting the next one in one write, then poll the held view of the current bit until it
  // reads 0. Threads only write and read on the falling edge, so the register value changes
  // in the cycle that follows, as after a CSR write.
  int arrivals[NUM_THREADS];
  int passes  [NUM_THREADS];
  int poll_gap[NUM_THREADS];

  task automatic run_thread(input int t, input int k, input int rounds, input int max_work);
    int phase;
    phase = 0;
    for (int n = 0; n < rounds; n++) begin
      int cur;
      int nxt;
      cur = 2 * k + phase;
      nxt = 2 * k + 1 - phase;
      repeat ($urandom % (max_work + 1)) @(negedge clk);
      @(negedge clk);
      mbar[t][cur] = 1'b0;
      mbar[t][nxt] = 1'b1;
      arrivals[t]++;
      do begin
        repeat (poll_gap[t]) @(negedge clk);
      end while (view[t][cur]);
      // nobody passes phase n before every enabled participant has arrived at it
      for (int o = 0; o < NUM_THREADS; o++) begin
        checks++;
        if (enable[o] && arrivals[o] < n + 1) begin
          fail($sformatf("thread %0d passed round %0d before thread %0d arrived", t, n, o));
        end
      end
      passes[t]++;
      phase = 1 - phase;
    end
  endtask

  task automatic preset(input logic [MBAR_W-1:0] value);
    @(negedge clk);
    for (int t = 0; t < NUM_THREADS; t++) begin
      mbar[t] = value;
      arrivals[t] = 0;
      passes[t] = 0;
    end
    repeat (4) @(negedge clk);
  endtask

  task automatic run_protocol(input string name, input int k, input int rounds,
                              input int slow_thread, input int slow_gap);
    longint start;
    start = cycle;
    for (int t = 0; t < NUM_THREADS; t++) begin
      poll_gap[t] = (t == slow_thread) ? slow_gap : 1;
    end
    fork
      begin
        for (int t = 0; t < NUM_THREADS; t++) begin
          automatic int tt = t;
          if (enable[t]) begin
            fork
              run_thread(tt, k, rounds, (tt == slow_thread) ? 2 : 20);
            join_none
          end
        end
        wait fork;
      end
      begin
        repeat (rounds * 400 + 1000) @(negedge clk);
        fail($sformatf("%s: threads still waiting", name));
      end
    join_any
    disable fork;
    for (int t = 0; t < NUM_THREADS; t++) begin
      if (enable[t] && passes[t] != rounds) begin
        fail($sformatf("%s: thread %0d passed %0d of %0d rounds", name, t, passes[t], rounds));
      end
    end
    $display("  %s: %0d rounds in %0d cycles", name, rounds, cycle - start);
  endtask

  // last arrival to release, seen by every thread's read
  task automatic release_timing(input int k);
    int last;
    int seen;
    last = $urandom % NUM_THREADS;
    @(negedge clk);
    for (int t = 0; t < NUM_THREADS; t++) begin
      mbar[t] = '0;
      mbar[t][2*k] = 1'b1;
    end
    repeat (4) @(negedge clk);
    for (int t = 0; t < NUM_THREADS; t++) begin
      if (t != last) begin
        mbar[t][2*k]   = 1'b0;
        mbar[t][2*k+1] = 1'b1;
      end
    end
    repeat (5) @(negedge clk);
    mbar[last][2*k] = 1'b0;
    mbar[last][2*k+1] = 1'b1;
    seen = -1;
    for (int c = 0; c < 6; c++) begin
      logic all_released;
      all_released = 1'b1;
      for (int t = 0; t < NUM_THREADS; t++) begin
        if (view[t][2*k]) begin
          all_released = 1'b0;
        end
      end
      if (all_released && seen < 0) begin
        seen = c;
      end
      @(negedge clk);
    end
    checks++;
    // the value changes in cycle 0, which is the cycle after the CSR write
    if (seen != 1) begin
      fail($sformatf("barrier %0d released %0d cycles after the mbar change, expected 1", k, seen));
    end else begin
      $display("  barrier %0d: release seen 2 cycles after the last write", k);
    end
  endtask

  initial begin
    enable = '1;
    scope = '0;
    global_or = '0;
    mbar = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    $display("reset");
    for (int t = 0; t < NUM_THREADS; t++) begin
      checks++;
      if (view[t] != '0) begin
        fail($sformatf("thread %0d reads %02x after reset", t, view[t]));
      end
    end

    $display("release timing");
    for (int k = 0; k < NUM_BARRIERS; k++) begin
      release_timing(k);
    end

    $display("protocol");
    preset(8'h55);
    run_protocol("all threads", 0, 40, -1, 1);
    preset(8'h55);
    run_protocol("stalled thread", 1, 30, 5, 37);

    // a disabled quad's threads hold their bits and are ignored
    $display("disabled threads");
    enable = '1;
    enable[THREADS_PER_QUAD+:THREADS_PER_QUAD] = '0;
    preset(8'h55);
    run_protocol("one quad disabled", 2, 20, NUM_THREADS - 1, 23);
    enable = '1;

    // scope: a global barrier follows the tree's OR, a local one ignores it
    $display("scope");
    preset(8'h00);
    scope = 4'b0100;
    @(negedge clk);
    global_or = 8'h30;
    repeat (3) @(negedge clk);
    for (int t = 0; t < NUM_THREADS; t++) begin
      checks++;
      mbar[t][4] = 1'b1;
      mbar[t][0] = 1'b1;
    end
    repeat (3) @(negedge clk);
    for (int t = 0; t < NUM_THREADS; t++) begin
      checks++;
      if (view[t][4] != 1'b1 || view[t][0] != 1'b1) begin
        fail($sformatf("thread %0d scope view %02x", t, view[t]));
      end
    end
    for (int t = 0; t < NUM_THREADS; t++) begin
      mbar[t][4] = 1'b0;
      mbar[t][0] = 1'b0;
    end
    repeat (4) @(negedge clk);
    for (int t = 0; t < NUM_THREADS; t++) begin
      checks++;
      if (view[t][4] != 1'b1 || view[t][0] != 1'b0) begin
        fail($sformatf("thread %0d held global bit: view %02x", t, view[t]));
      end
    end
    global_or = 8'h00;
    @(negedge clk);
    for (int t = 0; t < NUM_THREADS; t++) begin
      checks++;
      if (view[t][4] != 1'b0) begin
        fail($sformatf("thread %0d global release not seen", t));
      end
    end
    global_or = 8'h10;
    @(negedge clk);
    for (int t = 0; t < NUM_THREADS; t++) begin
      checks++;
      if (view[t][4] != 1'b0) begin
        fail($sformatf("thread %0d held bit read 1 again before its own write", t));
      end
    end

    $display("barrier: %0d checks, %0d errors", checks, errors);
    if (errors == 0) begin
      $display("PASS barrier");
    end else begin
      $display("FAIL barrier");
      $fatal(1);
    end
    $finish;
  end

endmodule
