module alp_trace_queue
  import alp_pkg::*;
#(
  parameter int unsigned DEPTH = 16,
  parameter int unsigned PUSH_MAX = 4,
  localparam int unsigned PUSH_W = $clog2(PUSH_MAX + 1),
  localparam int unsigned ROOM_W = $clog2(DEPTH + 1)
) (
  input logic i_clk,
  input logic i_rst_n,

  // up to PUSH_MAX records a cycle, the first i_push_count of i_push_rec in order
  input  logic     [  PUSH_W-1:0] i_push_count,
  input  trc_rec_t [PUSH_MAX-1:0] i_push_rec,
  output logic     [  ROOM_W-1:0] o_room,

  output logic     o_valid,
  input  logic     i_ready,
  output trc_rec_t o_rec
);

  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned PUSH_IDX_W = $clog2(PUSH_MAX);

  if (DEPTH != (1 << PTR_W) || DEPTH < PUSH_MAX) begin : g_depth_check
    $error("alp_trace_queue: DEPTH must be a power of two of at least PUSH_MAX");
  end

  trc_rec_t [DEPTH-1:0] mem_r;
  logic [PTR_W-1:0] rd_ptr_r;
  logic [PTR_W-1:0] wr_ptr_r;
  logic [ROOM_W-1:0] room_r;
  logic pop;

  assign o_valid = (room_r != ROOM_W'(DEPTH));
  assign o_rec = mem_r[rd_ptr_r];
  assign o_room = room_r;
  assign pop = o_valid && i_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_ptr_r <= '0;
      wr_ptr_r <= '0;
      room_r <= ROOM_W'(DEPTH);
    end else begin
      wr_ptr_r <= wr_ptr_r + PTR_W'(i_push_count);
      if (pop) begin
        rd_ptr_r <= rd_ptr_r + 1'b1;
      end
      room_r <= room_r - ROOM_W'(i_push_count) + ROOM_W'(pop);
    end
  end

  // storage is not reset
  for (genvar e = 0; e < DEPTH; e++) begin : g_entry
    logic [PTR_W-1:0] offset;
    logic take;

    assign offset = PTR_W'(e) - wr_ptr_r;
    assign take = int'(offset) < int'(i_push_count);

    always_ff @(posedge i_clk) begin
      if (take) begin
        mem_r[e] <= i_push_rec[PUSH_IDX_W'(offset)];
      end
    end
  end

  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ROOM_W'(i_push_count) <= room_r);
  a_push_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push_count <= PUSH_W'(PUSH_MAX));
  a_room_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) room_r <= ROOM_W'(DEPTH));
  a_count_matches :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    PTR_W'(wr_ptr_r - rd_ptr_r) == PTR_W'(ROOM_W'(DEPTH) - room_r));
  a_valid_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_valid && !i_ready |=> o_valid && $stable(
      o_rec
  ));

endmodule
