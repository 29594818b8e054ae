module alp_fifo_formal_sim #(
    parameter int unsigned DEPTH  = 3,
    parameter int unsigned CYCLES = 4000
);

  localparam int unsigned WIDTH = 4;

  logic             clk;
  logic             rst_n;
  logic             valid;
  logic [WIDTH-1:0] data;
  logic             ready;

  alp_fifo_formal #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_harness (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_valid(valid),
      .i_data (data),
      .i_ready(ready)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // stimulus
  int unsigned push_pct;
  int unsigned pop_pct;

  initial begin
    rst_n = 1'b0;
    valid = 1'b0;
    data  = '0;
    ready = 1'b0;
    repeat (3) @(negedge clk);
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      // change the fill bias now and then, so that the queue fills and drains
      if (cycle % 200 == 0) begin
        push_pct = $urandom_range(20, 90);
        pop_pct  = $urandom_range(20, 90);
      end
      rst_n = ($urandom_range(0, 499) != 0);
      valid = ($urandom_range(0, 99) < push_pct);
      data  = WIDTH'($urandom);
      ready = ($urandom_range(0, 99) < pop_pct);
      @(negedge clk);
    end
    finish_run();
  end

  // exercise counts
  int unsigned n_count;
  int unsigned n_valid;
  int unsigned n_ready;
  int unsigned n_order;
  int unsigned n_reset;

  always @(posedge clk) begin
    if (u_harness.checking) begin
      if (u_harness.size_r != 0) n_count++;
      if (u_harness.size_r == 0) n_valid++;
      if (u_harness.size_r == DEPTH) n_ready++;
      if (u_harness.o_valid && ready) n_order++;
      if (!rst_n) n_reset++;
    end
  end

  task automatic need(string name, int unsigned count);
    if (count == 0) $error("%s was never exercised", name);
    $display("  %s: %0d", name, count);
  endtask

  task automatic finish_run();
    $display("fifo depth %0d, %0d cycles", DEPTH, CYCLES);
    need("a_count (not empty)", n_count);
    need("a_valid (empty)", n_valid);
    need("a_ready (full)", n_ready);
    need("a_order (pop)", n_order);
    need("reset after start", n_reset);
    if (n_count && n_valid && n_ready && n_order && n_reset) $display("PASS fifo_formal");
    else $display("FAIL fifo_formal");
    $finish;
  endtask

endmodule
