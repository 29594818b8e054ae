module alp_switch_rsp_dst_formal
  import alp_pkg::*, alp_cfg_pkg::*;
#(
    parameter  int unsigned SOURCES = NUM_SLICES + 2,
    parameter  int unsigned OUTPUTS = THREADS_PER_QUAD,
    parameter  int unsigned DEPTH   = 2,
    localparam int unsigned SRC_W   = $clog2(SOURCES),
    localparam int unsigned OUT_W   = (OUTPUTS > 1) ? $clog2(OUTPUTS) : 1,
    localparam int unsigned CNT_W   = $clog2(2 * DEPTH + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic [SOURCES-1:0]            i_valid,
    input logic [SOURCES-1:0][OUT_W-1:0] i_out,
    input logic                          i_mark,
    input logic [OUTPUTS-1:0]            i_ready,

    input logic [SRC_W-1:0] i_watch_src,
    input logic [OUT_W-1:0] i_watch_out
);

  localparam int unsigned MARK_W = 2;
  localparam logic [MARK_W-1:0] MARK_FIRST = 2'd1;
  localparam logic [MARK_W-1:0] MARK_SECOND = 2'd2;

  // payload: mark and source index in data
  localparam int unsigned SRC_LSB = MARK_W;

  crsp_t [SOURCES-1:0] rsp;
  logic  [SOURCES-1:0] o_credit;
  logic  [OUTPUTS-1:0] o_valid;
  crsp_t [OUTPUTS-1:0] o_rsp;
  logic  [MARK_W-1:0]  mark;

  alp_switch_rsp_dst #(
      .SOURCES(SOURCES),
      .OUTPUTS(OUTPUTS),
      .DEPTH  (DEPTH)
  ) u_dst (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_valid (i_valid),
      .i_rsp   (rsp),
      .o_credit(o_credit),
      .o_valid (o_valid),
      .o_rsp   (o_rsp),
      .i_ready (i_ready)
  );

  function automatic logic [OUT_W-1:0] out_of(crsp_t response);
    return (OUTPUTS > 1) ? response.dst.id[OUT_W-1:0] : '0;
  endfunction

  always_comb begin
    for (int s = 0; s < SOURCES; s++) begin
      rsp[s] = '0;
      rsp[s].dst.id[OUT_W-1:0] = i_out[s];
      rsp[s].data[SRC_LSB+:SRC_W] = SRC_W'(s);
      if (SRC_W'(s) == i_watch_src && out_of(rsp[s]) == i_watch_out) begin
        rsp[s].data[MARK_W-1:0] = mark;
      end
    end
  end

  // start in reset
  logic reset_seen_r = 1'b0;
  logic checking;
  logic [SRC_W-1:0] watch_src_r;
  logic [OUT_W-1:0] watch_out_r;

  always_ff @(posedge i_clk) begin
    reset_seen_r <= reset_seen_r || !i_rst_n;
    watch_src_r <= i_watch_src;
    watch_out_r <= i_watch_out;
  end

  assign checking = reset_seen_r && i_rst_n;

  // each source sends only on a credit, and may use a credit in the cycle it returns
  logic [SOURCES-1:0][CNT_W-1:0] credit_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      credit_r <= {SOURCES{CNT_W'(DEPTH)}};
    end else begin
      for (int s = 0; s < SOURCES; s++) begin
        credit_r[s] <= credit_r[s] + CNT_W'(o_credit[s]) - CNT_W'(i_valid[s]);
      end
    end
  end

  // two marked responses of the watched source to the watched output
  logic push;
  logic arrive;
  logic [MARK_W-1:0] arrive_mark;
  logic first_sent_r;
  logic second_sent_r;
  logic first_out_r;
  logic second_out_r;
  logic [CNT_W-1:0] queued_r;

  assign push = i_valid[i_watch_src] && (out_of(rsp[i_watch_src]) == i_watch_out);
  assign arrive = o_valid[watch_out_r] && i_ready[watch_out_r]
    && (o_rsp[watch_out_r].data[SRC_LSB+:SRC_W] == watch_src_r);
  assign arrive_mark = o_rsp[watch_out_r].data[MARK_W-1:0];

  always_comb begin
    mark = '0;
    if (i_mark) begin
      mark = !first_sent_r ? MARK_FIRST : (!second_sent_r ? MARK_SECOND : '0);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      first_sent_r <= 1'b0;
      second_sent_r <= 1'b0;
      first_out_r <= 1'b0;
      second_out_r <= 1'b0;
      queued_r <= '0;
    end else begin
      first_sent_r <= first_sent_r || (push && mark == MARK_FIRST);
      second_sent_r <= second_sent_r || (push && mark == MARK_SECOND);
      first_out_r <= first_out_r || (arrive && arrive_mark == MARK_FIRST);
      second_out_r <= second_out_r || (arrive && arrive_mark == MARK_SECOND);
      queued_r <= queued_r + CNT_W'(push) - CNT_W'(arrive);
    end
  end

  // The rules that read harness state are sampled at the clock edge and start after the
  // first reset edge.
  logic inputs_ok;

  always_comb begin
    if (!reset_seen_r) begin
      assume (!i_rst_n);
    end
    inputs_ok = (int'(i_watch_src) < SOURCES) && (int'(i_watch_out) < OUTPUTS)
      && (i_watch_src == watch_src_r) && (i_watch_out == watch_out_r);
    for (int s = 0; s < SOURCES; s++) begin
      inputs_ok = inputs_ok && (int'(i_out[s]) < OUTPUTS);
      inputs_ok = inputs_ok && (!i_valid[s] || (credit_r[s] != '0) || o_credit[s]);
    end
  end

  m_inputs :
  assume property (@(posedge i_clk) !reset_seen_r || inputs_ok);

  logic [OUTPUTS-1:0] routed;
  logic [SOURCES-1:0] credit_ok;

  always_comb begin
    for (int k = 0; k < OUTPUTS; k++) begin
      routed[k] = !o_valid[k] || (out_of(o_rsp[k]) == OUT_W'(k));
    end
    for (int s = 0; s < SOURCES; s++) begin
      credit_ok[s] = (int'(credit_r[s]) <= DEPTH);
    end
  end

  // every response leaves at the output it names, and credits never exceed the buffer
  a_dst_route :
  assert property (@(posedge i_clk) !checking || (routed == '1));
  a_dst_credit :
  assert property (@(posedge i_clk) !checking || (credit_ok == '1));

  // the responses of one source to one output leave once each and in order
  a_dst_no_phantom :
  assert property (@(posedge i_clk)
    !checking || !arrive ||
    ((arrive_mark != MARK_FIRST || (first_sent_r && !first_out_r)) &&
     (arrive_mark != MARK_SECOND || (second_sent_r && !second_out_r))));
  a_dst_order :
  assert property (@(posedge i_clk)
    !checking || !arrive || (arrive_mark != MARK_SECOND) || first_out_r);
  a_dst_in_flight :
  assert property (@(posedge i_clk) !checking || (int'(queued_r) <= DEPTH));

endmodule
