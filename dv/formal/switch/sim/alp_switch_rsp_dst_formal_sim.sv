module alp_switch_rsp_dst_formal_sim
  import alp_pkg::*, alp_cfg_pkg::*;
#(
    parameter int unsigned CYCLES    = 6000,
    parameter int unsigned SOURCES   = NUM_SLICES + 2,
    parameter int unsigned OUTPUTS   = THREADS_PER_QUAD,
    parameter int unsigned WATCH_SRC = 0,
    parameter int unsigned WATCH_OUT = 0
);

  localparam int unsigned SRC_W = $clog2(SOURCES);
  localparam int unsigned OUT_W = (OUTPUTS > 1) ? $clog2(OUTPUTS) : 1;

  logic                          clk;
  logic                          rst_n;
  logic [SOURCES-1:0]            valid;
  logic [SOURCES-1:0][OUT_W-1:0] out;
  logic                          mark;
  logic [OUTPUTS-1:0]            ready;
  logic [SRC_W-1:0]              watch_src;
  logic [OUT_W-1:0]              watch_out;

  alp_switch_rsp_dst_formal #(
      .SOURCES(SOURCES),
      .OUTPUTS(OUTPUTS)
  ) u_harness (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_valid    (valid),
      .i_out      (out),
      .i_mark     (mark),
      .i_ready    (ready),
      .i_watch_src(watch_src),
      .i_watch_out(watch_out)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  int send_pct;
  int ready_pct;

  task automatic drive();
    // the credit counts are from the last edge and the returned credits are registered,
    // as the assumption reads them
    for (int s = 0; s < SOURCES; s++) begin
      valid[s] = ((u_harness.credit_r[s] != '0) || u_harness.o_credit[s]) && ($urandom_range(0, 99) < send_pct);
      out[s] = OUT_W'($urandom_range(0, OUTPUTS - 1));
    end
    for (int k = 0; k < OUTPUTS; k++) begin
      ready[k] = ($urandom_range(0, 99) < ready_pct);
    end
    mark = ($urandom_range(0, 99) < 10);
  endtask

  initial begin
    watch_src = SRC_W'(WATCH_SRC % SOURCES);
    watch_out = OUT_W'(WATCH_OUT % OUTPUTS);
    rst_n = 1'b0;
    valid = '0;
    out = '0;
    ready = '0;
    mark = 1'b0;
    repeat (3) @(negedge clk);
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      if (cycle % 200 == 0) begin
        send_pct = $urandom_range(10, 100);
        ready_pct = $urandom_range(10, 100);
      end
      rst_n = ($urandom_range(0, 299) != 0);
      drive();
      @(negedge clk);
    end
    finish_run();
  end

  // exercise counts
  int unsigned n_out;
  int unsigned n_stall;
  int unsigned n_first;
  int unsigned n_second;
  int unsigned n_queued;
  int unsigned n_reset;

  always @(posedge clk) begin
    if (u_harness.checking) begin
      if (u_harness.o_valid != '0) n_out++;
      if ((u_harness.o_valid & ~ready) != '0) n_stall++;
      if (u_harness.arrive && u_harness.arrive_mark == u_harness.MARK_FIRST) n_first++;
      if (u_harness.arrive && u_harness.arrive_mark == u_harness.MARK_SECOND) n_second++;
      if (u_harness.queued_r == 2) n_queued++;
    end
    if (u_harness.reset_seen_r && !rst_n) n_reset++;
  end

  task automatic need(string name, int unsigned count);
    if (count == 0) $error("%s was never exercised", name);
    $display("  %s: %0d", name, count);
  endtask

  task automatic finish_run();
    $display("switch response destination, %0d sources, %0d outputs, watch %0d to %0d, %0d cycles", SOURCES,
             OUTPUTS, watch_src, watch_out, CYCLES);
    need("a_dst_route and a_dst_credit", n_out);
    need("output stalled", n_stall);
    need("a_dst_no_phantom (first mark)", n_first);
    need("a_dst_order (second mark)", n_second);
    need("a_dst_in_flight (buffer full)", n_queued);
    need("reset after start", n_reset);
    if (n_out && n_stall && n_first && n_second && n_queued && n_reset) $display("PASS switch_rsp_dst_formal");
    else $display("FAIL switch_rsp_dst_formal");
    $finish;
  endtask

endmodule
