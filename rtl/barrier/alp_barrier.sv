module alp_barrier
  import alp_pkg::*, alp_cfg_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,

  input  logic [ NUM_THREADS-1:0]             i_thread_enable,
  input  logic [NUM_BARRIERS-1:0]             i_scope,
  input  logic [ NUM_THREADS-1:0][MBAR_W-1:0] i_mbar,
  output logic [ NUM_THREADS-1:0][MBAR_W-1:0] o_mbar_view,

  // cluster OR toward the mesh tree, and the tree's result
  output logic [MBAR_W-1:0] o_cluster_or,
  input  logic [MBAR_W-1:0] i_global_or
);

  // One register level from the threads' mbar flops to the view. The OR of 32 flops is a
  // few gates and the wires across the cluster, which fit the cycle, and a second level
  // would add a cycle to every release.
  logic [MBAR_W-1:0] cluster_or;
  logic [MBAR_W-1:0] cluster_or_r;

  always_comb begin
    cluster_or = '0;
    for (int t = 0; t < NUM_THREADS; t++) begin
      if (i_thread_enable[t]) begin
        cluster_or = cluster_or | i_mbar[t];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cluster_or_r <= '0;
    end else begin
      cluster_or_r <= cluster_or;
    end
  end

  assign o_cluster_or = cluster_or_r;

  // scope select per barrier, both phase bits
  logic [MBAR_W-1:0] view_or;

  for (genvar k = 0; k < NUM_BARRIERS; k++) begin : g_scope
    assign view_or[2*k+:2] = i_scope[k] ? i_global_or[2*k+:2] : cluster_or_r[2*k+:2];
  end

  // Held view. A bit that falls arms its pending flag, which keeps it reading 1 until the
  // selected OR reads 0. The OR lags the thread by one cycle, so from the cycle after the fall
  // on it holds values that already contain the write.
  logic [NUM_THREADS-1:0][MBAR_W-1:0] mbar_prev_r;
  logic [NUM_THREADS-1:0][MBAR_W-1:0] pending_r;

  for (genvar t = 0; t < NUM_THREADS; t++) begin : g_thread
    logic [MBAR_W-1:0] fall;
    logic [MBAR_W-1:0] pending_nxt;

    assign fall = mbar_prev_r[t] & ~i_mbar[t];

    always_comb begin
      for (int b = 0; b < MBAR_W; b++) begin
        if (i_mbar[t][b]) begin
          o_mbar_view[t][b] = view_or[b];
          pending_nxt[b] = 1'b0;
        end else if (fall[b]) begin
          o_mbar_view[t][b] = 1'b1;
          pending_nxt[b] = 1'b1;
        end else begin
          o_mbar_view[t][b] = pending_r[t][b] && view_or[b];
          pending_nxt[b] = pending_r[t][b] && view_or[b];
        end
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        mbar_prev_r[t] <= '0;
        pending_r[t]   <= '0;
      end else begin
        mbar_prev_r[t] <= i_mbar[t];
        pending_r[t]   <= pending_nxt;
      end
    end

    a_pending_only_while_zero :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (pending_r[t] & i_mbar[t] & mbar_prev_r[t]) == '0);
  end

  // the cluster OR holds every enabled thread's bits of one cycle earlier
  logic live_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_r <= 1'b0;
    end else begin
      live_r <= 1'b1;
    end
  end

  for (genvar t = 0; t < NUM_THREADS; t++) begin : g_or_check
    a_cluster_or :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) live_r && $past(
        i_thread_enable[t]
    ) |-> ((cluster_or_r & $past(
        i_mbar[t]
    )) == $past(
        i_mbar[t]
    )));
  end

endmodule
