module alp_slice_rsp
  import alp_pkg::*;
#(
  parameter int unsigned DEPTH = 8,
  parameter int unsigned HOLD_ENTRIES = 2,
  parameter int unsigned VB_ENTRIES = 4,
  localparam int unsigned HOLD_W = (HOLD_ENTRIES > 1) ? $clog2(HOLD_ENTRIES) : 1
) (
  input logic i_clk,
  input logic i_rst_n,

  input slice_id_t i_slice_id,

  // answer of the operation in S2
  input logic  i_s2_valid,
  input crsp_t i_s2_rsp,

  // cbo answers held until their write-backs are acknowledged
  input  logic                  i_hold,
  input  logic [VB_ENTRIES-1:0] i_hold_mask,
  output logic                  o_hold_free,
  input  logic [VB_ENTRIES-1:0] i_vb_freed,
  input  logic [VB_ENTRIES-1:0] i_vb_busy,

  input  logic  i_walk_valid,
  input  crsp_t i_walk_rsp,
  output logic  o_walk_taken,

  // operations in S1 and S2 that may still answer
  input  logic [2:0] i_in_flight,
  output logic       o_room,
  output logic       o_released,

  output logic  o_rsp_valid,
  output crsp_t o_rsp,
  input  logic  i_rsp_ready
);

  localparam int unsigned CNT_W = $clog2(DEPTH + 1);

  logic [HOLD_ENTRIES-1:0] hold_valid_r;
  crsp_t [HOLD_ENTRIES-1:0] hold_rsp_r;
  logic [HOLD_ENTRIES-1:0][VB_ENTRIES-1:0] hold_mask_r;

  logic [HOLD_ENTRIES-1:0] hold_ready;
  logic [HOLD_ENTRIES-1:0] hold_take;
  logic [HOLD_W-1:0] hold_pick;
  logic defer_room;
  logic push;
  logic pop;
  logic fifo_ready;
  logic fifo_valid;
  crsp_t fifo_in;
  crsp_t fifo_out;
  logic [CNT_W-1:0] count;

  assign o_room = (32'(count) + 32'(i_in_flight) + 1) <= DEPTH;
  assign defer_room = (32'(count) + 32'(i_in_flight) + 2) <= DEPTH;
  assign o_hold_free = (hold_valid_r != '1);

  always_comb begin
    hold_pick = '0;
    for (int h = HOLD_ENTRIES - 1; h >= 0; h--) begin
      hold_ready[h] = hold_valid_r[h] && ((hold_mask_r[h] & ~i_vb_freed & i_vb_busy) == '0);
      if (!hold_valid_r[h]) begin
        hold_pick = HOLD_W'(h);
      end
    end
  end

  // Queued answers go first, and an answer that was held off stays on the port. The fields
  // follow the fifo alone, so that the late S2 decision reaches only the valid.
  always_comb begin
    o_rsp_valid = 1'b0;
    o_rsp = fifo_out;
    push = 1'b0;
    fifo_in = i_s2_rsp;
    pop = 1'b0;
    o_walk_taken = 1'b0;
    hold_take = '0;

    if (fifo_valid) begin
      o_rsp_valid = 1'b1;
      pop = i_rsp_ready;
      push = i_s2_valid;
    end else begin
      o_rsp_valid = i_s2_valid;
      o_rsp = i_s2_rsp;
      push = i_s2_valid && !i_rsp_ready;
    end

    if (!push && defer_room) begin
      if (i_walk_valid) begin
        push = 1'b1;
        fifo_in = i_walk_rsp;
        o_walk_taken = 1'b1;
      end else begin
        for (int h = HOLD_ENTRIES - 1; h >= 0; h--) begin
          if (hold_ready[h]) begin
            fifo_in = hold_rsp_r[h];
            hold_take = '0;
            hold_take[h] = 1'b1;
          end
        end
        push = (hold_take != '0);
      end
    end
  end

  assign o_released = (hold_take != '0) || o_walk_taken;

  alp_fifo #(
    .WIDTH($bits(crsp_t)),
    .DEPTH(DEPTH)
  ) u_fifo (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_valid(push),
    .o_ready(fifo_ready),
    .i_data (fifo_in),
    .o_valid(fifo_valid),
    .i_ready(pop),
    .o_data (fifo_out),
    .o_count(count)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold_valid_r <= '0;
    end else begin
      for (int h = 0; h < HOLD_ENTRIES; h++) begin
        hold_mask_r[h] <= hold_mask_r[h] & ~i_vb_freed & i_vb_busy;
        if (hold_take[h]) begin
          hold_valid_r[h] <= 1'b0;
        end
      end
      if (i_hold) begin
        hold_valid_r[hold_pick] <= 1'b1;
        hold_rsp_r[hold_pick]   <= i_s2_rsp;
        hold_mask_r[hold_pick]  <= i_hold_mask & ~i_vb_freed;
      end
    end
  end

  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push |-> fifo_ready);
  a_hold_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_hold |-> o_hold_free);
  a_hold_not_answered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_hold && i_s2_valid));
  a_own_quad_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_rsp_valid && !o_rsp.dst.mesh && (o_rsp.dst.id[TID_W-1:2] == i_slice_id) |-> i_rsp_ready);
  a_held_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_rsp_valid && !i_rsp_ready |=> o_rsp_valid && $stable(
      o_rsp
  ));

endmodule
