module alp_barrier_formal
  import alp_pkg::*, alp_cfg_pkg::*;
#(
    localparam int unsigned THREAD_W = $clog2(NUM_THREADS),
    localparam int unsigned BIT_W    = $clog2(MBAR_W)
) (
    input logic                                i_clk,
    input logic                                i_rst_n,
    input logic [ NUM_THREADS-1:0]             i_thread_enable,
    input logic [NUM_BARRIERS-1:0]             i_scope,
    input logic [ NUM_THREADS-1:0][MBAR_W-1:0] i_mbar,
    input logic [      MBAR_W-1:0]             i_global_or,
    input logic [    THREAD_W-1:0]             i_watch_thread,
    input logic [       BIT_W-1:0]             i_watch_bit
);

  logic [NUM_THREADS-1:0][MBAR_W-1:0] view;
  logic [MBAR_W-1:0] cluster_or;

  alp_barrier u_barrier (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_thread_enable(i_thread_enable),
      .i_scope        (i_scope),
      .i_mbar         (i_mbar),
      .o_mbar_view    (view),
      .o_cluster_or   (cluster_or),
      .i_global_or    (i_global_or)
  );

  // start in reset; the enables and the watched barrier's scope change only in reset
  logic reset_seen_r = 1'b0;
  logic [THREAD_W-1:0] watch_thread_r;
  logic [BIT_W-1:0] watch_bit_r;
  logic [NUM_THREADS-1:0] enable_r;

  always_ff @(posedge i_clk) begin
    reset_seen_r <= reset_seen_r || !i_rst_n;
    watch_thread_r <= i_watch_thread;
    watch_bit_r <= i_watch_bit;
    enable_r <= i_thread_enable;
  end

  always_comb begin
    if (!reset_seen_r) begin
      assume (!i_rst_n);
    end else begin
      assume (i_watch_thread == watch_thread_r);
      assume (i_watch_bit == watch_bit_r);
      assume (!i_rst_n || i_thread_enable == enable_r);
    end
    assume (int'(i_watch_thread) < NUM_THREADS);
    // only enabled threads take part, and a disabled thread never runs
    assume (i_thread_enable[i_watch_thread]);
    assume (!i_scope[i_watch_bit[BIT_W-1:1]]);
  end

  // reference: every enabled thread holds the watched bit at 0
  logic all_zero;
  logic [1:0] all_zero_r;
  logic own_bit;
  logic own_prev_r;
  logic own_prev2_r;
  logic [1:0] live_r;
  logic [1:0] age_r;
  logic arrived_r;
  logic seen_r;
  logic seen;
  logic checking;

  always_comb begin
    all_zero = 1'b1;
    for (int t = 0; t < NUM_THREADS; t++) begin
      if (i_thread_enable[t] && i_mbar[t][i_watch_bit]) begin
        all_zero = 1'b0;
      end
    end
  end

  assign own_bit = i_mbar[watch_thread_r][watch_bit_r];
  assign checking = reset_seen_r && i_rst_n;

  // the watched thread's arrival: its bit falls, and it holds 0 from then on
  assign seen = seen_r || (all_zero_r[0] && age_r != 2'd0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      all_zero_r <= '0;
      own_prev_r <= 1'b0;
      own_prev2_r <= 1'b0;
      live_r <= '0;
      arrived_r <= 1'b0;
      age_r <= '0;
      seen_r <= 1'b0;
    end else begin
      all_zero_r <= {all_zero_r[0], all_zero};
      own_prev_r <= own_bit;
      own_prev2_r <= own_prev_r;
      live_r <= {live_r[0], 1'b1};
      if (own_bit) begin
        arrived_r <= 1'b0;
      end else if (own_prev_r) begin
        arrived_r <= 1'b1;
        age_r <= 2'd1;
        seen_r <= 1'b0;
      end else if (arrived_r) begin
        if (age_r != 2'd2) begin
          age_r <= age_r + 1'b1;
        end
        seen_r <= seen;
      end
    end
  end

  logic arrived;

  // in the cycle of the fall itself
  assign arrived = arrived_r || (own_prev_r && !own_bit);

  // no release before every enabled thread has held the bit at 0 since the arrival
  a_no_early_release :
  assert property (@(posedge i_clk)
    !checking || !arrived || own_bit || view[watch_thread_r][watch_bit_r] || seen);

  // release one cycle after the last enabled thread's bit is 0, two after its write
  a_release :
  assert property (@(posedge i_clk)
    !checking || !all_zero_r[0] || own_bit || own_prev_r ||
    !view[watch_thread_r][watch_bit_r]);

  // a bit the thread holds at 1 reads the OR of one cycle earlier
  a_follow :
  assert property (@(posedge i_clk)
    !checking || !live_r[0] || !own_bit || (view[watch_thread_r][watch_bit_r] == !all_zero_r[0]));

endmodule
