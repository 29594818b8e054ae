module alp_router_tb;
  import alp_pkg::*;

  localparam int PORTS = NUM_PORTS_ROUTER;
  localparam int LOCAL = PORT_LOCAL;
  localparam int HERE_X = 1;
  localparam int HERE_Y = 1;
  localparam int DEPTH = MESH_VC_DEPTH;
  localparam int MAX_PKTS = 1 << 18;
  localparam int MAX_LEN = 1 + LINE_DATA_FLITS;
  localparam int HOP_CYCLES = 2;
  localparam longint WATCHDOG = 400000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  // dut ports, viewed as five ports with the local port last
  logic  [PORTS-1:0]              in_valid;
  flit_t [PORTS-1:0]              in_flit;
  logic  [PORTS-1:0][NUM_VCS-1:0] in_credit;
  logic  [PORTS-1:0]              out_valid;
  flit_t [PORTS-1:0]              out_flit;
  logic  [PORTS-1:0][NUM_VCS-1:0] out_credit;
  logic  [NUM_DIRS-1:0]           nb_up;
  logic  [NUM_DIRS-1:0]           dut_up;

  alp_router #(
    .MESH_X(HERE_X),
    .MESH_Y(HERE_Y)
  ) u_dut (
    .i_clk(clk),
    .i_rst_n(rst_n),
    .o_link_valid(out_valid[NUM_DIRS-1:0]),
    .o_link_flit(out_flit[NUM_DIRS-1:0]),
    .i_link_credit(out_credit[NUM_DIRS-1:0]),
    .i_link_up(nb_up),
    .i_link_valid(in_valid[NUM_DIRS-1:0]),
    .i_link_flit(in_flit[NUM_DIRS-1:0]),
    .o_link_credit(in_credit[NUM_DIRS-1:0]),
    .o_link_up(dut_up),
    .i_inj_valid(in_valid[LOCAL]),
    .i_inj_flit(in_flit[LOCAL]),
    .o_inj_credit(in_credit[LOCAL]),
    .o_ej_valid(out_valid[LOCAL]),
    .o_ej_flit(out_flit[LOCAL]),
    .i_ej_credit(out_credit[LOCAL])
  );

  // packet store
  flit_t  pkt_flit[MAX_PKTS][MAX_LEN];
  int     pkt_src[MAX_PKTS];
  int     pkt_vc[MAX_PKTS];
  int     pkt_out[MAX_PKTS];
  int     pkt_len[MAX_PKTS];
  int     pkt_seq[MAX_PKTS];
  int     pkt_sent[MAX_PKTS];
  int     pkt_got[MAX_PKTS];
  int     pkt_port[MAX_PKTS];
  longint pkt_t0[MAX_PKTS];
  bit     pkt_cut[MAX_PKTS];
  bit     pkt_done[MAX_PKTS];
  bit     pkt_rx_drop[MAX_PKTS];
  bit     pkt_reset[MAX_PKTS];
  int     num_pkts;

  // neighbor and mesh interface models
  int  send_cur[PORTS][NUM_VCS];
  int  send_idx[PORTS][NUM_VCS];
  int  send_credit[PORTS][NUM_VCS];
  int  send_seq[PORTS][NUM_VCS];
  bit  send_seen_up[PORTS];
  bit  send_view_up[PORTS];
  bit  up_hist[NUM_DIRS][2];
  int  rx_count[PORTS][NUM_VCS];
  bit  rx_credit_next[PORTS][NUM_VCS];
  int  rx_open[PORTS][NUM_VCS];
  int  rx_last_seq[PORTS][PORTS][NUM_VCS];
  bit  nb_reset[NUM_DIRS];
  longint nb_down_start[NUM_DIRS];
  int  nb_reset_left[NUM_DIRS];
  bit  nb_recover[NUM_DIRS];
  int  nb_flap_left[NUM_DIRS];
  bit  flap_on;
  // late senders see the router's link-up two cycles late, as a router does through its
  // link-up register and output register, so a flit can still leave in the cycle of the
  // fall and the next one
  bit  late_on;
  bit  late_flit[longint];
  longint late_in_reset;
  longint late_dropped;
  longint late_recovery;
  longint last_down[PORTS];

  // traffic settings
  int  gen_pct;
  int  send_pct;
  int  long_pct;
  int  stall_pct;
  bit  generate_on;
  int  flow_out[PORTS];
  int  flow_vc[PORTS];
  bit  flows_on;
  bit  inject_first;
  bit  release_pending;
  // the router keeps its links down for this many cycles after every reset
  localparam int WAKE_CYCLES = 16;
  int  wake_count;

  longint cycle;
  int  errors;
  longint delivered;
  longint undelivered;
  longint err_tails;
  longint dropped;
  longint ignored;
  longint out_flits[PORTS];
  longint lat_sum;
  longint lat_count;
  int  lat_min;
  int  lat_max;
  longint flit_t_in[MAX_PKTS];

  task automatic fail(string msg);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, msg);
    if (errors > 20) begin
      $display("router: FAIL");
      $finish;
    end
  endtask

  function automatic int xy_out(int dst);
    int dx;
    int dy;
    dx = dst % 4;
    dy = dst / 4;
    if (dx > HERE_X) return DIR_E;
    if (dx < HERE_X) return DIR_W;
    if (dy > HERE_Y) return DIR_S;
    if (dy < HERE_Y) return DIR_N;
    return LOCAL;
  endfunction

  // a destination that XY routing can bring in through port p
  function automatic int pick_dst(int p);
    int dx;
    int dy;
    dy = $urandom_range(0, 3);
    case (p)
      DIR_W: dx = $urandom_range(HERE_X, 3);
      DIR_E: dx = $urandom_range(0, HERE_X);
      DIR_N: begin
        dx = HERE_X;
        dy = $urandom_range(HERE_Y, 3);
      end
      DIR_S: begin
        dx = HERE_X;
        dy = $urandom_range(0, HERE_Y);
      end
      default: dx = $urandom_range(0, 3);
    endcase
    return dy * 4 + dx;
  endfunction

  // any destination whose XY output from here is out
  function automatic int dst_for_out(int out);
    case (out)
      DIR_E: return HERE_Y * 4 + $urandom_range(HERE_X + 1, 3);
      DIR_W: return HERE_Y * 4 + HERE_X - 1;
      DIR_N: return (HERE_Y - 1) * 4 + HERE_X;
      DIR_S: return $urandom_range(HERE_Y + 1, 3) * 4 + HERE_X;
      default: return HERE_Y * 4 + HERE_X;
    endcase
  endfunction

  function automatic bit legal_in(int p, int out);
    if (p == out && p != LOCAL) return 1'b0;
    if ((p == DIR_N || p == DIR_S) && (out == DIR_E || out == DIR_W)) return 1'b0;
    return 1'b1;
  endfunction

  function automatic flit_t make_head(int id, int vc, int dst, bit single);
    flit_t f;
    pkt_head_t h;
    f.head = 1'b1;
    f.tail = single;
    f.vc = VC_W'(vc);
    f.poison = 2'($urandom);
    f.data = {$urandom, $urandom, $urandom, $urandom};
    h = pkt_head_t'(f.data[FLIT_W-1-:PKT_HEAD_W]);
    h.undeliv = 1'b0;
    h.kind = single ? pkt_e'($urandom_range(0, 1)) : PKT_LINE;
    h.dst = CLUSTER_W'(dst);
    h.ret_par = pkt_ret_parity(h);
    f.data[FLIT_W-1-:PKT_HEAD_W] = h;
    f.data[31:0] = 32'(id);
    f.data[35:32] = 4'd0;
    f.data[FLIT_W-2] = pkt_hdr_parity(f.data);
    return f;
  endfunction

  function automatic flit_t make_body(int id, int vc, int idx, bit last);
    flit_t f;
    f.head = 1'b0;
    f.tail = last;
    f.vc = VC_W'(vc);
    f.poison = 2'($urandom);
    f.data = {$urandom, $urandom, $urandom, $urandom};
    f.data[31:0] = 32'(id);
    f.data[35:32] = 4'(idx);
    return f;
  endfunction

  function automatic int new_packet(int p, int vc, int dst, int len);
    int id;
    id = num_pkts;
    num_pkts++;
    if (num_pkts >= MAX_PKTS) begin
      $display("router: FAIL, packet store full");
      $finish;
    end
    pkt_src[id] = p;
    pkt_vc[id] = vc;
    pkt_out[id] = xy_out(dst);
    pkt_len[id] = len;
    pkt_seq[id] = send_seq[p][vc];
    send_seq[p][vc]++;
    pkt_sent[id] = 0;
    pkt_got[id] = 0;
    pkt_port[id] = -1;
    pkt_t0[id] = cycle;
    pkt_cut[id] = 1'b0;
    pkt_done[id] = 1'b0;
    pkt_rx_drop[id] = 1'b0;
    pkt_reset[id] = 1'b0;
    pkt_flit[id][0] = make_head(id, vc, dst, len == 1);
    for (int i = 1; i < len; i++) begin
      pkt_flit[id][i] = make_body(id, vc, i, i == len - 1);
    end
    return id;
  endfunction

  function automatic longint flit_key(flit_t f);
    return {f.data[31:0], f.data[35:32]};
  endfunction

  function automatic bit is_err_tail(flit_t f);
    return f.tail && !f.head && (f.poison == ERR_TAIL_POISON) && (f.data == ERR_TAIL_DATA);
  endfunction

  // a flit leaving the router on port p
  task automatic receive(int p, flit_t f);
    int v;
    int id;
    int idx;
    flit_t want;
    v = int'(f.vc);
    out_flits[p]++;
    if (!is_err_tail(f) && late_flit.exists(flit_key(f))) begin
      fail($sformatf("port %0d: flit %0d of packet %0d left the router after arriving while link-up was low", p,
                     int'(f.data[35:32]), int'(f.data[31:0])));
    end
    if (rx_count[p][v] >= DEPTH) fail($sformatf("port %0d vc %0d: flit without credit", p, v));
    rx_count[p][v]++;
    if (p < NUM_DIRS && nb_recover[p]) fail($sformatf("port %0d: flit sent to a recovering neighbor", p));
    if (f.head) begin
      id = int'(f.data[31:0]);
      if (rx_open[p][v] >= 0) fail($sformatf("port %0d vc %0d: head inside packet %0d", p, v, rx_open[p][v]));
      if (id < 0 || id >= num_pkts) begin
        fail($sformatf("port %0d: unknown packet %0d", p, id));
        return;
      end
      if (pkt_got[id] != 0) fail($sformatf("packet %0d: head delivered twice", id));
      if (pkt_vc[id] != v) fail($sformatf("packet %0d: vc %0d became %0d", id, pkt_vc[id], v));
      want = pkt_flit[id][0];
      if (f.data[FLIT_W-1]) begin
        undelivered++;
        if (p != LOCAL || pkt_out[id] == LOCAL || last_down[pkt_out[id]] < pkt_t0[id]) begin
          fail($sformatf("packet %0d: undeliverable on port %0d without a down link", id, p));
        end
        want.data[FLIT_W-1] = 1'b1;
      end else if (p != pkt_out[id]) begin
        fail($sformatf("packet %0d: left on port %0d, XY says %0d", id, p, pkt_out[id]));
      end
      if (f != want) fail($sformatf("packet %0d: head corrupted", id));
      if (pkt_seq[id] <= rx_last_seq[p][pkt_src[id]][v]) begin
        fail($sformatf("packet %0d: out of order on port %0d", id, p));
      end
      rx_last_seq[p][pkt_src[id]][v] = pkt_seq[id];
      pkt_port[id] = p;
      pkt_got[id] = 1;
      if (flit_t_in[id] > 0) begin
        lat_sum += cycle - flit_t_in[id];
        lat_count++;
        if (int'(cycle - flit_t_in[id]) < lat_min) lat_min = int'(cycle - flit_t_in[id]);
        if (int'(cycle - flit_t_in[id]) > lat_max) lat_max = int'(cycle - flit_t_in[id]);
      end
      if (f.tail) begin
        pkt_done[id] = 1'b1;
        delivered++;
      end else begin
        rx_open[p][v] = id;
      end
      return;
    end
    id = rx_open[p][v];
    if (id < 0) begin
      fail($sformatf("port %0d vc %0d: body flit outside a packet", p, v));
      return;
    end
    if (is_err_tail(f)) begin
      err_tails++;
      if (!pkt_cut[id] && !pkt_reset[id]) fail($sformatf("packet %0d: error tail on a packet that was not cut", id));
      if (pkt_cut[id] && pkt_got[id] != pkt_sent[id]) begin
        fail($sformatf("packet %0d: error tail after %0d of %0d sent flits", id, pkt_got[id], pkt_sent[id]));
      end
      pkt_done[id] = 1'b1;
      rx_open[p][v] = -1;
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
      rx_open[p][v] = -1;
    end
  endtask

  // every packet not yet complete is excused by a router reset
  task automatic excuse_all();
    for (int id = 0; id < num_pkts; id++) begin
      if (!pkt_done[id]) pkt_reset[id] = 1'b1;
    end
  endtask

  // neighbor d enters reset: its open packets are cut and its buffers are lost
  task automatic neighbor_reset(int d, int cycles, bit now = 1'b0);
    nb_reset[d] = 1'b1;
    nb_reset_left[d] = cycles;
    nb_down_start[d] = now ? cycle : cycle + 1;
    nb_recover[d] = 1'b0;
    send_seen_up[d] = 1'b0;
    send_view_up[d] = 1'b0;
    for (int v = 0; v < NUM_VCS; v++) begin
      if (send_cur[d][v] >= 0) pkt_cut[send_cur[d][v]] = 1'b1;
      send_cur[d][v] = -1;
      send_credit[d][v] = 0;
      if (rx_open[d][v] >= 0) pkt_rx_drop[rx_open[d][v]] = 1'b1;
      rx_open[d][v] = -1;
      rx_count[d][v] = 0;
      rx_credit_next[d][v] = 1'b0;
    end
  endtask

  // neighbor d sees the router's link-up fall: its receive side recovers until its
  // buffers are empty
  task automatic neighbor_link_fall(int d);
    nb_recover[d] = 1'b1;
    for (int v = 0; v < NUM_VCS; v++) begin
      if (rx_open[d][v] >= 0) pkt_rx_drop[rx_open[d][v]] = 1'b1;
      rx_open[d][v] = -1;
    end
  endtask

  // the send side of neighbor d sees the fall: it drops what it was sending
  task automatic sender_link_fall(int d);
    for (int v = 0; v < NUM_VCS; v++) begin
      if (send_cur[d][v] >= 0) pkt_reset[send_cur[d][v]] = 1'b1;
      send_cur[d][v] = -1;
      send_credit[d][v] = 0;
    end
  endtask

  // one cycle of every model, between two rising edges
  task automatic step();
    bit rx_pop[PORTS][NUM_VCS];
    @(negedge clk);
    cycle++;
    if (cycle > WATCHDOG) begin
      $display("ERROR: watchdog at cycle %0d", cycle);
      $display("router: FAIL");
      $finish;
    end

    // reset state of the outputs
    if (!rst_n) begin
      if (out_valid != '0 || in_credit != '0 || dut_up != '0) fail("router active during reset");
    end

    // links count as down while the router wakes from a reset
    if (!rst_n) begin
      wake_count = 0;
    end else if (wake_count <= WAKE_CYCLES + 1) begin
      wake_count++;
      for (int d = 0; d < NUM_DIRS; d++) last_down[d] = cycle;
    end

    // reset release, with an injection in the same cycle
    if (release_pending) begin
      release_pending = 1'b0;
      rst_n = 1'b1;
      for (int v = 0; v < NUM_VCS; v++) send_credit[LOCAL][v] = DEPTH;
      inject_first = 1'b1;
    end

    // neighbor reset and recovery
    for (int d = 0; d < NUM_DIRS; d++) begin
      // a neighbor that resets again one to three cycles after its last reset
      if (nb_flap_left[d] > 0) begin
        nb_flap_left[d]--;
        if (nb_flap_left[d] == 0 && !nb_reset[d] && !nb_recover[d]) neighbor_reset(d, $urandom_range(3, 7), 1'b1);
      end
      if (nb_reset[d]) begin
        last_down[d] = cycle;
        nb_reset_left[d]--;
        if (nb_reset_left[d] <= 0) begin
          nb_reset[d] = 1'b0;
          if (flap_on && $urandom_range(0, 2) == 0) nb_flap_left[d] = $urandom_range(1, 3);
        end
      end else if (send_seen_up[d] && !dut_up[d]) begin
        neighbor_link_fall(d);
        if (!late_on) sender_link_fall(d);
      end
    end

    // receive side: pops first, so a flit waits at least one cycle like in a router
    for (int p = 0; p < PORTS; p++) begin
      for (int v = 0; v < NUM_VCS; v++) begin
        rx_pop[p][v] = (rx_count[p][v] > 0) && ($urandom_range(0, 99) >= stall_pct);
        if (rx_pop[p][v]) rx_count[p][v]--;
      end
    end
    for (int p = 0; p < PORTS; p++) begin
      if (out_valid[p]) begin
        if (p < NUM_DIRS && nb_reset[p]) begin
          // the router learns of the reset one cycle late, so one flit may still leave
          if (cycle > nb_down_start[p] + 1) fail($sformatf("port %0d: flit sent on a down link", p));
          ignored++;
        end else begin
          receive(p, out_flit[p]);
        end
      end
    end
    for (int p = 0; p < PORTS; p++) begin
      for (int v = 0; v < NUM_VCS; v++) begin
        out_credit[p][v] = rx_credit_next[p][v] && rst_n;
        rx_credit_next[p][v] = rx_pop[p][v] && !(p < NUM_DIRS && (nb_reset[p] || nb_recover[p]));
      end
    end
    for (int d = 0; d < NUM_DIRS; d++) begin
      if (nb_recover[d]) begin
        bit empty;
        empty = 1'b1;
        for (int v = 0; v < NUM_VCS; v++) if (rx_count[d][v] != 0) empty = 1'b0;
        if (empty) nb_recover[d] = 1'b0;
      end
      nb_up[d] = !nb_reset[d] && !nb_recover[d];
      if (!nb_up[d]) last_down[d] = cycle;
    end

    // send side: credits and link-up
    for (int d = 0; d < NUM_DIRS; d++) begin
      if (in_credit[d] != '0 && !dut_up[d]) fail($sformatf("port %0d: credit returned while link-up is low", d));
    end
    for (int p = 0; p < PORTS; p++) begin
      for (int v = 0; v < NUM_VCS; v++) begin
        if (in_credit[p][v]) begin
          send_credit[p][v]++;
          if (send_credit[p][v] > DEPTH) fail($sformatf("port %0d vc %0d: credit above the buffer depth", p, v));
        end
      end
      if (p < NUM_DIRS) begin
        bit view;
        view = late_on ? up_hist[p][1] : dut_up[p];
        if (send_view_up[p] && !view && !nb_reset[p]) sender_link_fall(p);
        if (nb_reset[p] || !view) begin
          for (int v = 0; v < NUM_VCS; v++) send_credit[p][v] = 0;
        end else if (!send_view_up[p]) begin
          for (int v = 0; v < NUM_VCS; v++) send_credit[p][v] = DEPTH;
        end
        send_view_up[p] = !nb_reset[p] && view;
        send_seen_up[p] = !nb_reset[p] && dut_up[p];
        up_hist[p][1] = up_hist[p][0];
        up_hist[p][0] = dut_up[p];
      end
    end

    // send side: one flit per port
    in_valid = '0;
    for (int p = 0; p < PORTS; p++) begin
      int cand[$];
      int v;
      int id;
      if (p < NUM_DIRS ? nb_reset[p] || (!rst_n && !late_on) : !rst_n) continue;
      for (int c = 0; c < NUM_VCS; c++) begin
        if (send_credit[p][c] > 0 && (send_cur[p][c] >= 0 || (generate_on && (!flows_on || (flow_out[p] >= 0 && flow_vc[p] == c))))) begin
          cand.push_back(c);
        end
      end
      if (cand.size() == 0) continue;
      if (!(p == LOCAL && inject_first) && $urandom_range(0, 99) >= send_pct) continue;
      v = cand[$urandom_range(0, cand.size() - 1)];
      if (send_cur[p][v] < 0) begin
        int dst;
        int len;
        if (!flows_on && !(p == LOCAL && inject_first) && $urandom_range(0, 99) >= gen_pct) continue;
        dst = flows_on ? dst_for_out(flow_out[p]) : pick_dst(p);
        len = ($urandom_range(0, 99) < long_pct) ? MAX_LEN : 1;
        send_cur[p][v] = new_packet(p, v, dst, len);
        send_idx[p][v] = 0;
      end
      id = send_cur[p][v];
      in_valid[p] = 1'b1;
      in_flit[p] = pkt_flit[id][send_idx[p][v]];
      if (p < NUM_DIRS && !dut_up[p]) begin
        late_flit[flit_key(in_flit[p])] = 1'b1;
        pkt_reset[id] = 1'b1;
        if (!rst_n) late_in_reset++;
        else if (wake_count <= WAKE_CYCLES + 1) late_dropped++;
        else late_recovery++;
      end
      if (send_idx[p][v] == 0) flit_t_in[id] = cycle;
      send_idx[p][v]++;
      pkt_sent[id]++;
      send_credit[p][v]--;
      if (send_idx[p][v] == pkt_len[id]) send_cur[p][v] = -1;
    end
    inject_first = 1'b0;
  endtask

  function automatic bit senders_idle();
    for (int p = 0; p < PORTS; p++) begin
      for (int v = 0; v < NUM_VCS; v++) begin
        if (send_cur[p][v] >= 0) return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // a packet that is not complete must be explained by a link or router reset
  function automatic bit explained(int id);
    if (pkt_done[id] || pkt_reset[id]) return 1'b1;
    if (pkt_port[id] < 0) return (pkt_out[id] != LOCAL) && (last_down[pkt_out[id]] >= pkt_t0[id]);
    return pkt_rx_drop[id];
  endfunction

  task automatic drain(string phase);
    int idle;
    generate_on = 1'b0;
    idle = 0;
    while (idle < 200) begin
      step();
      idle = (senders_idle() && out_valid == '0) ? idle + 1 : 0;
    end
    // every credit is back, so a dropped flit has returned none
    for (int p = 0; p < PORTS; p++) begin
      if (p < NUM_DIRS && !send_view_up[p]) continue;
      for (int v = 0; v < NUM_VCS; v++) begin
        if (send_credit[p][v] != DEPTH) begin
          fail($sformatf("%s: port %0d vc %0d holds %0d credits after the drain", phase, p, v, send_credit[p][v]));
        end
      end
    end
    for (int id = 0; id < num_pkts; id++) begin
      if (!explained(id)) begin
        dropped++;
        fail($sformatf("%s: packet %0d from port %0d vc %0d to port %0d lost (%0d of %0d flits, cut %0d)",
                       phase, id, pkt_src[id], pkt_vc[id], pkt_out[id], pkt_got[id], pkt_len[id], pkt_cut[id]));
      end
    end
  endtask

  // every packet counted from first: complete and on its XY port
  task automatic require_clean(int first, string phase);
    for (int id = first; id < num_pkts; id++) begin
      if (!pkt_done[id] || pkt_got[id] != pkt_len[id] || pkt_port[id] != pkt_out[id]) begin
        fail($sformatf("%s: packet %0d not delivered intact", phase, id));
      end
    end
  endtask

  // one packet on every VC from every port to every legal output
  task automatic probe(string phase);
    int first;
    first = num_pkts;
    for (int out = 0; out < PORTS; out++) begin
      for (int p = 0; p < PORTS; p++) begin
        if (!legal_in(p, out)) continue;
        for (int v = 0; v < NUM_VCS; v++) begin
          void'(new_packet(p, v, dst_for_out(out), MAX_LEN));
        end
      end
    end
    // the probe packets are sent in order by a simple loop over the store
    for (int id = first; id < num_pkts; id++) begin
      int p;
      int v;
      p = pkt_src[id];
      v = pkt_vc[id];
      while (send_cur[p][v] >= 0) step();
      send_cur[p][v] = id;
      send_idx[p][v] = 0;
    end
    drain(phase);
    require_clean(first, phase);
  endtask

  task automatic measure_throughput();
    longint start[PORTS];
    int window;
    // a permutation: every output has exactly one source
    flow_out[DIR_W] = DIR_E;
    flow_out[DIR_E] = DIR_W;
    flow_out[DIR_N] = DIR_S;
    flow_out[DIR_S] = DIR_N;
    flow_out[LOCAL] = LOCAL;
    for (int p = 0; p < PORTS; p++) flow_vc[p] = p % NUM_VCS;
    stall_pct = 0;
    send_pct = 100;
    long_pct = 100;
    flows_on = 1'b1;
    generate_on = 1'b1;
    repeat (50) step();
    for (int p = 0; p < PORTS; p++) start[p] = out_flits[p];
    window = 2000;
    repeat (window) step();
    for (int p = 0; p < PORTS; p++) begin
      $display("  throughput port %0d: %0d flits in %0d cycles", p, out_flits[p] - start[p], window);
      if (out_flits[p] - start[p] != window) fail($sformatf("port %0d: below one flit a cycle", p));
    end
    flows_on = 1'b0;
    drain("throughput");
  endtask

  task automatic measure_latency();
    int first;
    lat_sum = 0;
    lat_count = 0;
    lat_min = 1 << 30;
    lat_max = 0;
    first = num_pkts;
    stall_pct = 0;
    for (int out = 0; out < PORTS; out++) begin
      for (int p = 0; p < PORTS; p++) begin
        int id;
        if (!legal_in(p, out)) continue;
        id = new_packet(p, p % NUM_VCS, dst_for_out(out), 1);
        send_cur[p][p % NUM_VCS] = id;
        send_idx[p][p % NUM_VCS] = 0;
        repeat (8) step();
      end
    end
    drain("latency");
    require_clean(first, "latency");
    $display("  per-hop latency: min %0d, max %0d cycles over %0d packets", lat_min, lat_max, lat_count);
    if (lat_min != HOP_CYCLES || lat_max != HOP_CYCLES) fail("unloaded latency differs from the stated hop latency");
  endtask

  task automatic random_phase(string phase, int cycles, int down_pct);
    generate_on = 1'b1;
    for (int c = 0; c < cycles; c++) begin
      if ($urandom_range(0, 999) < 5) stall_pct = $urandom_range(0, 90);
      if ($urandom_range(0, 999) < 2) stall_pct = 100;
      if (down_pct > 0 && $urandom_range(0, 9999) < down_pct) begin
        int d;
        d = $urandom_range(0, NUM_DIRS - 1);
        if (!nb_reset[d] && !nb_recover[d]) neighbor_reset(d, $urandom_range(3, 60));
      end
      step();
    end
    stall_pct = 10;
    drain(phase);
  endtask

  // A neighbor resets while its second line write stands in the input behind the first one,
  // whose output is stalled. The router must hold its link-up low while the input holds
  // flits, close the cut packet with one error tail, and take the neighbor's next line write
  // whole from full credits.
  task automatic cut_mid_packet(int d);
    int whole;
    int cut;
    int next;
    int n;
    longint tails;
    drain("before the cut packet");
    stall_pct = 100;
    send_pct = 100;
    tails = err_tails;
    whole = new_packet(d, 0, HERE_Y * 4 + HERE_X, MAX_LEN);
    send_cur[d][0] = whole;
    send_idx[d][0] = 0;
    n = 0;
    while (send_cur[d][0] >= 0 && n < 100) begin
      step();
      n++;
    end
    cut = new_packet(d, 0, HERE_Y * 4 + HERE_X, MAX_LEN);
    send_cur[d][0] = cut;
    send_idx[d][0] = 0;
    while (pkt_sent[cut] < 2 && n < 200) begin
      step();
      n++;
    end
    if (pkt_sent[cut] != 2) fail("cut packet: the neighbor could not send two flits");
    neighbor_reset(d, 4);
    // the router sees the fall one cycle after the neighbor's reset begins
    n = 0;
    while (dut_up[d] && n < 4) begin
      step();
      n++;
    end
    if (dut_up[d]) fail("link-up did not fall after the neighbor's reset");
    repeat (40) begin
      step();
      if (dut_up[d]) fail("link-up rose while the input still held flits");
    end
    stall_pct = 0;
    n = 0;
    while (!dut_up[d] && n < 100) begin
      step();
      n++;
    end
    if (!dut_up[d]) fail("link-up did not rise once the input was empty");
    if (!pkt_done[whole] || pkt_got[whole] != pkt_len[whole]) fail("the whole packet ahead of the cut was lost");
    if (!pkt_done[cut] || err_tails != tails + 1) fail("the cut packet was not closed by one error tail");
    repeat (4) step();
    next = new_packet(d, 0, HERE_Y * 4 + HERE_X, MAX_LEN);
    send_cur[d][0] = next;
    send_idx[d][0] = 0;
    drain("after the cut packet");
    if (!pkt_done[next] || pkt_got[next] != pkt_len[next]) fail("line write after the cut not delivered whole");
    send_pct = 80;
  endtask

  task automatic router_reset(int cycles);
    excuse_all();
    rst_n = 1'b0;
    for (int p = 0; p < PORTS; p++) begin
      for (int v = 0; v < NUM_VCS; v++) begin
        if (send_cur[p][v] >= 0) pkt_reset[send_cur[p][v]] = 1'b1;
        if (p == LOCAL) begin
          send_cur[p][v] = -1;
          rx_count[p][v] = 0;
          rx_open[p][v] = -1;
          rx_credit_next[p][v] = 1'b0;
        end
      end
    end
    repeat (cycles) step();
    release_pending = 1'b1;
    step();
  endtask

  initial begin
    int first;
    num_pkts = 0;
    cycle = 0;
    errors = 0;
    for (int p = 0; p < PORTS; p++) begin
      last_down[p] = -1000;
      send_seen_up[p] = 1'b0;
      send_view_up[p] = 1'b0;
      out_flits[p] = 0;
      flow_out[p] = -1;
      flow_vc[p] = 0;
      for (int v = 0; v < NUM_VCS; v++) begin
        send_cur[p][v] = -1;
        send_credit[p][v] = 0;
        send_seq[p][v] = 0;
        rx_count[p][v] = 0;
        rx_credit_next[p][v] = 1'b0;
        rx_open[p][v] = -1;
        for (int s = 0; s < PORTS; s++) rx_last_seq[p][s][v] = -1;
      end
    end
    for (int d = 0; d < NUM_DIRS; d++) begin
      nb_reset[d] = 1'b0;
      nb_recover[d] = 1'b0;
      nb_flap_left[d] = 0;
    end
    flap_on = 1'b0;
    late_on = 1'b0;
    late_in_reset = 0;
    late_dropped = 0;
    late_recovery = 0;
    for (int d = 0; d < NUM_DIRS; d++) begin
      up_hist[d][0] = 1'b0;
      up_hist[d][1] = 1'b0;
    end
    in_valid = '0;
    in_flit = '0;
    out_credit = '0;
    nb_up = '1;
    gen_pct = 30;
    send_pct = 70;
    long_pct = 40;
    stall_pct = 20;
    generate_on = 1'b0;
    flows_on = 1'b0;
    inject_first = 1'b0;
    release_pending = 1'b0;

    rst_n = 1'b0;
    repeat (5) step();
    rst_n = 1'b1;
    for (int v = 0; v < NUM_VCS; v++) send_credit[LOCAL][v] = DEPTH;
    repeat (WAKE_CYCLES + 2) step();

    $display("latency");
    measure_latency();
    $display("throughput");
    measure_throughput();

    $display("random traffic with credit stalls");
    first = num_pkts;
    send_pct = 80;
    random_phase("random", 20000, 0);
    require_clean(first, "random");

    $display("random traffic with link-down events");
    random_phase("link down", 40000, 40);
    flap_on = 1'b1;
    random_phase("link flaps", 20000, 40);
    flap_on = 1'b0;
    probe("probe after link down");

    $display("neighbor reset in mid-packet");
    cut_mid_packet(DIR_W);
    cut_mid_packet(DIR_N);

    $display("router reset in mid-traffic");
    generate_on = 1'b1;
    repeat (2000) step();
    router_reset($urandom_range(1, 10));
    // packets offered while the router wakes are turned away from its links
    repeat (WAKE_CYCLES + 2) step();
    first = num_pkts;
    random_phase("after reset", 5000, 0);
    require_clean(first, "after reset");
    probe("probe after reset");

    $display("late senders and short router resets");
    late_on = 1'b1;
    generate_on = 1'b1;
    for (int r = 0; r < 40; r++) begin
      repeat ($urandom_range(30, 300)) step();
      router_reset($urandom_range(0, 2));
      repeat (WAKE_CYCLES + 2) step();
    end
    random_phase("late senders", 10000, 40);
    probe("probe after late senders");
    late_on = 1'b0;
    $display("  late flits: %0d dropped after a reset, %0d in reset, %0d during recovery", late_dropped,
             late_in_reset, late_recovery);
    if (late_dropped == 0) fail("no flit arrived between a reset and the rise of link-up");

    $display("  %0d packets, %0d delivered, %0d undeliverable, %0d error tails, %0d flits ignored in reset",
             num_pkts, delivered, undelivered, err_tails, ignored);
    if (errors == 0) $display("router: PASS");
    else $display("router: FAIL");
    $finish;
  end

endmodule
