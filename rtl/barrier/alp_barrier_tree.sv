module alp_barrier_tree
  import alp_pkg::*;
#(
  parameter int unsigned MESH_X = 0,
  parameter int unsigned MESH_Y = 0
) (
  input logic i_clk,
  input logic i_axi_rst_n,
  input logic i_rst_n,

  // this cluster
  input  logic [      MBAR_W-1:0] i_cluster_or,
  input  logic [NUM_BARRIERS-1:0] i_scope,
  input  logic                    i_join,
  output logic [      MBAR_W-1:0] o_global_or,

  // tree wires, indexed by DIR_N, DIR_E, DIR_S, DIR_W
  output logic [NUM_DIRS-1:0][MBAR_W-1:0] o_bar_up,
  output logic [NUM_DIRS-1:0][MBAR_W-1:0] o_bar_down,
  output logic [NUM_DIRS-1:0]             o_bar_link_up,
  input  logic [NUM_DIRS-1:0][MBAR_W-1:0] i_bar_up,
  input  logic [NUM_DIRS-1:0][MBAR_W-1:0] i_bar_down,
  input  logic [NUM_DIRS-1:0]             i_bar_link_up
);

  // Link-up waits until the registers of a 4 x 4 mesh have refilled: six hops up, six down.
  localparam int unsigned FILL_CYCLES = 16;
  localparam int unsigned FILL_W = $clog2(FILL_CYCLES + 1);
  // a preset reaches the cluster OR two cycles after its write, and the join waits longer
  localparam int unsigned JOIN_CYCLES = 4;
  localparam int unsigned JOIN_W = $clog2(JOIN_CYCLES + 1);
  localparam bit COLUMN_ZERO = (MESH_X == 0);
  localparam bit ROOT = (MESH_X == 0) && (MESH_Y == 0);

  // Only a reset of both domains clears the tree. Either reset alone keeps the forwarding for
  // other clusters and every node's view of the global OR, and a cluster reset alone freezes
  // what this cluster contributes.
  logic power_up;
  logic [MBAR_W-1:0] scope_mask;
  logic [MBAR_W-1:0] live_contrib;
  logic [MBAR_W-1:0] frozen_contrib_r;
  logic frozen_r;
  logic was_live_r;
  logic [JOIN_W-1:0] join_count_r;
  logic [MBAR_W-1:0] contrib;

  for (genvar k = 0; k < NUM_BARRIERS; k++) begin : g_scope
    assign scope_mask[2*k+:2] = {2{i_scope[k]}};
  end

  assign power_up = !i_axi_rst_n && !i_rst_n;
  assign live_contrib = i_cluster_or & scope_mask;

  // freeze the own contribution over a cluster reset until software presets mbar again
  always_ff @(posedge i_clk) begin
    if (power_up) begin
      frozen_r <= 1'b0;
      was_live_r <= 1'b0;
      frozen_contrib_r <= '0;
      join_count_r <= '0;
    end else begin
      if (!i_rst_n) begin
        if (was_live_r && !frozen_r) begin
          frozen_r <= 1'b1;
          frozen_contrib_r <= live_contrib;
        end
        join_count_r <= '0;
      end else begin
        was_live_r <= 1'b1;
        if (frozen_r && i_join) begin
          join_count_r <= JOIN_W'(JOIN_CYCLES);
        end else if (join_count_r != '0) begin
          join_count_r <= join_count_r - 1'b1;
          if (join_count_r == JOIN_W'(1)) begin
            frozen_r <= 1'b0;
          end
        end
      end
    end
  end

  assign contrib = frozen_r ? frozen_contrib_r : live_contrib;

  // inputs hold their last value while the link is down
  logic [NUM_DIRS-1:0][MBAR_W-1:0] up_last_r;
  logic [NUM_DIRS-1:0][MBAR_W-1:0] down_last_r;
  logic [NUM_DIRS-1:0][MBAR_W-1:0] up_in;
  logic [NUM_DIRS-1:0][MBAR_W-1:0] down_in;

  for (genvar d = 0; d < NUM_DIRS; d++) begin : g_hold
    assign up_in[d]   = i_bar_link_up[d] ? i_bar_up[d] : up_last_r[d];
    assign down_in[d] = i_bar_link_up[d] ? i_bar_down[d] : down_last_r[d];

    always_ff @(posedge i_clk) begin
      if (power_up) begin
        up_last_r[d]   <= '0;
        down_last_r[d] <= '0;
      end else begin
        up_last_r[d]   <= up_in[d];
        down_last_r[d] <= down_in[d];
      end
    end
  end

  // reduction: west along the row, then north along column 0
  logic [MBAR_W-1:0] up_r;
  logic [MBAR_W-1:0] up_nxt;

  assign up_nxt = contrib | up_in[DIR_E] | (COLUMN_ZERO ? up_in[DIR_S] : '0);

  // broadcast: the root turns the reduction around, column 0 passes it south, every node east
  logic [MBAR_W-1:0] down_r;
  logic [MBAR_W-1:0] down_nxt;

  if (ROOT) begin : g_root
    assign down_nxt = up_r;
  end else if (COLUMN_ZERO) begin : g_column
    assign down_nxt = down_in[DIR_N];
  end else begin : g_row
    assign down_nxt = down_in[DIR_W];
  end

  always_ff @(posedge i_clk) begin
    if (power_up) begin
      up_r   <= '0;
      down_r <= '0;
    end else begin
      up_r   <= up_nxt;
      down_r <= down_nxt;
    end
  end

  assign o_global_or = down_r;

  always_comb begin
    o_bar_up   = '0;
    o_bar_down = '0;
    if (!COLUMN_ZERO) begin
      o_bar_up[DIR_W] = up_r;
    end else if (!ROOT) begin
      o_bar_up[DIR_N] = up_r;
    end
    o_bar_down[DIR_E] = down_r;
    if (COLUMN_ZERO) begin
      o_bar_down[DIR_S] = down_r;
    end
  end

  // link-up after the refill
  logic [FILL_W-1:0] fill_r;

  always_ff @(posedge i_clk) begin
    if (power_up) begin
      fill_r <= '0;
    end else if (fill_r != FILL_W'(FILL_CYCLES)) begin
      fill_r <= fill_r + 1'b1;
    end
  end

  assign o_bar_link_up = {NUM_DIRS{fill_r == FILL_W'(FILL_CYCLES)}};

  a_frozen_stable :
  assert property (@(posedge i_clk) disable iff (power_up) frozen_r && $past(
      frozen_r
  ) |-> $stable(
      frozen_contrib_r
  ));
  a_contrib_scoped :
  assert property (@(posedge i_clk) disable iff (power_up)
    !frozen_r |-> ((contrib & ~scope_mask) == '0));
  a_hold_when_down :
  assert property (@(posedge i_clk) disable iff (power_up) !i_bar_link_up[DIR_E] |=> $stable(
      up_last_r[DIR_E]
  ));

endmodule
