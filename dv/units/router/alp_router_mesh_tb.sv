module alp_router_mesh_tb;
  import alp_pkg::*;

  localparam int SIDE = 3;
  localparam int NODES = SIDE * SIDE;
  localparam int DEPTH = MESH_VC_DEPTH;
  localparam int MAX_PKTS = 1 << 17;
  localparam int MAX_LEN = 1 + LINE_DATA_FLITS;
  localparam int MAX_HOPS = 2 * (SIDE - 1);
  localparam int HOP_CYCLES = 2;
  localparam longint WATCHDOG = 400000;

  logic clk = 1'b0;
  logic [NODES-1:0] rst_n;

  always #5 clk = ~clk;

  // router outputs, by node and direction
  logic  [NODES-1:0][NUM_DIRS-1:0]              link_valid;
  flit_t [NODES-1:0][NUM_DIRS-1:0]              link_flit;
  logic  [NODES-1:0][NUM_DIRS-1:0][NUM_VCS-1:0] link_credit;
  logic  [NODES-1:0][NUM_DIRS-1:0]              link_up;

  // local ports
  logic  [NODES-1:0]              inj_valid;
  flit_t [NODES-1:0]              inj_flit;
  logic  [NODES-1:0][NUM_VCS-1:0] inj_credit;
  logic  [NODES-1:0]              ej_valid;
  flit_t [NODES-1:0]              ej_flit;
  logic  [NODES-1:0][NUM_VCS-1:0] ej_credit;

  function automatic int neighbor(int n, int d);
    int x;
    int y;
    x = n % SIDE;
    y = n / SIDE;
    case (d)
      DIR_N: y--;
      DIR_E: x++;
      DIR_S: y++;
      default: x--;
    endcase
    if (x < 0 || y < 0 || x >= SIDE || y >= SIDE) return -1;
    return y * SIDE + x;
  endfunction

  function automatic int opposite(int d);
    return (d + 2) % NUM_DIRS;
  endfunction

  for (genvar n = 0; n < NODES; n++) begin : g_node
    logic  [NUM_DIRS-1:0]              in_valid;
    flit_t [NUM_DIRS-1:0]              in_flit;
    logic  [NUM_DIRS-1:0][NUM_VCS-1:0] in_credit;
    logic  [NUM_DIRS-1:0]              in_up;

    for (genvar d = 0; d < NUM_DIRS; d++) begin : g_dir
      localparam int M = neighbor(n, d);
      if (M >= 0) begin : g_link
        assign in_valid[d] = link_valid[M][opposite(d)];
        assign in_flit[d] = link_flit[M][opposite(d)];
        assign in_credit[d] = link_credit[M][opposite(d)];
        assign in_up[d] = link_up[M][opposite(d)];
      end else begin : g_edge
        assign in_valid[d] = 1'b0;
        assign in_flit[d] = '0;
        assign in_credit[d] = '0;
        assign in_up[d] = 1'b0;
      end
    end

    alp_router #(
      .MESH_X(n % SIDE),
      .MESH_Y(n / SIDE)
    ) u_router (
      .i_clk(clk),
      .i_rst_n(rst_n[n]),
      .o_link_valid(link_valid[n]),
      .o_link_flit(link_flit[n]),
      .i_link_credit(in_credit),
      .i_link_up(in_up),
      .i_link_valid(in_valid),
      .i_link_flit(in_flit),
      .o_link_credit(link_credit[n]),
      .o_link_up(link_up[n]),
      .i_inj_valid(inj_valid[n]),
      .i_inj_flit(inj_flit[n]),
      .o_inj_credit(inj_credit[n]),
      .o_ej_valid(ej_valid[n]),
      .o_ej_flit(ej_flit[n]),
      .i_ej_credit(ej_credit[n])
    );
  end

  // packet store
  flit_t  pkt_flit[MAX_PKTS][MAX_LEN];
  int     pkt_src[MAX_PKTS];
  int     pkt_dst[MAX_PKTS];
  int     pkt_vc[MAX_PKTS];
  int     pkt_len[MAX_PKTS];
  int     pkt_seq[MAX_PKTS];
  int     pkt_sent[MAX_PKTS];
  int     pkt_got[MAX_PKTS];
  int     pkt_hops[MAX_PKTS];
  int     pkt_path[MAX_PKTS][MAX_HOPS + 1];
  longint pkt_t0[MAX_PKTS];
  longint pkt_t_in[MAX_PKTS];
  bit     pkt_done[MAX_PKTS];
  bit     pkt_excused[MAX_PKTS];
  int     num_pkts;

  // mesh interface models
  int  send_cur[NODES][NUM_VCS];
  int  send_idx[NODES][NUM_VCS];
  int  send_credit[NODES][NUM_VCS];
  int  send_seq[NODES][NUM_VCS];
  int  rx_count[NODES][NUM_VCS];
  bit  rx_credit_next[NODES][NUM_VCS];
  int  rx_open[NODES][NUM_VCS];
  int  rx_last_seq[NODES][NODES][NUM_VCS];
  int  reset_left[NODES];

  int  gen_pct;
  int  send_pct;
  int  long_pct;
  int  stall_pct;
  bit  generate_on;
  bit  disturbed;
  bit  first_after_reset[NODES];

  longint cycle;
  int  errors;
  longint delivered;
  longint undelivered;
  longint err_tails;
  longint hop_flits;

  task automatic fail(string msg);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, msg);
    if (errors > 20) begin
      $display("router: FAIL");
      $finish;
    end
  endtask

  function automatic int cluster_id(int n);
    return (n / SIDE) * 4 + (n % SIDE);
  endfunction

  // the XY path from src to dst as a list of directions
  function automatic int xy_hops(int src, int dst, output int dirs[MAX_HOPS + 1]);
    int x;
    int y;
    int count;
    x = src % SIDE;
    y = src / SIDE;
    count = 0;
    while (x != dst % SIDE) begin
      dirs[count] = (x < dst % SIDE) ? DIR_E : DIR_W;
      x += (x < dst % SIDE) ? 1 : -1;
      count++;
    end
    while (y != dst / SIDE) begin
      dirs[count] = (y < dst / SIDE) ? DIR_S : DIR_N;
      y += (y < dst / SIDE) ? 1 : -1;
      count++;
    end
    return count;
  endfunction

  function automatic int new_packet(int src, int vc, int dst, int len);
    int id;
    flit_t f;
    pkt_head_t h;
    id = num_pkts;
    num_pkts++;
    if (num_pkts >= MAX_PKTS) begin
      $display("router: FAIL, packet store full");
      $finish;
    end
    pkt_src[id] = src;
    pkt_dst[id] = dst;
    pkt_vc[id] = vc;
    pkt_len[id] = len;
    pkt_seq[id] = send_seq[src][vc];
    send_seq[src][vc]++;
    pkt_sent[id] = 0;
    pkt_got[id] = 0;
    pkt_hops[id] = 0;
    pkt_t0[id] = cycle;
    pkt_t_in[id] = 0;
    pkt_done[id] = 1'b0;
    pkt_excused[id] = disturbed;
    for (int i = 0; i < len; i++) begin
      f.head = (i == 0);
      f.tail = (i == len - 1);
      f.vc = VC_W'(vc);
      f.poison = 2'($urandom);
      f.data = {$urandom, $urandom, $urandom, $urandom};
      if (i == 0) begin
        h = pkt_head_t'(f.data[FLIT_W-1-:PKT_HEAD_W]);
        h.undeliv = 1'b0;
        h.kind = (len == 1) ? pkt_e'($urandom_range(0, 1)) : PKT_LINE;
        h.dst = CLUSTER_W'(cluster_id(dst));
        h.src = CLUSTER_W'(cluster_id(src));
        h.ret_par = pkt_ret_parity(h);
        f.data[FLIT_W-1-:PKT_HEAD_W] = h;
      end
      f.data[31:0] = 32'(id);
      f.data[35:32] = 4'(i);
      if (i == 0) f.data[FLIT_W-2] = pkt_hdr_parity(f.data);
      pkt_flit[id][i] = f;
    end
    return id;
  endfunction

  function automatic bit is_err_tail(flit_t f);
    return f.tail && !f.head && (f.poison == ERR_TAIL_POISON) && (f.data == ERR_TAIL_DATA);
  endfunction

  // a head leaving node n toward d: one hop of its path
  task automatic hop(int n, int d, flit_t f);
    int id;
    hop_flits++;
    if (!f.head) return;
    id = int'(f.data[31:0]);
    if (id < 0 || id >= num_pkts) begin
      fail($sformatf("node %0d: unknown packet %0d on a link", n, id));
      return;
    end
    if (pkt_hops[id] > MAX_HOPS) begin
      fail($sformatf("packet %0d: more than %0d hops", id, MAX_HOPS));
      return;
    end
    pkt_path[id][pkt_hops[id]] = d;
    pkt_hops[id]++;
  endtask

  // the recorded path must be the XY path, or its start when the packet was turned away
  task automatic check_path(int id, int at, bit undeliv);
    int dirs[MAX_HOPS + 1];
    int count;
    count = xy_hops(pkt_src[id], undeliv ? at : pkt_dst[id], dirs);
    if (!undeliv && at != pkt_dst[id]) fail($sformatf("packet %0d: ejected at node %0d, not %0d", id, at, pkt_dst[id]));
    if (count != pkt_hops[id]) begin
      fail($sformatf("packet %0d: %0d hops, XY needs %0d", id, pkt_hops[id], count));
      return;
    end
    for (int i = 0; i < count; i++) begin
      if (dirs[i] != pkt_path[id][i]) fail($sformatf("packet %0d: hop %0d went %0d, XY says %0d", id, i, pkt_path[id][i], dirs[i]));
    end
  endtask

  task automatic eject(int n, flit_t f);
    int v;
    int id;
    int idx;
    flit_t want;
    v = int'(f.vc);
    if (rx_count[n][v] >= DEPTH) fail($sformatf("node %0d vc %0d: ejection without credit", n, v));
    rx_count[n][v]++;
    if (f.head) begin
      id = int'(f.data[31:0]);
      if (rx_open[n][v] >= 0) fail($sformatf("node %0d vc %0d: head inside packet %0d", n, v, rx_open[n][v]));
      if (id < 0 || id >= num_pkts) begin
        fail($sformatf("node %0d: unknown packet %0d", n, id));
        return;
      end
      if (pkt_got[id] != 0) fail($sformatf("packet %0d: delivered twice", id));
      want = pkt_flit[id][0];
      if (f.data[FLIT_W-1]) begin
        undelivered++;
        if (!pkt_excused[id]) fail($sformatf("packet %0d: undeliverable at node %0d with every link up", id, n));
        want.data[FLIT_W-1] = 1'b1;
      end
      if (f != want) fail($sformatf("packet %0d: head corrupted", id));
      check_path(id, n, f.data[FLIT_W-1]);
      if (pkt_seq[id] <= rx_last_seq[n][pkt_src[id]][v]) fail($sformatf("packet %0d: out of order at node %0d", id, n));
      rx_last_seq[n][pkt_src[id]][v] = pkt_seq[id];
      pkt_got[id] = 1;
      if (!pkt_excused[id] && pkt_t_in[id] > 0) begin
        int want_latency;
        want_latency = HOP_CYCLES * (pkt_hops[id] + 1);
        if (cycle - pkt_t_in[id] < want_latency) fail($sformatf("packet %0d: faster than the hop latency", id));
      end
      if (f.tail) begin
        pkt_done[id] = 1'b1;
        delivered++;
      end else begin
        rx_open[n][v] = id;
      end
      return;
    end
    id = rx_open[n][v];
    if (id < 0) begin
      fail($sformatf("node %0d vc %0d: body flit outside a packet", n, v));
      return;
    end
    if (is_err_tail(f)) begin
      err_tails++;
      if (!pkt_excused[id]) fail($sformatf("packet %0d: error tail without a reset", id));
      pkt_done[id] = 1'b1;
      rx_open[n][v] = -1;
      return;
    end
    idx = pkt_got[id];
    if (idx >= pkt_len[id] || f != pkt_flit[id][idx]) begin
      fail($sformatf("packet %0d: flit %0d corrupted or out of order", id, idx));
      return;
    end
    pkt_got[id]++;
    if (f.tail) begin
      pkt_done[id] = 1'b1;
      delivered++;
      rx_open[n][v] = -1;
    end
  endtask

  task automatic step();
    bit rx_pop[NODES][NUM_VCS];
    @(negedge clk);
    cycle++;
    if (cycle > WATCHDOG) begin
      $display("ERROR: watchdog at cycle %0d", cycle);
      $display("router: FAIL");
      $finish;
    end

    // reset release; the mesh interface sends in the first cycle after it
    for (int n = 0; n < NODES; n++) begin
      if (reset_left[n] > 0) begin
        reset_left[n]--;
        if (reset_left[n] == 0) begin
          rst_n[n] = 1'b1;
          first_after_reset[n] = 1'b1;
          for (int v = 0; v < NUM_VCS; v++) send_credit[n][v] = DEPTH;
        end
      end
    end

    // link monitors
    for (int n = 0; n < NODES; n++) begin
      for (int d = 0; d < NUM_DIRS; d++) begin
        if (link_valid[n][d]) begin
          if (neighbor(n, d) < 0) fail($sformatf("node %0d: flit sent off the mesh toward %0d", n, d));
          else hop(n, d, link_flit[n][d]);
        end
      end
    end

    // ejection side
    for (int n = 0; n < NODES; n++) begin
      for (int v = 0; v < NUM_VCS; v++) begin
        rx_pop[n][v] = (rx_count[n][v] > 0) && ($urandom_range(0, 99) >= stall_pct);
        if (rx_pop[n][v]) rx_count[n][v]--;
      end
      if (ej_valid[n]) eject(n, ej_flit[n]);
      for (int v = 0; v < NUM_VCS; v++) begin
        ej_credit[n][v] = rx_credit_next[n][v];
        rx_credit_next[n][v] = rx_pop[n][v];
      end
    end

    // injection side
    inj_valid = '0;
    for (int n = 0; n < NODES; n++) begin
      int cand[$];
      int v;
      int id;
      for (int c = 0; c < NUM_VCS; c++) begin
        if (inj_credit[n][c]) begin
          send_credit[n][c]++;
          if (send_credit[n][c] > DEPTH) fail($sformatf("node %0d vc %0d: injection credit above the depth", n, c));
        end
      end
      if (!rst_n[n]) continue;
      for (int c = 0; c < NUM_VCS; c++) begin
        if (send_credit[n][c] > 0 && (send_cur[n][c] >= 0 || generate_on)) cand.push_back(c);
      end
      if (cand.size() == 0) continue;
      if (!first_after_reset[n] && $urandom_range(0, 99) >= send_pct) continue;
      v = cand[$urandom_range(0, cand.size() - 1)];
      if (send_cur[n][v] < 0) begin
        if (!first_after_reset[n] && $urandom_range(0, 99) >= gen_pct) continue;
        send_cur[n][v] = new_packet(n, v, $urandom_range(0, NODES - 1), ($urandom_range(0, 99) < long_pct) ? MAX_LEN : 1);
        send_idx[n][v] = 0;
      end
      first_after_reset[n] = 1'b0;
      id = send_cur[n][v];
      inj_valid[n] = 1'b1;
      inj_flit[n] = pkt_flit[id][send_idx[n][v]];
      if (send_idx[n][v] == 0) pkt_t_in[id] = cycle;
      send_idx[n][v]++;
      pkt_sent[id]++;
      send_credit[n][v]--;
      if (send_idx[n][v] == pkt_len[id]) send_cur[n][v] = -1;
    end
  endtask

  function automatic bit busy();
    for (int n = 0; n < NODES; n++) begin
      if (ej_valid[n] || link_valid[n] != '0 || reset_left[n] > 0) return 1'b1;
      for (int v = 0; v < NUM_VCS; v++) if (send_cur[n][v] >= 0) return 1'b1;
    end
    return 1'b0;
  endfunction

  task automatic drain(string phase, int first);
    int idle;
    generate_on = 1'b0;
    idle = 0;
    while (idle < 200) begin
      step();
      idle = busy() ? 0 : idle + 1;
    end
    for (int id = first; id < num_pkts; id++) begin
      if (!pkt_excused[id] && (!pkt_done[id] || pkt_got[id] != pkt_len[id])) begin
        fail($sformatf("%s: packet %0d from node %0d to %0d lost (%0d of %0d flits)", phase, id, pkt_src[id], pkt_dst[id],
                       pkt_got[id], pkt_len[id]));
      end
    end
  endtask

  task automatic measure_latency();
    int first;
    int worst;
    first = num_pkts;
    stall_pct = 0;
    worst = 0;
    for (int src = 0; src < NODES; src++) begin
      for (int dst = 0; dst < NODES; dst++) begin
        int id;
        int dirs[MAX_HOPS + 1];
        int want;
        id = new_packet(src, dst % NUM_VCS, dst, 1);
        send_cur[src][dst % NUM_VCS] = id;
        send_idx[src][dst % NUM_VCS] = 0;
        while (!pkt_done[id] && cycle - pkt_t0[id] < 100) step();
        want = HOP_CYCLES * (xy_hops(src, dst, dirs) + 1);
        if (!pkt_done[id] || pkt_t_in[id] == 0) fail($sformatf("latency packet %0d not delivered", id));
        else if (cycle - pkt_t_in[id] != want) fail($sformatf("node %0d to %0d: %0d cycles, want %0d", src, dst, cycle - pkt_t_in[id], want));
        if (want > worst) worst = want;
      end
    end
    $display("  unloaded latency: %0d cycles per hop plus %0d at ejection, %0d across the mesh", HOP_CYCLES, HOP_CYCLES, worst);
    drain("latency", first);
  endtask

  task automatic random_phase(string phase, int cycles);
    int first;
    first = num_pkts;
    generate_on = 1'b1;
    for (int c = 0; c < cycles; c++) begin
      if ($urandom_range(0, 999) < 5) stall_pct = $urandom_range(0, 90);
      step();
    end
    stall_pct = 10;
    drain(phase, first);
  endtask

  // a router and its mesh interface reset in mid-traffic
  task automatic node_reset(int n, int cycles);
    int first;
    int settle;
    first = num_pkts;
    disturbed = 1'b1;
    for (int id = 0; id < num_pkts; id++) begin
      if (!pkt_done[id]) pkt_excused[id] = 1'b1;
    end
    rst_n[n] = 1'b0;
    reset_left[n] = cycles;
    for (int v = 0; v < NUM_VCS; v++) begin
      send_cur[n][v] = -1;
      send_credit[n][v] = 0;
      rx_count[n][v] = 0;
      rx_credit_next[n][v] = 1'b0;
      rx_open[n][v] = -1;
    end
    // the mesh is disturbed until every link between live routers is up again
    settle = 0;
    while (settle < 20) begin
      bit all_up;
      step();
      all_up = (reset_left[n] == 0);
      for (int m = 0; m < NODES; m++) begin
        for (int d = 0; d < NUM_DIRS; d++) begin
          if (neighbor(m, d) >= 0 && !link_up[m][d]) all_up = 1'b0;
        end
      end
      settle = all_up ? settle + 1 : 0;
    end
    disturbed = 1'b0;
  endtask

  task automatic probe(string phase);
    int first;
    first = num_pkts;
    for (int src = 0; src < NODES; src++) begin
      for (int dst = 0; dst < NODES; dst++) begin
        for (int v = 0; v < NUM_VCS; v++) begin
          void'(new_packet(src, v, dst, MAX_LEN));
        end
      end
    end
    for (int id = first; id < num_pkts; id++) begin
      while (send_cur[pkt_src[id]][pkt_vc[id]] >= 0) step();
      send_cur[pkt_src[id]][pkt_vc[id]] = id;
      send_idx[pkt_src[id]][pkt_vc[id]] = 0;
    end
    drain(phase, first);
  endtask

  initial begin
    num_pkts = 0;
    cycle = 0;
    errors = 0;
    disturbed = 1'b0;
    for (int n = 0; n < NODES; n++) begin
      reset_left[n] = 0;
      first_after_reset[n] = 1'b0;
      for (int v = 0; v < NUM_VCS; v++) begin
        send_cur[n][v] = -1;
        send_credit[n][v] = 0;
        send_seq[n][v] = 0;
        rx_count[n][v] = 0;
        rx_credit_next[n][v] = 1'b0;
        rx_open[n][v] = -1;
        for (int s = 0; s < NODES; s++) rx_last_seq[n][s][v] = -1;
      end
    end
    inj_valid = '0;
    inj_flit = '0;
    ej_credit = '0;
    gen_pct = 20;
    send_pct = 60;
    long_pct = 40;
    stall_pct = 10;
    generate_on = 1'b0;

    rst_n = '0;
    repeat (5) step();
    rst_n = '1;
    for (int n = 0; n < NODES; n++) for (int v = 0; v < NUM_VCS; v++) send_credit[n][v] = DEPTH;
    // the routers keep their links down for 16 cycles after reset
    repeat (18) step();

    $display("mesh latency");
    measure_latency();

    $display("mesh random traffic");
    random_phase("mesh random", 20000);

    $display("mesh with a router reset in mid-traffic");
    generate_on = 1'b1;
    send_pct = 80;
    for (int r = 0; r < 6; r++) begin
      repeat ($urandom_range(200, 2000)) step();
      node_reset((r == 0) ? SIDE + 1 : $urandom_range(0, NODES - 1), $urandom_range(1, 40));
    end
    random_phase("after resets", 5000);
    probe("mesh probe");

    $display("  %0d packets, %0d delivered, %0d undeliverable, %0d error tails, %0d link flits",
             num_pkts, delivered, undelivered, err_tails, hop_flits);
    if (errors == 0) $display("router: PASS");
    else $display("router: FAIL");
    $finish;
  end

endmodule
