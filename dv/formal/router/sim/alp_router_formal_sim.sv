module alp_router_formal_sim
  import alp_pkg::*;
#(
  parameter int unsigned CYCLES = 16000,
  parameter int unsigned DEPTH = MESH_VC_DEPTH,
  parameter bit LINK_DOWN = 1'b1,
  parameter int unsigned WATCH = 0,
  parameter logic [NUM_VCS-1:0] VC_SET = '1
);

  localparam int unsigned PORTS = NUM_PORTS_ROUTER;
  localparam int unsigned PORT_W = $clog2(NUM_PORTS_ROUTER);
  localparam int unsigned DST_LSB = FLIT_W - PKT_HEAD_W + PKT_RET_W;

  logic                              clk;
  logic                              rst_n;
  logic  [NUM_DIRS-1:0]              link_up;
  logic  [PORTS-1:0]                 valid;
  flit_t [PORTS-1:0]                 flit;
  logic  [PORTS-1:0][NUM_VCS-1:0]    pop;
  logic  [PORT_W-1:0]                watch_in;
  logic  [PORT_W-1:0]                watch_out;
  logic  [VC_W-1:0]                  watch_vc;

  alp_router_formal #(
    .DEPTH(DEPTH),
    .LINK_DOWN(LINK_DOWN),
    .VC_SET(VC_SET),
    .INVARIANTS(1'b1)
  ) u_harness (
    .i_clk(clk),
    .i_rst_n(rst_n),
    .i_link_up(link_up),
    .i_valid(valid),
    .i_flit(flit),
    .i_pop(pop),
    .i_watch_in(watch_in),
    .i_watch_out(watch_out),
    .i_watch_vc(watch_vc)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // a destination whose XY output at (1, 1) is out
  function automatic logic [CLUSTER_W-1:0] dst_for(int out);
    case (out)
      DIR_E: return CLUSTER_W'(4 + $urandom_range(2, 3));
      DIR_W: return CLUSTER_W'(4);
      DIR_N: return CLUSTER_W'(1);
      DIR_S: return CLUSTER_W'($urandom_range(2, 3) * 4 + 1);
      default: return CLUSTER_W'(5);
    endcase
  endfunction

  function automatic bit legal(int p, int out);
    if (p == PORT_LOCAL || out == PORT_LOCAL) return 1'b1;
    if (p == DIR_W || p == DIR_E) return out != p;
    return out == (p + 2) % NUM_DIRS;
  endfunction

  // the VCs that carry traffic, in order
  int vcs[$];

  int down_left[NUM_DIRS];
  int left[PORTS][NUM_VCS];
  int send_pct;
  int pop_pct;

  task automatic drive();
    for (int d = 0; d < NUM_DIRS; d++) begin
      if (!LINK_DOWN) begin
        link_up[d] = 1'b1;
      end else if (down_left[d] > 0) begin
        down_left[d]--;
        link_up[d] = 1'b0;
      end else if ($urandom_range(0, 999) < 4) begin
        down_left[d] = $urandom_range(1, 12);
        link_up[d] = 1'b0;
      end else begin
        link_up[d] = 1'b1;
      end
    end
    // the harness state below is from the last edge, as the assumptions read it
    for (int p = 0; p < PORTS; p++) begin
      for (int v = 0; v < NUM_VCS; v++) begin
        pop[p][v] = (u_harness.rx_count_r[p][v] != '0) && ($urandom_range(0, 99) < pop_pct);
      end
    end
    valid = '0;
    for (int p = 0; p < PORTS; p++) begin
      int v;
      int out;
      bit watched;
      bit alive;
      alive = (p == PORT_LOCAL) || link_up[p];
      v = vcs[$urandom_range(0, vcs.size() - 1)];
      watched = (PORT_W'(p) == watch_in) && (VC_W'(v) == watch_vc);
      if (!rst_n || !alive || !u_harness.peer_up[p] || !u_harness.seen_up_r[p]) continue;
      if (u_harness.send_credit_r[p][v] == '0 || $urandom_range(0, 99) >= send_pct) continue;
      if (watched && !legal(p, int'(watch_out))) continue;
      flit[p] = '0;
      flit[p].data = {$urandom, $urandom, $urandom, $urandom};
      flit[p].vc = VC_W'(v);
      flit[p].head = !u_harness.send_open_r[p][v];
      if (flit[p].head) begin
        left[p][v] = ($urandom_range(0, 1) == 0) ? 1 : 1 + LINE_DATA_FLITS;
        do out = $urandom_range(0, PORTS - 1); while (!legal(p, out));
        if (watched) out = int'(watch_out);
        flit[p].data[FLIT_W-1] = 1'b0;
        flit[p].data[DST_LSB+:CLUSTER_W] = dst_for(out);
      end
      flit[p].tail = (left[p][v] == 1);
      left[p][v]--;
      flit[p].data[u_harness.SRC_LSB+:PORT_W] = PORT_W'(p);
      flit[p].data[u_harness.FLAG_LSB+:2] = {flit[p].head, flit[p].tail};
      flit[p].data[u_harness.MARK_LSB+:u_harness.MARK_W] = '0;
      // a one-flit packet on the last credit is marked more often, for c_full_crossed
      if (watched && ($urandom_range(0, 49) == 0 || (flit[p].head && flit[p].tail
          && u_harness.send_credit_r[p][v] == 1))) begin
        flit[p].data[u_harness.MARK_LSB+:u_harness.MARK_W] = u_harness.allowed_mark;
      end
      valid[p] = 1'b1;
    end
  endtask

  initial begin
    // the watched output is one that XY routing allows from the watched input
    watch_in = PORT_W'(WATCH % PORTS);
    begin
      int outs[$];
      for (int o = 0; o < PORTS; o++) if (legal(WATCH % PORTS, o)) outs.push_back(o);
      watch_out = PORT_W'(outs[(WATCH / PORTS) % outs.size()]);
    end
    for (int c = 0; c < NUM_VCS; c++) if (VC_SET[c]) vcs.push_back(c);
    watch_vc = VC_W'(vcs[WATCH % vcs.size()]);
    rst_n = 1'b0;
    link_up = LINK_DOWN ? '0 : '1;
    valid = '0;
    flit = '0;
    pop = '0;
    foreach (down_left[d]) down_left[d] = 0;
    foreach (left[p, v]) left[p][v] = 0;
    repeat (3) @(negedge clk);
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      if (cycle % 300 == 0) begin
        send_pct = $urandom_range(20, 100);
        pop_pct = $urandom_range(10, 100);
      end
      rst_n = ($urandom_range(0, 499) != 0);
      drive();
      @(negedge clk);
    end
    finish_run();
  end

  // exercise counts
  int unsigned n_flits;
  int unsigned n_watched;
  int unsigned n_full;
  int unsigned n_down;
  int unsigned n_err_tail;
  int unsigned n_reset;
  int unsigned n_full_crossed;
  int unsigned n_second;

  always @(posedge clk) begin
    if (u_harness.checking) begin
      for (int p = 0; p < PORTS; p++) begin
        if (u_harness.out_valid[p]) n_flits++;
        if (u_harness.out_valid[p] && u_harness.out_flit[p].poison == ERR_TAIL_POISON) n_err_tail++;
        for (int v = 0; v < NUM_VCS; v++) begin
          if (u_harness.send_credit_r[p][v] == '0 && u_harness.seen_up_r[p]) n_full++;
        end
      end
      if (u_harness.watched_out != '0) n_watched++;
      if (u_harness.first_last_credit_r && (u_harness.watched_out != '0)
          && (u_harness.out_mark == u_harness.MARK_FIRST)) begin
        n_full_crossed++;
      end
      if ((u_harness.watched_out != '0) && (u_harness.out_mark == u_harness.MARK_SECOND)) n_second++;
      if (link_up != '1) n_down++;
    end
    if (!rst_n) n_reset++;
  end

  task automatic need(string name, int unsigned count);
    if (count == 0) $error("%s was never exercised", name);
    $display("  %s: %0d", name, count);
  endtask

  task automatic finish_run();
    bit ok;
    $display("router link-down %0d, watch %0d to %0d on vc %0d, %0d cycles", LINK_DOWN, watch_in, watch_out,
             watch_vc, CYCLES);
    need("flits out", n_flits);
    need("a_rx_room and a_send_credit (sender out of credits)", n_full);
    need("a_order (watched flits)", n_watched);
    need("reset after start", n_reset);
    ok = (n_flits != 0) && (n_full != 0) && (n_watched != 0) && (n_reset != 0);
    if (!LINK_DOWN) begin
      need("c_full_crossed", n_full_crossed);
      need("a_order (second mark out)", n_second);
      ok = ok && (n_full_crossed != 0) && (n_second != 0);
    end else begin
      need("links down", n_down);
      need("error tails", n_err_tail);
      ok = ok && (n_down != 0) && (n_err_tail != 0);
    end
    if (ok) $display("PASS router_formal");
    else $display("FAIL router_formal");
    $finish;
  endtask

endmodule
