module alp_barrier_tree_tb
  import alp_pkg::*;
;

  localparam int W = 3;
  localparam int H = 3;
  localparam int N = W * H;

  logic clk = 1'b0;
  logic axi_rst_n = 1'b0;
  logic [N-1:0] rst_n;

  always #5 clk = ~clk;

  logic [N-1:0][MBAR_W-1:0] cluster_or;
  logic [N-1:0][NUM_BARRIERS-1:0] scope;
  logic [N-1:0] join_pulse;
  logic [N-1:0][MBAR_W-1:0] global_or;
  logic [N-1:0][NUM_DIRS-1:0][MBAR_W-1:0] bar_up;
  logic [N-1:0][NUM_DIRS-1:0][MBAR_W-1:0] bar_down;
  logic [N-1:0][NUM_DIRS-1:0] bar_link_up;
  logic [N-1:0][NUM_DIRS-1:0][MBAR_W-1:0] in_up;
  logic [N-1:0][NUM_DIRS-1:0][MBAR_W-1:0] in_down;
  logic [N-1:0][NUM_DIRS-1:0] in_link_up;
  logic [N-1:0][NUM_DIRS-1:0] cut;

  // neighbors: north is y - 1, west is x - 1; links to absent nodes are down
  for (genvar y = 0; y < H; y++) begin : g_y
    for (genvar x = 0; x < W; x++) begin : g_x
      localparam int I = y * W + x;

      alp_barrier_tree #(
        .MESH_X(x),
        .MESH_Y(y)
      ) u_node (
        .i_clk(clk),
        .i_axi_rst_n(axi_rst_n),
        .i_rst_n(rst_n[I]),
        .i_cluster_or(cluster_or[I]),
        .i_scope(scope[I]),
        .i_join(join_pulse[I]),
        .o_global_or(global_or[I]),
        .o_bar_up(bar_up[I]),
        .o_bar_down(bar_down[I]),
        .o_bar_link_up(bar_link_up[I]),
        .i_bar_up(in_up[I]),
        .i_bar_down(in_down[I]),
        .i_bar_link_up(in_link_up[I] & ~cut[I])
      );

      if (y > 0) begin : g_north
        assign in_up[I][DIR_N] = bar_up[I-W][DIR_S];
        assign in_down[I][DIR_N] = bar_down[I-W][DIR_S];
        assign in_link_up[I][DIR_N] = bar_link_up[I-W][DIR_S];
      end else begin : g_no_north
        assign in_up[I][DIR_N] = 8'hFF;
        assign in_down[I][DIR_N] = 8'hFF;
        assign in_link_up[I][DIR_N] = 1'b0;
      end
      if (y < H - 1) begin : g_south
        assign in_up[I][DIR_S] = bar_up[I+W][DIR_N];
        assign in_down[I][DIR_S] = bar_down[I+W][DIR_N];
        assign in_link_up[I][DIR_S] = bar_link_up[I+W][DIR_N];
      end else begin : g_no_south
        assign in_up[I][DIR_S] = 8'hFF;
        assign in_down[I][DIR_S] = 8'hFF;
        assign in_link_up[I][DIR_S] = 1'b0;
      end
      if (x > 0) begin : g_west
        assign in_up[I][DIR_W] = bar_up[I-1][DIR_E];
        assign in_down[I][DIR_W] = bar_down[I-1][DIR_E];
        assign in_link_up[I][DIR_W] = bar_link_up[I-1][DIR_E];
      end else begin : g_no_west
        assign in_up[I][DIR_W] = 8'hFF;
        assign in_down[I][DIR_W] = 8'hFF;
        assign in_link_up[I][DIR_W] = 1'b0;
      end
      if (x < W - 1) begin : g_east
        assign in_up[I][DIR_E] = bar_up[I+1][DIR_W];
        assign in_down[I][DIR_E] = bar_down[I+1][DIR_W];
        assign in_link_up[I][DIR_E] = bar_link_up[I+1][DIR_W];
      end else begin : g_no_east
        assign in_up[I][DIR_E] = 8'hFF;
        assign in_down[I][DIR_E] = 8'hFF;
        assign in_link_up[I][DIR_E] = 1'b0;
      end
    end
  end

  int errors = 0;
  int checks = 0;

  task automatic check(input logic ok, input string msg);
    checks++;
    if (!ok) begin
      errors++;
      if (errors <= 20) begin
        $display("FAIL t=%0t %s", $time, msg);
      end
    end
  endtask

  function automatic logic [MBAR_W-1:0] expected_or();
    logic [MBAR_W-1:0] v;
    v = '0;
    for (int i = 0; i < N; i++) begin
      for (int k = 0; k < NUM_BARRIERS; k++) begin
        if (scope[i][k]) begin
          v[2*k+:2] = v[2*k+:2] | cluster_or[i][2*k+:2];
        end
      end
    end
    return v;
  endfunction

  // cycles until every node shows the expected OR, or -1
  task automatic settle(input int limit, output int cycles);
    cycles = -1;
    for (int c = 0; c <= limit; c++) begin
      logic all;
      all = 1'b1;
      for (int i = 0; i < N; i++) begin
        if (global_or[i] != expected_or()) begin
          all = 1'b0;
        end
      end
      if (all) begin
        cycles = c;
        break;
      end
      @(negedge clk);
    end
  endtask

  task automatic hold_check(input int n, input logic [MBAR_W-1:0] value, input string msg);
    for (int c = 0; c < n; c++) begin
      @(negedge clk);
      for (int i = 0; i < N; i++) begin
        checks++;
        if (global_or[i] != value) begin
          check(1'b0, $sformatf(
                "%s: node %0d reads %02x, expected %02x", msg, i, global_or[i], value));
          return;
        end
      end
    end
  endtask

  function automatic logic links_up();
    for (int i = 0; i < N; i++) begin
      if (bar_link_up[i] != '1) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  initial begin
    int cycles;
    int worst;
    rst_n = '0;
    cluster_or = '0;
    scope = '1;
    join_pulse = '0;
    cut = '0;
    repeat (3) @(negedge clk);
    axi_rst_n = 1'b1;
    repeat (2) @(negedge clk);
    rst_n = '1;

    $display("link-up");
    check(bar_link_up[0] == '0, "link up right after reset");
    hold_check(20, 8'h00, "nonzero value before link-up");
    for (int i = 0; i < N; i++) begin
      check(bar_link_up[i] == '1, $sformatf("node %0d link still down", i));
    end

    // one contribution at a time, from the far corner, and random patterns
    $display("reduction and broadcast");
    worst = 0;
    for (int i = 0; i < N; i++) begin
      @(negedge clk);
      cluster_or[i] = 8'h01;
      settle(40, cycles);
      check(cycles >= 0, $sformatf("node %0d contribution never seen", i));
      worst = (cycles > worst) ? cycles : worst;
      cluster_or[i] = 8'h00;
      settle(40, cycles);
      check(cycles >= 0, $sformatf("node %0d release never seen", i));
    end
    check(worst == 2 * ((W - 1) + (H - 1)) + 2, $sformatf("worst latency %0d", worst));
    $display("  %0d x %0d mesh: every node sees a change %0d cycles after it enters", W, H, worst);
    for (int r = 0; r < 200; r++) begin
      @(negedge clk);
      for (int i = 0; i < N; i++) begin
        cluster_or[i] = ($urandom % 3 == 0) ? 8'($urandom) : 8'h00;
        scope[i] = 4'($urandom) | 4'b0001;
      end
      settle(40, cycles);
      check(cycles >= 0, "random pattern not reduced");
    end
    scope = '1;
    cluster_or = '0;
    settle(40, cycles);

    // a cluster that resets before arriving keeps the barrier closed until it joins again
    $display("cluster reset freezes the contribution");
    @(negedge clk);
    cluster_or[4] = 8'h01;
    settle(40, cycles);
    rst_n[4] = 1'b0;
    @(negedge clk);
    cluster_or[4] = 8'h00;
    hold_check(20, 8'h01, "early release during reset");
    rst_n[4] = 1'b1;
    hold_check(20, 8'h01, "early release after reset");
    join_pulse[4] = 1'b1;
    @(negedge clk);
    join_pulse[4] = 1'b0;
    settle(40, cycles);
    check(cycles >= 0, "no release after join");

    // a forwarding node in reset keeps passing the others' values
    $display("forwarding through a node in reset");
    @(negedge clk);
    rst_n[3] = 1'b0;
    cluster_or[7] = 8'h04;
    settle(40, cycles);
    check(cycles >= 0, "value did not pass a node in reset");
    cluster_or[7] = 8'h00;
    settle(40, cycles);
    check(cycles >= 0, "release did not pass a node in reset");
    rst_n[3] = 1'b1;
    join_pulse[3] = 1'b1;
    @(negedge clk);
    join_pulse[3] = 1'b0;
    repeat (8) @(negedge clk);

    // a down link holds the last value
    $display("down link holds");
    @(negedge clk);
    cluster_or[1] = 8'h10;
    settle(40, cycles);
    cut[0][DIR_E] = 1'b1;
    cluster_or[1] = 8'h00;
    hold_check(20, 8'h10, "down link not held");
    cut[0][DIR_E] = 1'b0;
    settle(40, cycles);
    check(cycles >= 0, "release not seen after the link came back");

    // a fabric reset alone changes no node's view while a cluster has not arrived
    $display("fabric reset alone keeps a waiting barrier");
    @(negedge clk);
    cluster_or[8] = 8'h20;
    settle(40, cycles);
    check(cycles >= 0, "contribution before the fabric reset never seen");
    for (int low = 1; low <= 3; low++) begin
      axi_rst_n = 1'b0;
      hold_check(low, 8'h20, $sformatf("view changed in a fabric reset of %0d cycles", low));
      axi_rst_n = 1'b1;
      hold_check(40, 8'h20, $sformatf("view changed after a fabric reset of %0d cycles", low));
      check(links_up(), "link-up fell in a fabric reset");
    end
    cluster_or[8] = 8'h00;
    settle(40, cycles);
    check(cycles >= 0, "release not seen after the fabric resets");

    // a frozen contribution outlasts a later fabric reset and waits for the join
    $display("fabric reset alone keeps a frozen contribution");
    @(negedge clk);
    cluster_or[4] = 8'h01;
    settle(40, cycles);
    rst_n[4] = 1'b0;
    @(negedge clk);
    cluster_or[4] = 8'h00;
    repeat (4) @(negedge clk);
    rst_n[4] = 1'b1;
    repeat (10) @(negedge clk);
    for (int low = 1; low <= 3; low++) begin
      axi_rst_n = 1'b0;
      hold_check(low, 8'h01, "frozen contribution lost in a fabric reset");
      axi_rst_n = 1'b1;
      hold_check(40, 8'h01, "frozen contribution lost after a fabric reset");
    end
    join_pulse[4] = 1'b1;
    @(negedge clk);
    join_pulse[4] = 1'b0;
    settle(40, cycles);
    check(cycles >= 0, "no release after join");

    // a reset of both domains clears every node, frozen or not, and the links refill
    $display("reset of both clears the tree");
    @(negedge clk);
    cluster_or[2] = 8'h40;
    cluster_or[5] = 8'h02;
    settle(40, cycles);
    rst_n[5] = 1'b0;
    @(negedge clk);
    cluster_or[5] = 8'h00;
    rst_n[5] = 1'b1;
    hold_check(10, 8'h42, "frozen contribution lost before the reset of both");
    axi_rst_n = 1'b0;
    rst_n = '0;
    cluster_or = '0;
    repeat (3) @(negedge clk);
    axi_rst_n = 1'b1;
    rst_n = '1;
    check(bar_link_up[0] == '0, "link up right after the reset of both");
    hold_check(40, 8'h00, "value kept over the reset of both");
    check(links_up(), "links down after the reset of both");

    $display("barrier tree: %0d checks, %0d errors", checks, errors);
    if (errors == 0) begin
      $display("PASS barrier_tree");
    end else begin
      $display("FAIL barrier_tree");
      $fatal(1);
    end
    $finish;
  end

endmodule
