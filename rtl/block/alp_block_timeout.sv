module alp_block_timeout
  import alp_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,
  input logic i_clear,
  input logic i_tick,

  // active command and its AXI4 handshakes
  input logic i_to_axi,
  input logic i_from_axi,
  input logic i_progress,

  // write bursts of the command, and write responses
  input  logic [BLK_BURST_W:0]  i_aw_next,
  input  logic [BLK_BURSTS-1:0] i_b_seen,
  input  logic                  i_bvalid,
  input  logic [ AXI_ID_W-1:0]  i_bid,
  output logic                  o_b_drop,

  // read bursts of the command, and the head of the beat queue
  input  logic [   BLK_BURST_W:0] i_ar_next,
  input  logic [  BLK_BURSTS-1:0] i_r_done,
  input  logic                    i_r_end,
  input  logic                    i_head_valid,
  input  logic [BLK_BURST_W-1:0]  i_head_burst,
  input  logic                    i_head_last,
  output logic                    o_head_drop,

  output logic o_timeout,
  output logic o_timed_out,
  output logic o_owed_full,
  output logic o_stop,
  output logic o_idle
);

  localparam int unsigned OWED_W = $clog2(BLK_AXI_OWED_MAX + 1);
  localparam int unsigned TICKS_W = $clog2(BLK_AXI_TIMEOUT_TICKS);

  logic axi_kind;
  logic [TICKS_W-1:0] axi_ticks_r;
  logic timed_out_r;
  logic timeout;
  logic owed_full;
  logic [BLK_BURSTS-1:0][OWED_W-1:0] owed_b_r;
  logic [BLK_BURSTS-1:0][OWED_W-1:0] owed_r_r;
  logic [BLK_BURSTS-1:0] b_full;
  logic [BLK_BURSTS-1:0] r_full;
  logic [BLK_BURSTS-1:0] b_add;
  logic [BLK_BURSTS-1:0] b_sub;
  logic [BLK_BURSTS-1:0] r_add;
  logic [BLK_BURSTS-1:0] r_sub;
  logic [BLK_BURSTS-1:0] b_owed_any;
  logic [BLK_BURSTS-1:0] r_owed_any;
  logic [BLK_BURST_W-1:0] b_burst;

  assign axi_kind = i_to_axi || i_from_axi;
  assign owed_full = !timed_out_r
                     && ((i_to_axi && (b_full != '0)) || (i_from_axi && (r_full != '0)));
  assign timeout = axi_kind && !timed_out_r && !owed_full && i_tick && !i_progress
                   && (axi_ticks_r == TICKS_W'(BLK_AXI_TIMEOUT_TICKS - 1));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear || i_progress) begin
      axi_ticks_r <= '0;
    end else if (axi_kind && !timed_out_r && i_tick) begin
      axi_ticks_r <= axi_ticks_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      timed_out_r <= 1'b0;
    end else if (timeout) begin
      timed_out_r <= 1'b1;
    end
  end

  // answers owed to timed-out bursts come first on their ID and are dropped
  assign b_burst = i_bid[BLK_BURST_W-1:0];
  assign o_b_drop = i_bvalid && b_owed_any[b_burst];
  assign o_head_drop = i_head_valid && r_owed_any[i_head_burst];

  always_comb begin
    for (int b = 0; b < BLK_BURSTS; b++) begin
      b_full[b] = (owed_b_r[b] == OWED_W'(BLK_AXI_OWED_MAX));
      b_owed_any[b] = (owed_b_r[b] != '0);
      r_owed_any[b] = (owed_r_r[b] != '0);
      r_full[b] = (owed_r_r[b] == OWED_W'(BLK_AXI_OWED_MAX));
      b_add[b] = timeout && i_to_axi && ((BLK_BURST_W + 1)'(b) < i_aw_next) && !i_b_seen[b];
      b_sub[b] = o_b_drop && (b_burst == BLK_BURST_W'(b));
      r_add[b] = timeout && i_from_axi && ((BLK_BURST_W + 1)'(b) < i_ar_next) && !i_r_done[b]
                 && !(i_r_end && (i_head_burst == BLK_BURST_W'(b)));
      r_sub[b] = o_head_drop && i_head_last && (i_head_burst == BLK_BURST_W'(b));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      owed_b_r <= '0;
      owed_r_r <= '0;
    end else begin
      for (int b = 0; b < BLK_BURSTS; b++) begin
        owed_b_r[b] <= owed_b_r[b] + OWED_W'(b_add[b]) - OWED_W'(b_sub[b]);
        owed_r_r[b] <= owed_r_r[b] + OWED_W'(r_add[b]) - OWED_W'(r_sub[b]);
      end
    end
  end

  assign o_timeout = timeout;
  assign o_timed_out = timed_out_r;
  assign o_owed_full = owed_full;
  assign o_stop = timed_out_r || owed_full || timeout;
  assign o_idle = (owed_b_r == '0) && (owed_r_r == '0);

  // the upper ID bits are checked by the write side
  // verilator lint_off UNUSEDSIGNAL
  logic unused;
  assign unused = ^i_bid[AXI_ID_W-1:BLK_BURST_W];
  // verilator lint_on UNUSEDSIGNAL

  a_owed_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ((b_add & b_full) == '0) && ((r_add & r_full) == '0) && ((b_sub & ~b_owed_any) == '0)
    && ((r_sub & ~r_owed_any) == '0));
  a_timeout_only_waiting :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) timeout |-> !i_progress && axi_kind);
  a_no_timeout_after_timeout :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) timed_out_r |-> !timeout && !owed_full);

endmodule
