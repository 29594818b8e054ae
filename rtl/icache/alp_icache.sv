module alp_icache
  import alp_pkg::*, alp_cfg_pkg::*;
#(
  parameter int unsigned PORTS = 8
) (
  input logic i_clk,
  input logic i_rst_n,

  input  logic [PORTS-1:0]              i_fetch_valid,
  input  row_t [PORTS-1:0]              i_fetch_addr,
  output logic [PORTS-1:0]              o_fetch_ready,
  output logic [PORTS-1:0]              o_fetch_rsp_valid,
  output logic [PORTS-1:0][FETCH_W-1:0] o_fetch_rsp_data,
  output logic [PORTS-1:0]              o_fetch_rsp_err,
  input  logic [PORTS-1:0]              i_inval,

  output logic  o_mreq_valid,
  output mreq_t o_mreq,
  input  logic  i_mreq_ready,
  input  logic  i_mrsp_valid,
  input  mrsp_t i_mrsp,

  output logic o_err_corrected,
  output logic o_err_uncorrected,
  output logic o_err_parity
);

  localparam int unsigned PORT_W = (PORTS > 1) ? $clog2(PORTS) : 1;
  localparam int unsigned WAYS = 8;
  localparam int unsigned WAY_IDX_W = 3;
  localparam int unsigned SETS = 64;
  localparam int unsigned SET_IDX_W = 6;
  localparam int unsigned DATA_ROW_W = SET_IDX_W + 1;
  localparam int unsigned DATA_ROWS = 2 * SETS;
  localparam int unsigned TAG_W = ROW_W - DATA_ROW_W;
  localparam int unsigned PAR_W = FETCH_W / 32;
  localparam int unsigned DATA_W = FETCH_W + PAR_W;

  typedef enum logic [2:0] {
    ST_IDLE   = 3'd0,
    ST_FILL   = 3'd1,
    ST_WAIT   = 3'd2,
    ST_RETRY  = 3'd3,
    ST_QUEUED = 3'd4
  } port_state_e;

  function automatic logic [PAR_W-1:0] data_parity(logic [FETCH_W-1:0] data);
    logic [PAR_W-1:0] par;
    for (int i = 0; i < PAR_W; i++) begin
      par[i] = ^data[32*i+:32];
    end
    return par;
  endfunction

  port_state_e [PORTS-1:0] state_r;
  row_t [PORTS-1:0] saved_r;

  logic [SETS-1:0][WAYS-1:0] valid_r;
  logic [SETS-1:0][WAY_IDX_W-1:0] next_way_r;

  // F0: arbitration and array read
  logic [PORTS-1:0] f0_req;
  logic [PORTS-1:0] f0_gnt;
  logic [PORT_W-1:0] f0_idx;
  logic f0_take;
  row_t f0_addr;

  // F1: compare and select
  logic f1_valid_r;
  logic [PORT_W-1:0] f1_port_r;
  row_t f1_addr_r;
  logic f1_stale_r;

  logic [SET_IDX_W-1:0] f1_set;
  logic [TAG_W-1:0] f1_tag;
  logic [WAYS-1:0] f1_valid_ways;
  logic [WAYS-1:0][TAG_W:0] tag_rdata;
  logic [WAYS-1:0][DATA_W-1:0] data_rdata;
  logic [WAYS-1:0] tag_bad;
  logic [WAYS-1:0] tag_err;
  logic [WAYS-1:0] data_ok;
  logic [WAYS-1:0] match;
  logic [FETCH_W-1:0] hit_data;
  logic data_err;
  logic hit;
  logic miss;
  logic [WAYS-1:0] drop_ways;
  logic parity_event;

  logic lookup_match;
  logic lookup_arrived;
  logic lookup_written;
  logic lookup_filling;
  logic [WAY_IDX_W-1:0] lookup_way;
  logic [WAYS-1:0] pending_ways;
  logic entry_free;
  logic alloc;
  logic merge;
  logic partial;
  logic [WAYS-1:0] answer_ways;
  logic [WAY_IDX_W-1:0] victim;

  // threads that found no free entry, in the order they missed
  logic [PORTS-1:0] queued_r;
  logic queue_push;
  logic queue_pop;
  logic queue_any;
  logic [PORT_W-1:0] queue_head;
  logic f1_head;
  logic may_alloc;
  logic [$clog2(PORTS+1)-1:0] queue_count;

  // F2: answer
  logic f2_valid_r;
  logic [PORT_W-1:0] f2_port_r;
  logic [FETCH_W-1:0] f2_data_r;
  logic err_parity_r;

  // fill side
  logic fill_write;
  logic [WAY_IDX_W-1:0] fill_way;
  logic [DATA_ROW_W-1:0] fill_row;
  logic [FETCH_W-1:0] fill_data;
  logic [PORTS-1:0] fill_answer;
  logic fill_err;
  logic release_any;
  logic install;
  logic [SET_IDX_W-1:0] install_set;
  logic [WAY_IDX_W-1:0] install_way;

  logic inval_any;

  assign inval_any = |i_inval;

  // F0
  always_comb begin
    for (int p = 0; p < PORTS; p++) begin
      f0_req[p] = ((state_r[p] == ST_IDLE && i_fetch_valid[p]) || (state_r[p] == ST_RETRY)) &&
                  !(f1_valid_r && (f1_port_r == PORT_W'(p))) && !fill_write && i_rst_n;
    end
  end

  alp_rr_arb #(
    .N(PORTS)
  ) u_arb (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_req(f0_req),
    .i_advance(f0_take),
    .o_gnt(f0_gnt),
    .o_gnt_idx(f0_idx),
    .o_valid(f0_take)
  );

  always_comb begin
    f0_addr = '0;
    for (int p = 0; p < PORTS; p++) begin
      if (f0_gnt[p]) begin
        f0_addr = f0_addr | ((state_r[p] == ST_RETRY) ? saved_r[p] : i_fetch_addr[p]);
      end
    end
    for (int p = 0; p < PORTS; p++) begin
      o_fetch_ready[p] = f0_gnt[p] && (state_r[p] == ST_IDLE);
    end
  end

  // arrays
  for (genvar w = 0; w < WAYS; w++) begin : g_way
    logic fill_this;
    logic tag_write;

    assign fill_this = fill_write && (fill_way == WAY_IDX_W'(w));
    assign tag_write = alloc && (victim == WAY_IDX_W'(w));

    alp_ram_sp #(
      .DEPTH(DATA_ROWS),
      .WIDTH(DATA_W)
    ) u_data (
      .i_clk(i_clk),
      .i_ce(f0_take || fill_this),
      .i_we(fill_this),
      .i_addr(fill_this ? fill_row : f0_addr[DATA_ROW_W-1:0]),
      .i_wdata({data_parity(fill_data), fill_data}),
      .o_rdata(data_rdata[w])
    );

    alp_rf_1r1w #(
      .DEPTH(SETS),
      .WIDTH(TAG_W + 1)
    ) u_tag (
      .i_clk(i_clk),
      .i_re(f0_take),
      .i_raddr(f0_addr[DATA_ROW_W-1:1]),
      .o_rdata(tag_rdata[w]),
      .i_we(tag_write),
      .i_waddr(f1_set),
      .i_wdata({^f1_tag, f1_tag})
    );
  end

  // F1
  assign f1_set = f1_addr_r[DATA_ROW_W-1:1];
  assign f1_tag = f1_addr_r[ROW_W-1:DATA_ROW_W];
  assign f1_valid_ways = valid_r[f1_set];

  always_comb begin
    for (int w = 0; w < WAYS; w++) begin
      tag_bad[w] = ^tag_rdata[w];
      tag_err[w] = f1_valid_ways[w] && tag_bad[w];
      match[w]   = f1_valid_ways[w] && !tag_bad[w] && (tag_rdata[w][TAG_W-1:0] == f1_tag);
      data_ok[w] = (data_parity(data_rdata[w][FETCH_W-1:0]) == data_rdata[w][DATA_W-1:FETCH_W]);
    end
  end

  assign data_err = |(match & ~data_ok);
  assign hit = (|match) && !data_err;
  assign miss = f1_valid_r && !hit;
  assign drop_ways = tag_err | (data_err ? match : '0);
  assign parity_event = f1_valid_r && (|drop_ways);

  // A half that its fill has already written is answered from the way before the line is
  // valid. A half still on its way is answered by the fill, so no line is read twice.
  assign partial = miss && lookup_written && data_ok[lookup_way];
  assign merge = miss && lookup_match && !lookup_arrived && !lookup_filling;

  // while threads are queued, only the head may take a free entry
  assign f1_head = queue_any && (queue_head == f1_port_r);
  assign may_alloc = !queue_any || f1_head;
  assign alloc = miss && !lookup_match && entry_free && may_alloc;

  always_comb begin
    answer_ways = match;
    if (partial) begin
      answer_ways = WAYS'(1) << lookup_way;
    end
    hit_data = '0;
    for (int w = 0; w < WAYS; w++) begin
      if (answer_ways[w]) begin
        hit_data = hit_data | data_rdata[w][FETCH_W-1:0];
      end
    end
  end

  // a miss joins the queue once; the head leaves it when its lookup is settled
  assign queue_push = miss && !lookup_match && !alloc && !queued_r[f1_port_r];
  assign queue_pop  = f1_valid_r && f1_head && (hit || partial || merge || alloc);

  alp_fifo #(
    .WIDTH(PORT_W),
    .DEPTH(PORTS)
  ) u_queue (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_valid(queue_push),
    // a thread is queued at most once, so the queue never overflows
    /* verilator lint_off PINCONNECTEMPTY */
    .o_ready(),
    /* verilator lint_on PINCONNECTEMPTY */
    .i_data(f1_port_r),
    .o_valid(queue_any),
    .i_ready(queue_pop),
    .o_data(queue_head),
    .o_count(queue_count)
  );

  // victim: a free way first, else round robin, never a way with a fill pending
  always_comb begin
    logic [WAYS-1:0] candidate;
    logic [WAYS-1:0] empty;
    logic found;
    logic [WAY_IDX_W-1:0] way;
    candidate = ~pending_ways;
    way = '0;
    empty = candidate & ~(f1_valid_ways & ~tag_err);
    victim = '0;
    found = 1'b0;
    for (int w = WAYS - 1; w >= 0; w--) begin
      if (empty[w]) begin
        victim = WAY_IDX_W'(w);
        found  = 1'b1;
      end
    end
    if (!found) begin
      for (int i = WAYS - 1; i >= 0; i--) begin
        way = next_way_r[f1_set] + WAY_IDX_W'(i);
        if (candidate[way]) begin
          victim = way;
        end
      end
    end
  end

  alp_icache_miss #(
    .PORTS  (PORTS),
    .ENTRIES(4)
  ) u_miss (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_lookup_line(f1_addr_r[ROW_W-1:1]),
    .i_lookup_half(f1_addr_r[0]),
    .o_lookup_match(lookup_match),
    .o_lookup_arrived(lookup_arrived),
    .o_lookup_written(lookup_written),
    .o_lookup_filling(lookup_filling),
    .o_lookup_way(lookup_way),
    .o_lookup_pending(pending_ways),
    .o_free(entry_free),
    .i_alloc(alloc),
    .i_merge(merge),
    .i_alloc_port(f1_port_r),
    .i_alloc_half(f1_addr_r[0]),
    .i_alloc_way(victim),
    .i_alloc_stale(f1_stale_r),
    .i_inval(inval_any),
    .o_fill_write(fill_write),
    .o_fill_way(fill_way),
    .o_fill_row(fill_row),
    .o_fill_data(fill_data),
    .o_fill_answer(fill_answer),
    .o_fill_err(fill_err),
    .o_release(release_any),
    .o_install(install),
    .o_install_set(install_set),
    .o_install_way(install_way),
    .o_mreq_valid(o_mreq_valid),
    .o_mreq(o_mreq),
    .i_mreq_ready(i_mreq_ready),
    .i_mrsp_valid(i_mrsp_valid),
    .i_mrsp(i_mrsp),
    .o_err_corrected(o_err_corrected),
    .o_err_uncorrected(o_err_uncorrected)
  );

  // pipeline registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      f1_valid_r <= 1'b0;
      f1_port_r <= '0;
      f1_stale_r <= 1'b0;
      f2_valid_r <= 1'b0;
      f2_port_r <= '0;
      err_parity_r <= 1'b0;
    end else begin
      f1_valid_r <= f0_take;
      f1_port_r <= f0_idx;
      f1_stale_r <= inval_any;
      f2_valid_r <= f1_valid_r && (hit || partial);
      f2_port_r <= f1_port_r;
      err_parity_r <= parity_event;
    end
  end

  always_ff @(posedge i_clk) begin
    if (f0_take) begin
      f1_addr_r <= f0_addr;
    end
    if (f1_valid_r) begin
      f2_data_r <= hit_data;
    end
  end

  // line state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
      next_way_r <= '0;
    end else begin
      if (inval_any) begin
        valid_r <= '0;
      end else begin
        if (install) begin
          valid_r[install_set][install_way] <= 1'b1;
        end
        if (f1_valid_r) begin
          valid_r[f1_set] <= valid_r[f1_set] & ~drop_ways & ~(alloc ? (WAYS'(1) << victim) : '0);
        end
      end
      if (alloc) begin
        next_way_r[f1_set] <= victim + 1'b1;
      end
    end
  end

  // thread state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r  <= {PORTS{ST_IDLE}};
      queued_r <= '0;
    end else begin
      for (int p = 0; p < PORTS; p++) begin
        if (f1_valid_r && (f1_port_r == PORT_W'(p))) begin
          if (hit || partial) begin
            state_r[p] <= ST_IDLE;
          end else if (alloc || merge) begin
            state_r[p] <= ST_FILL;
          end else if (lookup_filling) begin
            state_r[p] <= ST_RETRY;
          end else if (lookup_match) begin
            // the half came back bad, so the line will not be installed
            state_r[p] <= release_any ? ST_RETRY : ST_WAIT;
          end else begin
            state_r[p] <= ST_QUEUED;
          end
        end else if ((state_r[p] == ST_FILL) && fill_answer[p]) begin
          state_r[p] <= ST_IDLE;
        end else if ((state_r[p] == ST_WAIT) && release_any) begin
          state_r[p] <= ST_RETRY;
        end else if ((state_r[p] == ST_QUEUED) && queue_any && (queue_head == PORT_W'(p)) &&
                     entry_free) begin
          state_r[p] <= ST_RETRY;
        end
      end
      if (queue_push) begin
        queued_r[f1_port_r] <= 1'b1;
      end
      if (queue_pop) begin
        queued_r[f1_port_r] <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (f1_valid_r && miss) begin
      saved_r[f1_port_r] <= f1_addr_r;
    end
  end

  // answers
  always_comb begin
    for (int p = 0; p < PORTS; p++) begin
      logic from_fill;
      from_fill = fill_answer[p];
      o_fetch_rsp_valid[p] = ((f2_valid_r && (f2_port_r == PORT_W'(p))) || from_fill) && i_rst_n;
      o_fetch_rsp_data[p] = from_fill ? fill_data : f2_data_r;
      o_fetch_rsp_err[p] = from_fill && fill_err;
    end
  end

  assign o_err_parity = err_parity_r;

  // one request in flight per thread
  logic [PORTS-1:0] busy_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= '0;
    end else begin
      busy_r <= (busy_r & ~o_fetch_rsp_valid) | o_fetch_ready;
    end
  end

  for (genvar p = 0; p < PORTS; p++) begin : g_checks
    a_answer_expected :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_fetch_rsp_valid[p] |-> busy_r[p]);
    a_one_in_flight :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_fetch_ready[p] |-> !busy_r[p] || o_fetch_rsp_valid[p]);
    a_one_answer :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(f2_valid_r && (f2_port_r == PORT_W'(p)) && fill_answer[p]));
    a_queued_waits :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      queued_r[p] && !(queue_any && queue_head == PORT_W'(p)) |-> state_r[p] == ST_QUEUED);
  end

  a_queue_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) queue_push |-> 32'(queue_count) < PORTS);
  a_head_gets_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    f1_valid_r && f1_head && miss && !lookup_match |-> alloc);

  a_single_hit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) f1_valid_r |-> $onehot0(match));
  a_victim_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) alloc |-> !pending_ways[victim]);
  a_no_read_on_fill :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fill_write |-> !f0_take);

endmodule
