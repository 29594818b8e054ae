module alp_rr_arb_formal_sim #(
    parameter int unsigned N      = 4,
    parameter int unsigned WATCH  = 0,
    parameter int unsigned CYCLES = 4000
);

  localparam int unsigned IDX_W = (N > 1) ? $clog2(N) : 1;

  logic             clk;
  logic             rst_n;
  logic [    N-1:0] req;
  logic             advance;
  logic [IDX_W-1:0] watch;

  alp_rr_arb_formal #(
      .N(N)
  ) u_harness (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .i_req    (req),
      .i_advance(advance),
      .i_watch  (watch)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // stimulus; the watched input is held for the whole run, as the harness assumes
  int unsigned req_pct;

  initial begin
    rst_n = 1'b0;
    req = '0;
    advance = 1'b0;
    watch = IDX_W'(WATCH % N);
    repeat (3) @(negedge clk);
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      if (cycle % 250 == 0) req_pct = $urandom_range(30, 95);
      rst_n = ($urandom_range(0, 499) != 0);
      for (int i = 0; i < N; i++) req[i] = ($urandom_range(0, 99) < req_pct);
      advance = ($urandom_range(0, 99) < 70);
      @(negedge clk);
    end
    finish_run();
  end

  // exercise counts
  int unsigned n_grant;
  int unsigned n_contend;
  int unsigned n_idle;
  int unsigned n_wait;
  int unsigned n_wait_max;

  always @(posedge clk) begin
    if (u_harness.checking) begin
      if (u_harness.o_valid) n_grant++;
      if (u_harness.o_valid && $countones(req) > 1) n_contend++;
      if (req == '0) n_idle++;
      if (u_harness.waited_r != 0) n_wait++;
      if (int'(u_harness.waited_r) == N - 1) n_wait_max++;
    end
  end

  task automatic need(string name, int unsigned count);
    if (count == 0) $error("%s was never exercised", name);
    $display("  %s: %0d", name, count);
  endtask

  task automatic finish_run();
    $display("rr_arb N %0d, watched input %0d, %0d cycles", N, watch, CYCLES);
    need("a_onehot and a_grant_index (grant)", n_grant);
    need("a_grant_requested (contention)", n_contend);
    need("a_grant_when_request (no request)", n_idle);
    need("a_bounded_wait (waiting)", n_wait);
    need("a_bounded_wait (N - 1 waits)", n_wait_max);
    if (n_grant && n_contend && n_idle && n_wait && n_wait_max) $display("PASS rr_arb_formal");
    else $display("FAIL rr_arb_formal");
    $finish;
  endtask

endmodule
