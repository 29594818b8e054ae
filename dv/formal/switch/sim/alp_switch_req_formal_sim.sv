module alp_switch_req_formal_sim
  import alp_pkg::*, alp_cfg_pkg::*;
#(
    parameter int unsigned CYCLES    = 6000,
    parameter int unsigned CHECK     = 0,
    parameter int unsigned STALL     = 1,
    parameter int unsigned WAIT      = 24,
    parameter int unsigned DELIVER   = 16,
    parameter int unsigned WATCH_SRC = 0,
    parameter int unsigned WATCH_TGT = 0
);

  localparam int unsigned SOURCES = NUM_THREADS + 1;
  localparam int unsigned SRC_W = $clog2(SOURCES);
  localparam int unsigned TARGETS = NUM_SLICES + 2;
  localparam int unsigned TIDX_W = $clog2(TARGETS);
  localparam int unsigned MESH_SRC = NUM_THREADS;

  logic                   clk;
  logic                   rst_n;
  logic [NUM_THREADS-1:0] req_valid;
  tgt_t [NUM_THREADS-1:0] req_tgt;
  logic [NUM_THREADS-1:0] req_kill;
  logic                   min_req_valid;
  tgt_t                   min_req_tgt;
  logic [    TARGETS-1:0] tgt_ready;
  logic [ NUM_SLICES-1:0] ans_valid;
  logic [      SRC_W-1:0] watch_src;
  logic [     TIDX_W-1:0] watch_tgt;

  alp_switch_req_formal #(
      .CHECK  (CHECK),
      .STALL  (STALL),
      .DELIVER(DELIVER),
      .WAIT   (WAIT)
  ) u_harness (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_req_valid    (req_valid),
      .i_req_tgt      (req_tgt),
      .i_req_kill     (req_kill),
      .i_min_req_valid(min_req_valid),
      .i_min_req_tgt  (min_req_tgt),
      .i_tgt_ready    (tgt_ready),
      .i_ans_valid    (ans_valid),
      .i_watch_src    (watch_src),
      .i_watch_tgt    (watch_tgt)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  function automatic tgt_t target_of(int index);
    if (index == NUM_SLICES) return TGT_CTRL;
    if (index == NUM_SLICES + 1) return TGT_MESH;
    return tgt_t'(index);
  endfunction

  // a random legal target, the watched one half of the time for the watched source
  function automatic tgt_t draw_target(int source);
    int index;
    if (source == int'(watch_src) && $urandom_range(0, 1) == 0) return target_of(int'(watch_tgt));
    index = $urandom_range(0, (source == MESH_SRC) ? TARGETS - 2 : TARGETS - 1);
    return target_of(index);
  endfunction

  int req_pct;
  int ready_pct;
  int ans_pct;
  int kill_pct;

  task automatic drive();
    bit hold;
    // the harness state below is from the last edge, as the assumptions read it
    hold = (CHECK != 0) && u_harness.watch_wait_r;
    for (int t = 0; t < NUM_THREADS; t++) begin
      if (hold && t == int'(watch_src)) begin
        req_valid[t] = 1'b1;
      end else begin
        req_valid[t] = ($urandom_range(0, 99) < req_pct);
        req_tgt[t] = draw_target(t);
      end
      req_kill[t] = u_harness.hs_r[t] && ($urandom_range(0, 99) < kill_pct);
    end
    if (hold && int'(watch_src) == MESH_SRC) begin
      min_req_valid = 1'b1;
    end else begin
      min_req_valid = ($urandom_range(0, 99) < req_pct);
      min_req_tgt = draw_target(MESH_SRC);
    end
    for (int x = 0; x < TARGETS; x++) begin
      tgt_ready[x] = ($urandom_range(0, 99) < ready_pct);
      if (CHECK == 2 && int'(u_harness.stall_r[x]) >= STALL) tgt_ready[x] = 1'b1;
    end
    for (int s = 0; s < NUM_SLICES; s++) begin
      if (CHECK == 0) begin
        ans_valid[s] = (u_harness.owed_r[s] != '0) && ($urandom_range(0, 99) < ans_pct);
      end else begin
        ans_valid[s] = (u_harness.owed_r[s] != '0);
      end
    end
  endtask

  initial begin
    watch_src = SRC_W'(WATCH_SRC);
    watch_tgt = TIDX_W'(WATCH_TGT);
    rst_n = 1'b0;
    req_valid = '0;
    req_tgt = '0;
    req_kill = '0;
    min_req_valid = 1'b0;
    min_req_tgt = '0;
    tgt_ready = '0;
    ans_valid = '0;
    repeat (3) @(negedge clk);
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      if (cycle % 250 == 0) begin
        req_pct = $urandom_range(10, 90);
        ready_pct = $urandom_range(20, 100);
        ans_pct = $urandom_range(10, 100);
        kill_pct = $urandom_range(0, 40);
      end
      rst_n = ($urandom_range(0, 1999) != 0);
      drive();
      @(negedge clk);
    end
    finish_run();
  end

  // exercise counts
  int unsigned n_route;
  int unsigned n_arrive;
  int unsigned n_queued;
  int unsigned n_direct;
  int unsigned n_direct_kill;
  int unsigned n_switched_kill;
  int unsigned n_answer;
  int unsigned n_tracked;
  int unsigned n_wait;
  int unsigned n_age;
  int unsigned n_reset;

  always @(posedge clk) begin
    if (u_harness.checking) begin
      if (u_harness.tgt_valid != '0) n_route++;
      if (u_harness.arrive && !u_harness.watch_direct) n_arrive++;
      if (u_harness.size_r > 1) n_queued++;
      if (u_harness.watch_direct && u_harness.watch_hs) n_direct++;
      if (u_harness.watch_direct && u_harness.direct_last_r && u_harness.watch_kill) n_direct_kill++;
      if (!u_harness.watch_direct && u_harness.direct_last_r && u_harness.watch_kill) n_switched_kill++;
      if (u_harness.i_ans_valid != '0) n_answer++;
      if (u_harness.track_r && u_harness.track_other) n_tracked++;
      if (u_harness.wait_r > 1) n_wait++;
      if (u_harness.age_r > 1) n_age++;
    end
    if (u_harness.reset_seen_r && !rst_n) n_reset++;
  end

  task automatic need(string name, int unsigned count);
    if (count == 0) $error("%s was never exercised", name);
    $display("  %s: %0d", name, count);
  endtask

  task automatic finish_run();
    bit direct;
    bit ok;
    direct = (int'(watch_src) != MESH_SRC) && (int'(watch_src) / THREADS_PER_QUAD == int'(watch_tgt));
    $display("switch requests, check %0d, watch source %0d to target %0d, %0d cycles", CHECK, watch_src,
             watch_tgt, CYCLES);
    need("reset after start", n_reset);
    ok = (n_reset != 0);
    if (CHECK == 0) begin
      need("a_route", n_route);
      need("a_answer_taken", n_answer);
      ok = ok && (n_route != 0) && (n_answer != 0);
      if (direct) begin
        need("a_direct_same_cycle and a_direct_payload", n_direct);
        need("a_direct_kill", n_direct_kill);
        ok = ok && (n_direct != 0) && (n_direct_kill != 0);
      end else begin
        need("a_no_phantom and a_order", n_arrive);
        need("a_in_flight (two or more queued)", n_queued);
        ok = ok && (n_arrive != 0) && (n_queued != 0);
        if (int'(watch_src) != MESH_SRC && int'(watch_tgt) < NUM_SLICES) begin
          need("a_kill_only_direct", n_switched_kill);
          ok = ok && (n_switched_kill != 0);
        end
      end
    end else if (CHECK == 1) begin
      need("a_reach (grants to others while tracked)", n_tracked);
      ok = ok && (n_tracked != 0);
    end else begin
      need("a_wait (waiting requests)", n_wait);
      need("a_deliver (requests in flight)", n_age);
      ok = ok && (n_wait != 0) && (n_age != 0);
    end
    if (ok) $display("PASS switch_req_formal");
    else $display("FAIL switch_req_formal");
    $finish;
  endtask

endmodule
