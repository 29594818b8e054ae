module alp_switch_rsp_formal_sim
  import alp_pkg::*, alp_cfg_pkg::*;
#(
    parameter int unsigned CYCLES    = 6000,
    parameter bit          LIVE      = 1'b0,
    parameter int unsigned STALL     = 1,
    parameter int unsigned DELIVER   = 12,
    parameter int unsigned WATCH_SRC = 0,
    parameter int unsigned WATCH_DST = 0
);

  localparam int unsigned SOURCES = NUM_SLICES + 2;
  localparam int unsigned SRC_W = $clog2(SOURCES);
  localparam int unsigned DESTS = NUM_THREADS + 1;
  localparam int unsigned DEST_W = $clog2(DESTS);
  localparam int unsigned S_MEG = NUM_SLICES + 1;
  localparam int unsigned MESH_DEST = NUM_THREADS;

  logic               clk;
  logic               rst_n;
  logic [SOURCES-1:0] src_valid;
  src_t [SOURCES-1:0] src_dst;
  logic               min_rsp_ready;
  logic [  SRC_W-1:0] watch_src;
  logic [ DEST_W-1:0] watch_dst;
  logic               mark;

  alp_switch_rsp_formal #(
      .LIVE   (LIVE),
      .STALL  (STALL),
      .DELIVER(DELIVER)
  ) u_harness (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_src_valid    (src_valid),
      .i_src_dst      (src_dst),
      .i_min_rsp_ready(min_rsp_ready),
      .i_watch_src    (watch_src),
      .i_watch_dst    (watch_dst),
      .i_mark         (mark)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  function automatic src_t dest_to(int dest);
    src_t dst;
    dst = '0;
    if (dest == MESH_DEST) begin
      dst.mesh = 1'b1;
      dst.cluster = CLUSTER_W'($urandom);
      dst.id = TID_W'($urandom);
    end else begin
      dst.id = TID_W'(dest);
    end
    return dst;
  endfunction

  // a random destination, the watched one half of the time for the watched source
  function automatic src_t draw_dest(int source);
    if (source == int'(watch_src) && $urandom_range(0, 1) == 0) return dest_to(int'(watch_dst));
    if (source != S_MEG && $urandom_range(0, 4) == 0) return dest_to(MESH_DEST);
    return dest_to($urandom_range(0, NUM_THREADS - 1));
  endfunction

  int send_pct;
  int ready_pct;

  task automatic drive();
    for (int s = 0; s < SOURCES; s++) begin
      src_valid[s] = ($urandom_range(0, 99) < send_pct);
      src_dst[s] = draw_dest(s);
    end
    // the stall count is from the last edge, as the assumption reads it
    min_rsp_ready = ($urandom_range(0, 99) < ready_pct);
    mark = ($urandom_range(0, 99) < 5);
    if (LIVE && int'(u_harness.stall_r) >= STALL) min_rsp_ready = 1'b1;
  endtask

  // Slices answer here without switched requests, which the proof allows but the switch's
  // own checks of the answer count do not, so those checks are turned off.
  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_owed_off
    initial begin
      $assertoff(0, u_harness.u_switch.g_slice_checks[s].a_owed_range);
      $assertoff(0, u_harness.u_switch.g_slice_checks[s].a_owed_answered);
      $assertoff(0, u_harness.u_switch.g_slice_checks[s].a_slice_never_held);
    end
  end

  initial begin
    watch_src = SRC_W'(WATCH_SRC);
    watch_dst = DEST_W'(WATCH_DST);
    rst_n = 1'b0;
    src_valid = '0;
    src_dst = '0;
    min_rsp_ready = 1'b1;
    mark = 1'b0;
    repeat (3) @(negedge clk);
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      if (cycle % 250 == 0) begin
        send_pct = $urandom_range(10, 100);
        ready_pct = $urandom_range(10, 100);
      end
      rst_n = ($urandom_range(0, 499) != 0);
      drive();
      @(negedge clk);
    end
    finish_run();
  end

  // exercise counts
  int unsigned n_rsp;
  int unsigned n_lrsp;
  int unsigned n_min_rsp;
  int unsigned n_own;
  int unsigned n_arrive;
  int unsigned n_first;
  int unsigned n_second;
  int unsigned n_queued;
  int unsigned n_age;
  int unsigned n_stall;
  int unsigned n_reset;

  always @(posedge clk) begin
    if (u_harness.checking) begin
      if (u_harness.o_rsp_valid != '0) n_rsp++;
      if (u_harness.o_lrsp_valid != '0) n_lrsp++;
      if (u_harness.o_min_rsp_valid) n_min_rsp++;
      if (u_harness.o_min_rsp_valid && !min_rsp_ready) n_stall++;
      if (u_harness.watch_own && u_harness.watch_take) n_own++;
      if (!u_harness.watch_own && u_harness.arrive) n_arrive++;
      if (u_harness.arrive && u_harness.arrive_mark == u_harness.MARK_FIRST) n_first++;
      if (u_harness.arrive && u_harness.arrive_mark == u_harness.MARK_SECOND) n_second++;
      if (u_harness.size_r > 1) n_queued++;
      if (u_harness.age_r > 1) n_age++;
    end
    if (u_harness.reset_seen_r && !rst_n) n_reset++;
  end

  task automatic need(string name, int unsigned count);
    if (count == 0) $error("%s was never exercised", name);
    $display("  %s: %0d", name, count);
  endtask

  task automatic finish_run();
    bit own;
    bit ok;
    own = (int'(watch_dst) != MESH_DEST) && (int'(watch_src) == int'(watch_dst) / THREADS_PER_QUAD);
    $display("switch responses, live %0d, watch source %0d to destination %0d, %0d cycles", LIVE,
             watch_src, watch_dst, CYCLES);
    need("reset after start", n_reset);
    need("mesh ingress stalled", n_stall);
    ok = (n_reset != 0) && (n_stall != 0);
    if (!LIVE) begin
      need("a_rsp_dest and a_rsp_not_own", n_rsp);
      need("a_lrsp_dest", n_lrsp);
      need("a_min_rsp_dest", n_min_rsp);
      ok = ok && (n_rsp != 0) && (n_lrsp != 0) && (n_min_rsp != 0);
      if (own) begin
        need("a_own_same_cycle and a_own_payload", n_own);
        ok = ok && (n_own != 0);
      end else begin
        need("a_no_phantom", n_arrive);
        need("a_no_phantom (first mark)", n_first);
        need("a_order (second mark)", n_second);
        need("a_in_flight (two or more queued)", n_queued);
        ok = ok && (n_arrive != 0) && (n_first != 0) && (n_second != 0) && (n_queued != 0);
      end
    end else begin
      need("a_deliver (responses in flight)", n_age);
      ok = ok && (n_age != 0);
    end
    if (ok) $display("PASS switch_rsp_formal");
    else $display("FAIL switch_rsp_formal");
    $finish;
  endtask

endmodule
