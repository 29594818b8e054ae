module alp_switch_rsp_src_formal
  import alp_pkg::*, alp_cfg_pkg::*;
#(
    parameter  int unsigned DESTS   = NUM_QUADS + 1,
    parameter  int unsigned DEPTH   = 2,
    parameter  int unsigned CREDITS = 2,
    localparam int unsigned DEST_W  = $clog2(DESTS),
    localparam int unsigned CNT_W   = $clog2(DEPTH + CREDITS + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic              i_valid,
    input logic [DEST_W-1:0] i_dest,
    input logic              i_mark,
    input logic [ DESTS-1:0] i_credit,

    input logic [DEST_W-1:0] i_watch
);

  localparam int unsigned MARK_W = 2;
  localparam logic [MARK_W-1:0] MARK_FIRST = 2'd1;
  localparam logic [MARK_W-1:0] MARK_SECOND = 2'd2;

  // payload: mark and destination index in data
  localparam int unsigned DEST_LSB = MARK_W;

  logic              o_ready;
  logic [ DESTS-1:0] o_valid;
  crsp_t             o_rsp;
  crsp_t             rsp;
  logic [MARK_W-1:0] mark;

  alp_switch_rsp_src #(
      .DESTS  (DESTS),
      .DEPTH  (DEPTH),
      .CREDITS(CREDITS)
  ) u_src (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_valid),
      .i_rsp  (rsp),
      .i_dest (i_dest),
      .o_ready(o_ready),
      .o_valid(o_valid),
      .o_rsp  (o_rsp),
      .i_credit(i_credit),
      .o_sent ()
  );

  always_comb begin
    rsp = '0;
    rsp.data[MARK_W-1:0] = mark;
    rsp.data[DEST_LSB+:DEST_W] = i_dest;
  end

  // start in reset
  logic reset_seen_r = 1'b0;
  logic checking;
  logic [DEST_W-1:0] watch_r;

  always_ff @(posedge i_clk) begin
    reset_seen_r <= reset_seen_r || !i_rst_n;
    watch_r <= i_watch;
  end

  assign checking = reset_seen_r && i_rst_n;

  // the destination buffers: entries sent and not yet credited back; a credit frees its entry
  // in the cycle it arrives
  logic [DESTS-1:0][CNT_W-1:0] held_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r <= '0;
    end else begin
      for (int d = 0; d < DESTS; d++) begin
        held_r[d] <= held_r[d] + CNT_W'(o_valid[d]) - CNT_W'(i_credit[d]);
      end
    end
  end

  // two marked responses to the watched destination, the second after the first
  logic take;
  logic first_taken_r;
  logic second_taken_r;
  logic first_sent_r;
  logic second_sent_r;
  logic [MARK_W-1:0] out_mark;
  logic [CNT_W-1:0] queued_r;

  assign take = i_valid && o_ready;
  assign out_mark = o_rsp.data[MARK_W-1:0];

  always_comb begin
    mark = '0;
    if (i_mark && i_dest == i_watch) begin
      mark = !first_taken_r ? MARK_FIRST : (!second_taken_r ? MARK_SECOND : '0);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      first_taken_r <= 1'b0;
      second_taken_r <= 1'b0;
      first_sent_r <= 1'b0;
      second_sent_r <= 1'b0;
      queued_r <= '0;
    end else begin
      first_taken_r <= first_taken_r || (take && mark == MARK_FIRST);
      second_taken_r <= second_taken_r || (take && mark == MARK_SECOND);
      first_sent_r <= first_sent_r || (o_valid[watch_r] && out_mark == MARK_FIRST);
      second_sent_r <= second_sent_r || (o_valid[watch_r] && out_mark == MARK_SECOND);
      queued_r <= queued_r + CNT_W'(take && i_dest == watch_r) - CNT_W'(o_valid[watch_r]);
    end
  end

  // Credits come back only for entries that a destination holds. The rules that read
  // harness state are sampled at the clock edge and start after the first reset edge.
  logic inputs_ok;

  always_comb begin
    if (!reset_seen_r) begin
      assume (!i_rst_n);
    end
    inputs_ok = (int'(i_dest) < DESTS) && (int'(i_watch) < DESTS) && (i_watch == watch_r);
    for (int d = 0; d < DESTS; d++) begin
      inputs_ok = inputs_ok && (!i_credit[d] || (held_r[d] != '0));
    end
  end

  m_inputs :
  assume property (@(posedge i_clk) !reset_seen_r || inputs_ok);

  logic [DESTS-1:0] room;
  logic [DESTS-1:0] routed;

  always_comb begin
    for (int d = 0; d < DESTS; d++) begin
      room[d] = !o_valid[d] || (int'(held_r[d]) - int'(i_credit[d]) < CREDITS);
      routed[d] = !o_valid[d] || (o_rsp.data[DEST_LSB+:DEST_W] == DEST_W'(d));
    end
  end

  // a send goes to the destination of its response and only into free room
  a_src_route :
  assert property (@(posedge i_clk) !checking || (routed == '1));
  a_src_room :
  assert property (@(posedge i_clk) !checking || (room == '1));

  // the responses to one destination leave once each and in order
  a_src_no_phantom :
  assert property (@(posedge i_clk)
    !checking || !o_valid[watch_r] ||
    ((out_mark != MARK_FIRST || (first_taken_r && !first_sent_r)) &&
     (out_mark != MARK_SECOND || (second_taken_r && !second_sent_r))));
  a_src_order :
  assert property (@(posedge i_clk)
    !checking || !o_valid[watch_r] || (out_mark != MARK_SECOND) || first_sent_r);
  a_src_in_flight :
  assert property (@(posedge i_clk) !checking || (int'(queued_r) <= DEPTH));

endmodule
