module alp_switch_rsp_src_formal_sim
  import alp_pkg::*, alp_cfg_pkg::*;
#(
    parameter int unsigned CYCLES = 6000,
    parameter int unsigned DESTS  = NUM_QUADS + 1,
    parameter int unsigned DEPTH  = 2,
    parameter int unsigned WATCH  = 0
);

  localparam int unsigned DEST_W = $clog2(DESTS);

  logic              clk;
  logic              rst_n;
  logic              valid;
  logic [DEST_W-1:0] dest;
  logic              mark;
  logic [ DESTS-1:0] credit;
  logic [DEST_W-1:0] watch;

  alp_switch_rsp_src_formal #(
      .DESTS(DESTS),
      .DEPTH(DEPTH)
  ) u_harness (
      .i_clk   (clk),
      .i_rst_n (rst_n),
      .i_valid (valid),
      .i_dest  (dest),
      .i_mark  (mark),
      .i_credit(credit),
      .i_watch (watch)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  int send_pct;
  int credit_pct;
  bit slow;

  task automatic drive();
    valid = ($urandom_range(0, 99) < send_pct);
    dest = ($urandom_range(0, 2) == 0) ? watch : DEST_W'($urandom_range(0, DESTS - 1));
    mark = ($urandom_range(0, 99) < 10);
    // the held counts are from the last edge, as the assumption reads them
    for (int d = 0; d < DESTS; d++) begin
      credit[d] = (u_harness.held_r[d] != '0) && ($urandom_range(0, 99) < credit_pct);
      // the watched destination is slow at times, so that its queue fills
      if (d == int'(watch) && slow) credit[d] = credit[d] && ($urandom_range(0, 9) == 0);
    end
  endtask

  initial begin
    watch = DEST_W'(WATCH % DESTS);
    rst_n = 1'b0;
    valid = 1'b0;
    dest = '0;
    mark = 1'b0;
    credit = '0;
    repeat (3) @(negedge clk);
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      if (cycle % 200 == 0) begin
        send_pct = $urandom_range(10, 100);
        credit_pct = $urandom_range(5, 100);
        slow = $urandom_range(0, 1);
      end
      rst_n = ($urandom_range(0, 299) != 0);
      drive();
      @(negedge clk);
    end
    finish_run();
  end

  // exercise counts
  int unsigned n_sent;
  int unsigned n_full;
  int unsigned n_first;
  int unsigned n_second;
  int unsigned n_queued;
  int unsigned n_reset;

  always @(posedge clk) begin
    if (u_harness.checking) begin
      if (u_harness.o_valid != '0) n_sent++;
      for (int d = 0; d < DESTS; d++) begin
        if (u_harness.held_r[d] == 2 && credit[d] && u_harness.o_valid[d]) n_full++;
      end
      if (u_harness.o_valid[u_harness.watch_r] && u_harness.out_mark == u_harness.MARK_FIRST) n_first++;
      if (u_harness.o_valid[u_harness.watch_r] && u_harness.out_mark == u_harness.MARK_SECOND) n_second++;
      if (!u_harness.o_ready && u_harness.queued_r > 1) n_queued++;
    end
    if (u_harness.reset_seen_r && !rst_n) n_reset++;
  end

  task automatic need(string name, int unsigned count);
    if (count == 0) $error("%s was never exercised", name);
    $display("  %s: %0d", name, count);
  endtask

  task automatic finish_run();
    $display("switch response source, %0d destinations, depth %0d, watch %0d, %0d cycles", DESTS, DEPTH,
             watch, CYCLES);
    need("a_src_route", n_sent);
    need("a_src_room (send on a returning credit)", n_full);
    need("a_src_no_phantom (first mark)", n_first);
    need("a_src_order (second mark)", n_second);
    need("a_src_in_flight (queue full, watched ones in it)", n_queued);
    need("reset after start", n_reset);
    if (n_sent && n_full && n_first && n_second && n_queued && n_reset) $display("PASS switch_rsp_src_formal");
    else $display("FAIL switch_rsp_src_formal");
    $finish;
  endtask

endmodule
