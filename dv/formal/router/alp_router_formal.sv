module alp_router_formal
  import alp_pkg::*;
#(
  parameter int unsigned DEPTH = 2,
  parameter bit LINK_DOWN = 1'b1,
  parameter logic [NUM_VCS-1:0] VC_SET = 4'b0101,
  parameter bit INVARIANTS = 1'b0,
  localparam int unsigned PORTS = NUM_PORTS_ROUTER,
  localparam int unsigned PORT_W = $clog2(NUM_PORTS_ROUTER),
  localparam int unsigned CNT_W = $clog2(DEPTH + 1)
) (
  input logic i_clk,
  input logic i_rst_n,

  input logic  [NUM_DIRS-1:0]           i_link_up,
  input logic  [PORTS-1:0]              i_valid,
  input flit_t [PORTS-1:0]              i_flit,
  input logic  [PORTS-1:0][NUM_VCS-1:0] i_pop,

  input logic [PORT_W-1:0] i_watch_in,
  input logic [PORT_W-1:0] i_watch_out,
  input logic [VC_W-1:0]   i_watch_vc
);

  localparam int unsigned HERE_X = 1;
  localparam int unsigned HERE_Y = 1;
  localparam int unsigned MARK_W = 2;
  localparam int unsigned DST_LSB = FLIT_W - PKT_HEAD_W + PKT_RET_W;

  // payload fields that the router carries without looking at them
  localparam int unsigned MARK_LSB = 0;
  localparam int unsigned SRC_LSB = MARK_LSB + MARK_W;
  localparam int unsigned FLAG_LSB = SRC_LSB + PORT_W;

  logic  [PORTS-1:0]              out_valid;
  flit_t [PORTS-1:0]              out_flit;
  logic  [PORTS-1:0][NUM_VCS-1:0] out_credit;
  logic  [PORTS-1:0][NUM_VCS-1:0] in_credit;
  logic  [NUM_DIRS-1:0]           dut_up;

  alp_router #(
    .MESH_X(HERE_X),
    .MESH_Y(HERE_Y),
    .DEPTH(DEPTH),
    .WAKE_CYCLES(1)
  ) u_dut (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .o_link_valid(out_valid[NUM_DIRS-1:0]),
    .o_link_flit(out_flit[NUM_DIRS-1:0]),
    .i_link_credit(in_credit[NUM_DIRS-1:0]),
    .i_link_up(i_link_up),
    .i_link_valid(i_valid[NUM_DIRS-1:0]),
    .i_link_flit(i_flit[NUM_DIRS-1:0]),
    .o_link_credit(out_credit[NUM_DIRS-1:0]),
    .o_link_up(dut_up),
    .i_inj_valid(i_valid[PORT_LOCAL]),
    .i_inj_flit(i_flit[PORT_LOCAL]),
    .o_inj_credit(out_credit[PORT_LOCAL]),
    .o_ej_valid(out_valid[PORT_LOCAL]),
    .o_ej_flit(out_flit[PORT_LOCAL]),
    .i_ej_credit(in_credit[PORT_LOCAL])
  );

  // start in reset
  logic reset_seen_r = 1'b0;

  always_ff @(posedge i_clk) begin
    reset_seen_r <= reset_seen_r || !i_rst_n;
  end

  // neighbor liveness, the local port counting as always alive
  logic [PORTS-1:0] alive;
  logic [PORTS-1:0] alive_r;
  logic [PORTS-1:0] alive_rr;
  logic [PORTS-1:0] peer_up;
  logic [PORTS-1:0] seen_up_r;

  assign alive = {1'b1, i_link_up};
  assign peer_up = {1'b1, dut_up};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      alive_r <= '0;
      alive_rr <= '0;
    end else begin
      alive_r <= alive;
      alive_rr <= alive_r;
    end
  end

  logic [PORTS-1:0][NUM_VCS-1:0][CNT_W:0] rx_count_r;
  logic [PORTS-1:0][NUM_VCS-1:0] rx_open_r;

  // senders: credits, packet framing and payload tags
  logic [PORTS-1:0][NUM_VCS-1:0][CNT_W-1:0] send_credit_r;
  logic [PORTS-1:0][NUM_VCS-1:0] send_open_r;
  logic watched_in;

  assign watched_in = i_valid[i_watch_in] && (i_flit[i_watch_in].vc == i_watch_vc);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      send_open_r <= '0;
      seen_up_r <= '0;
      for (int p = 0; p < PORTS; p++) begin
        for (int v = 0; v < NUM_VCS; v++) begin
          send_credit_r[p][v] <= (p == PORT_LOCAL) ? CNT_W'(DEPTH) : '0;
        end
      end
    end else begin
      for (int p = 0; p < PORTS; p++) begin
        seen_up_r[p] <= alive[p] && peer_up[p];
        for (int v = 0; v < NUM_VCS; v++) begin
          if (!alive[p] || !peer_up[p]) begin
            send_credit_r[p][v] <= '0;
            send_open_r[p][v] <= 1'b0;
          end else if (!seen_up_r[p]) begin
            send_credit_r[p][v] <= CNT_W'(DEPTH);
          end else begin
            send_credit_r[p][v] <= send_credit_r[p][v] + CNT_W'(out_credit[p][v])
              - CNT_W'(i_valid[p] && (i_flit[p].vc == VC_W'(v)));
          end
          if (alive[p] && i_valid[p] && (i_flit[p].vc == VC_W'(v))) begin
            send_open_r[p][v] <= !i_flit[p].tail;
          end
        end
      end
    end
  end

  function automatic logic [PORT_W-1:0] xy_out(logic [CLUSTER_W-1:0] dst);
    if (int'(dst[1:0]) > HERE_X) return PORT_W'(DIR_E);
    if (int'(dst[1:0]) < HERE_X) return PORT_W'(DIR_W);
    if (int'(dst[3:2]) > HERE_Y) return PORT_W'(DIR_S);
    if (int'(dst[3:2]) < HERE_Y) return PORT_W'(DIR_N);
    return PORT_W'(PORT_LOCAL);
  endfunction

  // the outputs toward which XY routing can bring a packet in through port p
  function automatic logic legal(int p, logic [PORT_W-1:0] out);
    if (p == PORT_LOCAL || out == PORT_W'(PORT_LOCAL)) return 1'b1;
    if (p == DIR_W || p == DIR_E) return int'(out) != p;
    return int'(out) == (p + 2) % NUM_DIRS;
  endfunction

  // watch choice held from reset
  logic [PORT_W-1:0] watch_in_r;
  logic [PORT_W-1:0] watch_out_r;
  logic [VC_W-1:0] watch_vc_r;

  always_ff @(posedge i_clk) begin
    watch_in_r <= i_watch_in;
    watch_out_r <= i_watch_out;
    watch_vc_r <= i_watch_vc;
  end

  // Two flits of the watched stream are marked, the second one after the first. The marks
  // can fall on any two, so order and uniqueness hold for every pair of flits.
  localparam logic [MARK_W-1:0] MARK_FIRST = 2'd1;
  localparam logic [MARK_W-1:0] MARK_SECOND = 2'd2;

  logic first_sent_r;
  logic second_sent_r;
  logic first_out_r;
  logic second_out_r;
  logic first_last_credit_r;
  logic [MARK_W-1:0] in_mark;
  logic [MARK_W-1:0] allowed_mark;

  assign in_mark = i_flit[i_watch_in].data[MARK_LSB+:MARK_W];
  assign allowed_mark = !first_sent_r ? MARK_FIRST : (!second_sent_r ? MARK_SECOND : '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      first_sent_r <= 1'b0;
      second_sent_r <= 1'b0;
    end else if (watched_in) begin
      if (in_mark == MARK_FIRST) begin
        first_sent_r <= 1'b1;
        first_last_credit_r <= (send_credit_r[i_watch_in][i_watch_vc] == CNT_W'(1))
          && i_flit[i_watch_in].head && i_flit[i_watch_in].tail;
      end
      if (in_mark == MARK_SECOND) begin
        second_sent_r <= 1'b1;
      end
    end
  end

  // input rules; the ones that read harness state are sampled at the clock edge, so
  // that the simulation driver can change the inputs away from it
  logic inputs_ok;

  always_comb begin
    if (!reset_seen_r) begin
      assume (!i_rst_n);
    end
    inputs_ok = (int'(i_watch_in) < PORTS) && (int'(i_watch_out) < PORTS) && VC_SET[i_watch_vc];
    if (reset_seen_r) begin
      inputs_ok = inputs_ok && (i_watch_in == watch_in_r) && (i_watch_out == watch_out_r)
        && (i_watch_vc == watch_vc_r);
    end
    if (!LINK_DOWN) begin
      inputs_ok = inputs_ok && (i_link_up == '1);
    end
    for (int d = 0; d < NUM_DIRS; d++) begin
      // a neighbor's reset keeps its link-up low for two cycles at least
      inputs_ok = inputs_ok && !(reset_seen_r && alive_rr[d] && !alive_r[d] && i_link_up[d]);
    end
    for (int p = 0; p < PORTS && reset_seen_r; p++) begin
      if (i_valid[p]) begin
        inputs_ok = inputs_ok && alive[p] && peer_up[p] && seen_up_r[p] && VC_SET[i_flit[p].vc]
          && (send_credit_r[p][i_flit[p].vc] != '0)
          && (i_flit[p].head == !send_open_r[p][i_flit[p].vc])
          && (i_flit[p].data[SRC_LSB+:PORT_W] == PORT_W'(p))
          && (i_flit[p].data[FLAG_LSB+:2] == {i_flit[p].head, i_flit[p].tail})
          && (i_flit[p].poison == 2'b00);
        if (i_flit[p].head) begin
          inputs_ok = inputs_ok && !i_flit[p].data[FLIT_W-1]
            && legal(p, xy_out(i_flit[p].data[DST_LSB+:CLUSTER_W]));
        end
      end
      for (int v = 0; v < NUM_VCS; v++) begin
        inputs_ok = inputs_ok && (!i_pop[p][v] || (rx_count_r[p][v] != '0));
      end
    end
    for (int p = 0; p < PORTS && reset_seen_r; p++) begin
      if (i_valid[p] && !(watched_in && PORT_W'(p) == i_watch_in)) begin
        inputs_ok = inputs_ok && (i_flit[p].data[MARK_LSB+:MARK_W] == '0);
      end
    end
    if (reset_seen_r && watched_in) begin
      inputs_ok = inputs_ok && (in_mark == '0 || in_mark == allowed_mark);
      if (i_flit[i_watch_in].head) begin
        inputs_ok = inputs_ok && (xy_out(i_flit[i_watch_in].data[DST_LSB+:CLUSTER_W]) == i_watch_out);
      end
    end
  end

  m_inputs: assume property (@(posedge i_clk) inputs_ok);

  // receivers: a buffer count per VC, credits returned on pops
  assign in_credit = i_pop;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rx_count_r <= '0;
      rx_open_r <= '0;
    end else begin
      for (int p = 0; p < PORTS; p++) begin
        for (int v = 0; v < NUM_VCS; v++) begin
          if (!alive[p]) begin
            rx_count_r[p][v] <= '0;
            rx_open_r[p][v] <= 1'b0;
          end else begin
            rx_count_r[p][v] <= rx_count_r[p][v] - (CNT_W + 1)'(i_pop[p][v])
              + (CNT_W + 1)'(out_valid[p] && (out_flit[p].vc == VC_W'(v)));
            if (out_valid[p] && (out_flit[p].vc == VC_W'(v))) begin
              rx_open_r[p][v] <= !out_flit[p].tail;
            end
          end
        end
      end
    end
  end

  // flits of each source inside the router, links always up
  logic [PORTS-1:0][NUM_VCS-1:0][CNT_W:0] inside_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      inside_r <= '0;
    end else begin
      for (int p = 0; p < PORTS; p++) begin
        for (int v = 0; v < NUM_VCS; v++) begin
          logic [CNT_W:0] count;
          count = inside_r[p][v] + (CNT_W + 1)'(i_valid[p] && (i_flit[p].vc == VC_W'(v)));
          for (int o = 0; o < PORTS; o++) begin
            if (out_valid[o] && (out_flit[o].vc == VC_W'(v))
                && (out_flit[o].data[SRC_LSB+:PORT_W] == PORT_W'(p))) begin
              count = count - 1'b1;
            end
          end
          inside_r[p][v] <= count;
        end
      end
    end
  end

  // the watched stream at the output
  logic [PORTS-1:0] watched_out;
  logic [MARK_W-1:0] out_mark;

  always_comb begin
    out_mark = '0;
    for (int o = 0; o < PORTS; o++) begin
      watched_out[o] = out_valid[o] && (out_flit[o].vc == watch_vc_r)
        && (out_flit[o].data[SRC_LSB+:PORT_W] == watch_in_r);
      if (watched_out[o]) begin
        out_mark = out_mark | out_flit[o].data[MARK_LSB+:MARK_W];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      first_out_r <= 1'b0;
      second_out_r <= 1'b0;
    end else if (watched_out != '0) begin
      first_out_r <= first_out_r || (out_mark == MARK_FIRST);
      second_out_r <= second_out_r || (out_mark == MARK_SECOND);
    end
  end

  logic checking;
  logic [PORTS-1:0][NUM_VCS-1:0] rx_room;
  logic [PORTS-1:0][NUM_VCS-1:0] send_credit_ok;
  logic [PORTS-1:0][NUM_VCS-1:0] conserved;
  logic [PORTS-1:0][NUM_VCS-1:0] framed;
  logic [PORTS-1:0] flags_ok;
  logic watched_ok;
  logic watched_sent;
  logic watched_place;

  assign checking = reset_seen_r && i_rst_n;

  always_comb begin
    for (int p = 0; p < PORTS; p++) begin
      flags_ok[p] = !out_valid[p] || (out_flit[p].data[FLAG_LSB+:2] == {out_flit[p].head, out_flit[p].tail});
      for (int v = 0; v < NUM_VCS; v++) begin
        rx_room[p][v] = !(out_valid[p] && alive[p] && (out_flit[p].vc == VC_W'(v)))
          || (rx_count_r[p][v] < (CNT_W + 1)'(DEPTH));
        send_credit_ok[p][v] = (send_credit_r[p][v] <= CNT_W'(DEPTH))
          && !(out_credit[p][v] && seen_up_r[p] && (send_credit_r[p][v] == CNT_W'(DEPTH)));
        conserved[p][v] = !seen_up_r[p] || LINK_DOWN
          || ((CNT_W + 1)'(send_credit_r[p][v]) + inside_r[p][v] == (CNT_W + 1)'(DEPTH));
        framed[p][v] = !(out_valid[p] && alive[p] && (out_flit[p].vc == VC_W'(v)))
          || (out_flit[p].head == !rx_open_r[p][v]);
      end
    end
    watched_place = 1'b1;
    for (int o = 0; o < PORTS; o++) begin
      if (watched_out[o]) begin
        watched_place = watched_place && (PORT_W'(o) == watch_out_r);
      end
    end
    watched_ok = (watched_out == '0) || (out_mark != MARK_SECOND) || first_out_r;
    watched_sent = (watched_out == '0) || ((inside_r[watch_in_r][watch_vc_r] != '0)
      && (out_mark != MARK_FIRST || (first_sent_r && !first_out_r))
      && (out_mark != MARK_SECOND || (second_sent_r && !second_out_r)));
  end

  // credits: a receiver never overflows, a sender never gets back more than its depth,
  // and with the links up every credit is either at the sender or held by a flit inside
  a_rx_room: assert property (@(posedge i_clk) !checking || (rx_room == '1));
  a_send_credit: assert property (@(posedge i_clk) !checking || (send_credit_ok == '1));
  a_conserve: assert property (@(posedge i_clk) !checking || (conserved == '1));

  // no loss, duplication or reordering of the watched stream, which keeps its flags
  a_order: assert property (@(posedge i_clk) !checking || LINK_DOWN || watched_ok);
  a_no_phantom: assert property (@(posedge i_clk) !checking || LINK_DOWN || watched_sent);
  a_route: assert property (@(posedge i_clk) !checking || LINK_DOWN || watched_place);
  a_one_output: assert property (@(posedge i_clk) !checking || ((watched_out & (watched_out - 1'b1)) == '0));
  a_framing: assert property (@(posedge i_clk) !checking || (framed == '1));
  a_flags: assert property (@(posedge i_clk) !checking || LINK_DOWN || (flags_ok == '1));


  // Invariants for the unbounded proofs. They tie the router's buffers, allocator and
  // output registers to the harness's senders, receivers and marks, so that induction
  // starts only from states that reset can reach.
  localparam int unsigned ENTRY_W = $bits(flit_t) + PORT_W;
  localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  logic [PORTS-1:0][NUM_VCS-1:0] mid;
  logic [PORTS-1:0][NUM_VCS-1:0] in_ok;
  logic [PORTS-1:0][NUM_VCS-1:0][CNT_W:0] first_count;
  logic [PORTS-1:0][NUM_VCS-1:0][CNT_W:0] second_count;
  logic [PORTS-1:0][NUM_VCS-1:0][CNT_W:0] first_pos;
  logic [PORTS-1:0][NUM_VCS-1:0][CNT_W:0] second_pos;
  logic [PORTS-1:0][NUM_VCS-1:0][PORT_W-1:0] cur_out;
  logic [PORTS-1:0] out_ok;
  logic [PORTS-1:0][NUM_VCS-1:0] busy;
  logic [PORTS-1:0][NUM_VCS-1:0] drop;
  logic [PORTS-1:0][NUM_VCS-1:0][CNT_W-1:0] out_credit_r;
  logic [PORTS-1:0] out_valid_r;
  flit_t [PORTS-1:0] out_flit_r;
  logic [PORTS-1:0] up_view;
  logic [PORTS-1:0] in_up;
  logic [PORTS-1:0] in_recover;
  logic [PORTS-1:0][NUM_VCS-1:0] in_open;
  logic [PORTS-1:0][NUM_VCS-1:0] in_err;
  logic [PORTS-1:0][NUM_VCS-1:0] in_credit_r;
  logic awake;

  function automatic logic is_err_tail(flit_t flit);
    return !flit.head && flit.tail && (flit.poison == ERR_TAIL_POISON) && (flit.data == ERR_TAIL_DATA);
  endfunction

  assign up_view = u_dut.up_r;
  assign awake = u_dut.awake;
  assign cur_out = u_dut.u_alloc.cur_out_r;

  for (genvar o = 0; o < PORTS; o++) begin : g_out_view
    assign busy[o] = u_dut.g_out[o].u_output.busy_r;
    assign drop[o] = u_dut.g_out[o].u_output.drop_r;
    assign out_credit_r[o] = u_dut.g_out[o].u_output.credit_r;
    assign out_valid_r[o] = u_dut.g_out[o].u_output.valid_r;
    assign out_flit_r[o] = u_dut.g_out[o].u_output.flit_r;
  end

  for (genvar p = 0; p < PORTS; p++) begin : g_in_view
    assign in_up[p] = u_dut.g_in[p].u_input.up_r;
    assign in_recover[p] = u_dut.g_in[p].u_input.recover_r;
    assign in_open[p] = u_dut.g_in[p].u_input.open_r;
    assign in_err[p] = u_dut.g_in[p].u_input.err_pending_r;
    assign in_credit_r[p] = u_dut.g_in[p].u_input.credit_r;

    for (genvar v = 0; v < NUM_VCS; v++) begin : g_vc_view
      logic [CNT_W-1:0] count;
      logic [PTR_W-1:0] rd_ptr;
      logic [PTR_W-1:0] wr_ptr;
      logic [DEPTH-1:0][ENTRY_W-1:0] mem;
      flit_t [DEPTH-1:0] entry;
      logic [DEPTH-1:0][PORT_W-1:0] route;
      logic [PORTS-1:0] carried;

      assign count = u_dut.g_in[p].u_input.g_vc[v].u_buffer.count_r;
      assign rd_ptr = u_dut.g_in[p].u_input.g_vc[v].u_buffer.rd_ptr_r;
      assign wr_ptr = u_dut.g_in[p].u_input.g_vc[v].u_buffer.wr_ptr_r;
      assign mem = u_dut.g_in[p].u_input.g_vc[v].u_buffer.mem_r;

      // entries in queue order, the oldest first
      always_comb begin
        for (int i = 0; i < DEPTH; i++) begin
          logic [ENTRY_W-1:0] word;
          word = mem[(int'(rd_ptr) + i) % DEPTH];
          entry[i] = flit_t'(word[ENTRY_W-1:PORT_W]);
          route[i] = word[PORT_W-1:0];
        end
      end

      always_comb begin
        logic marked;
        logic watched;
        logic ok;
        marked = (PORT_W'(p) == watch_in_r) && (VC_W'(v) == watch_vc_r);
        watched = !LINK_DOWN && marked;
        ok = (count <= CNT_W'(DEPTH)) && (int'(wr_ptr) == (int'(rd_ptr) + int'(count)) % DEPTH)
          && (int'(rd_ptr) < DEPTH);
        ok = ok && (VC_SET[v] || ((count == '0) && !in_open[p][v]));
        ok = ok && (!in_err[p][v] || in_recover[p]) && (!in_recover[p] || (in_err[p][v] == in_open[p][v]));
        first_count[p][v] = '0;
        second_count[p][v] = '0;
        first_pos[p][v] = '0;
        second_pos[p][v] = '0;

        // buffer contents: whole packets in order, ended by the open flag
        for (int i = 0; i < DEPTH; i++) begin
          if (i < int'(count)) begin
            ok = ok && (entry[i].vc == VC_W'(v)) && (LINK_DOWN || !is_err_tail(entry[i]));
            if (!is_err_tail(entry[i])) begin
              ok = ok && (entry[i].poison == 2'b00) && (entry[i].data[SRC_LSB+:PORT_W] == PORT_W'(p))
                && (entry[i].data[FLAG_LSB+:2] == {entry[i].head, entry[i].tail});
              if (entry[i].head) begin
                ok = ok && !entry[i].data[FLIT_W-1] && (route[i] == xy_out(entry[i].data[DST_LSB+:CLUSTER_W]))
                  && legal(p, route[i]) && (!watched || (route[i] == watch_out_r));
              end
              if (!marked) begin
                ok = ok && (entry[i].data[MARK_LSB+:MARK_W] == '0);
              end else begin
                ok = ok && (entry[i].data[MARK_LSB+:MARK_W] != 2'd3);
                if (entry[i].data[MARK_LSB+:MARK_W] == MARK_FIRST) begin
                  first_count[p][v] = first_count[p][v] + 1'b1;
                  first_pos[p][v] = (CNT_W + 1)'(i);
                end
                if (entry[i].data[MARK_LSB+:MARK_W] == MARK_SECOND) begin
                  second_count[p][v] = second_count[p][v] + 1'b1;
                  second_pos[p][v] = (CNT_W + 1)'(i);
                end
              end
            end
            if (i + 1 < int'(count)) begin
              ok = ok && (entry[i+1].head == entry[i].tail);
            end else begin
              ok = ok && (entry[i].tail == !in_open[p][v]);
            end
          end
        end

        // the packet whose head has left owns its output VC
        mid[p][v] = (count != '0) ? !entry[0].head : in_open[p][v];
        if (mid[p][v]) begin
          ok = ok && (int'(cur_out[p][v]) < PORTS) && legal(p, cur_out[p][v]) && busy[cur_out[p][v]][v]
            && (!watched || (cur_out[p][v] == watch_out_r));
        end

        // credits of the sender: at the sender, in the buffer, or on their way back
        for (int o = 0; o < PORTS; o++) begin
          carried[o] = out_valid_r[o] && (out_flit_r[o].vc == VC_W'(v))
            && (out_flit_r[o].data[SRC_LSB+:PORT_W] == PORT_W'(p)) && !is_err_tail(out_flit_r[o]);
        end
        ok = ok && (send_credit_r[p][v] <= CNT_W'(DEPTH)) && ((carried & (carried - 1'b1)) == '0)
          && ((carried == '0) || in_credit_r[p][v]);
        if (!LINK_DOWN) begin
          ok = ok && (in_credit_r[p][v] == (carried != '0)) && (inside_r[p][v] <= (CNT_W + 1)'(DEPTH))
            && (inside_r[p][v] == (CNT_W + 1)'(count) + (CNT_W + 1)'(in_credit_r[p][v]))
            && (in_open[p][v] == send_open_r[p][v]);
        end
        if (seen_up_r[p] || (p == PORT_LOCAL)) begin
          ok = ok && ((CNT_W + 1)'(send_credit_r[p][v]) + (CNT_W + 1)'(count)
            + (CNT_W + 1)'(in_credit_r[p][v]) == (CNT_W + 1)'(DEPTH)) && (in_open[p][v] == send_open_r[p][v]);
        end else begin
          ok = ok && (send_credit_r[p][v] == '0) && !send_open_r[p][v];
        end
        if (!in_recover[p] && (!in_up[p] || !seen_up_r[p]) && (p != PORT_LOCAL || !in_up[p])) begin
          ok = ok && (count == '0) && !in_credit_r[p][v] && !in_open[p][v];
        end
        in_ok[p][v] = ok;
      end
    end
  end

  // outputs: credits, ownership and the flit in the output register
  always_comb begin
    for (int o = 0; o < PORTS; o++) begin
      logic ok;
      logic watched;
      ok = 1'b1;
      if (out_valid_r[o]) begin
        ok = ok && VC_SET[out_flit_r[o].vc] && (LINK_DOWN || !is_err_tail(out_flit_r[o]));
        if (up_view[o]) begin
          ok = ok && (out_flit_r[o].head == !rx_open_r[o][out_flit_r[o].vc]);
        end
        if (!is_err_tail(out_flit_r[o])) begin
          ok = ok && (out_flit_r[o].poison == 2'b00) && (int'(out_flit_r[o].data[SRC_LSB+:PORT_W]) < PORTS)
            && legal(int'(out_flit_r[o].data[SRC_LSB+:PORT_W]), PORT_W'(o))
            && (out_flit_r[o].data[FLAG_LSB+:2] == {out_flit_r[o].head, out_flit_r[o].tail});
          if (out_flit_r[o].head) begin
            ok = ok && (out_flit_r[o].data[FLIT_W-1] ? (o == PORT_LOCAL)
              : (xy_out(out_flit_r[o].data[DST_LSB+:CLUSTER_W]) == PORT_W'(o)));
          end
          watched = (out_flit_r[o].data[SRC_LSB+:PORT_W] == watch_in_r) && (out_flit_r[o].vc == watch_vc_r);
          if (!LINK_DOWN && watched) begin
            ok = ok && (PORT_W'(o) == watch_out_r) && (out_flit_r[o].data[MARK_LSB+:MARK_W] != 2'd3);
          end else if (!watched) begin
            ok = ok && (out_flit_r[o].data[MARK_LSB+:MARK_W] == '0);
          end
        end
      end
      for (int v = 0; v < NUM_VCS; v++) begin
        logic in_flight;
        logic [PORTS-1:0] owners;
        in_flight = out_valid_r[o] && (out_flit_r[o].vc == VC_W'(v));
        ok = ok && (out_credit_r[o][v] <= CNT_W'(DEPTH)) && (rx_count_r[o][v] <= (CNT_W + 1)'(DEPTH));
        if (up_view[o]) begin
          ok = ok && ((CNT_W + 1)'(out_credit_r[o][v]) + (CNT_W + 1)'(in_flight) + rx_count_r[o][v]
            == (CNT_W + 1)'(DEPTH));
        end else begin
          ok = ok && (out_credit_r[o][v] == '0) && (rx_count_r[o][v] == '0) && !rx_open_r[o][v]
            && (!in_flight || (alive_rr[o] && !alive_r[o]));
        end
        if (drop[o][v]) begin
          ok = ok && LINK_DOWN && busy[o][v] && !rx_open_r[o][v] && (!in_flight || (alive_rr[o] && !alive_r[o]));
        end else begin
          ok = ok && (busy[o][v] == (in_flight ? !out_flit_r[o].tail : rx_open_r[o][v]));
        end
        for (int p = 0; p < PORTS; p++) begin
          owners[p] = mid[p][v] && (cur_out[p][v] == PORT_W'(o));
        end
        ok = ok && ((owners & (owners - 1'b1)) == '0) && (busy[o][v] == (owners != '0));
      end
      out_ok[o] = ok;
    end
  end

  // the marked flits: each at most once inside, the first ahead of the second
  logic marks_ok;
  logic [CNT_W:0] first_inside;
  logic [CNT_W:0] second_inside;
  logic first_at_out;
  logic second_at_out;

  always_comb begin
    first_at_out = out_valid_r[watch_out_r] && (out_flit_r[watch_out_r].data[SRC_LSB+:PORT_W] == watch_in_r)
      && (out_flit_r[watch_out_r].vc == watch_vc_r) && (out_flit_r[watch_out_r].data[MARK_LSB+:MARK_W] == MARK_FIRST);
    second_at_out = out_valid_r[watch_out_r] && (out_flit_r[watch_out_r].data[SRC_LSB+:PORT_W] == watch_in_r)
      && (out_flit_r[watch_out_r].vc == watch_vc_r) && (out_flit_r[watch_out_r].data[MARK_LSB+:MARK_W] == MARK_SECOND);
    first_inside = first_count[watch_in_r][watch_vc_r] + (CNT_W + 1)'(first_at_out);
    second_inside = second_count[watch_in_r][watch_vc_r] + (CNT_W + 1)'(second_at_out);
    marks_ok = LINK_DOWN || ((first_inside == (CNT_W + 1)'(first_sent_r && !first_out_r))
      && (second_inside == (CNT_W + 1)'(second_sent_r && !second_out_r))
      && (first_sent_r || !second_sent_r) && (!second_out_r || first_out_r)
      && (!first_out_r || first_sent_r) && (!second_out_r || second_sent_r)
      && (!(second_count[watch_in_r][watch_vc_r] != '0 && first_count[watch_in_r][watch_vc_r] != '0)
          || (first_pos[watch_in_r][watch_vc_r] < second_pos[watch_in_r][watch_vc_r]))
      && (!second_at_out || first_out_r));
  end

  // link-up: a recovering input is down and its sender silent
  logic links_ok;

  always_comb begin
    links_ok = (int'(u_dut.wake_r) <= 1) && (in_recover[PORT_LOCAL] == 1'b0);
    for (int d = 0; d < NUM_DIRS; d++) begin
      links_ok = links_ok && (!seen_up_r[d] || in_up[d]) && (!in_recover[d] || !in_up[d])
        && (!in_up[d] || awake) && (!up_view[d] || (awake && alive_r[d])) && (LINK_DOWN || !in_recover[d]);
    end
  end

  a_inv_input: assert property (@(posedge i_clk) !checking || !INVARIANTS || (in_ok == '1));
  a_inv_output: assert property (@(posedge i_clk) !checking || !INVARIANTS || (out_ok == '1));
  a_inv_marks: assert property (@(posedge i_clk) !checking || !INVARIANTS || marks_ok);
  a_inv_links: assert property (@(posedge i_clk) !checking || !INVARIANTS || links_ok);

  // depth of the bounded proofs: a one-flit packet that took the last credit of its sender,
  // so that DEPTH flits of its port and VC were inside the router, leaves it
  c_full_crossed: cover property (@(posedge i_clk) checking && !LINK_DOWN && first_last_credit_r
    && (watched_out != '0) && (out_mark == MARK_FIRST));

endmodule
