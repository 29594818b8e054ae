module alp_trace
  import alp_pkg::*;
#(
  parameter int unsigned THREADS = NUM_THREADS,
  parameter int unsigned GROUP = THREADS_PER_QUAD,
  parameter int unsigned QUEUE_DEPTH = 16,
  parameter int unsigned HOLD_ROOM = 12,
  parameter int unsigned ROWS = TRACE_ROWS,
  localparam int unsigned PTR_W = $clog2(ROWS * TRACE_ROW_RECORDS)
) (
  input logic i_clk,
  input logic i_rst_n,

  // threads
  input  trc_evt_t [THREADS-1:0] i_evt,
  output logic     [THREADS-1:0] o_hold,

  // TRACE_CTRL, TRACE_MASK, TRACE_RPTR and a TRACE_LOST write
  input logic               i_enable,
  input logic               i_stall,
  input logic               i_stop_mode,
  input logic [THREADS-1:0] i_mask,
  input logic [  PTR_W-1:0] i_rptr,
  input logic               i_lost_clear,

  // TRACE_STATUS, TRACE_WPTR, TRACE_LOST and the interrupt events
  output logic             o_active,
  output logic             o_full,
  output logic             o_stopped,
  output logic             o_wrapped,
  output logic [PTR_W-1:0] o_wptr,
  output logic [     31:0] o_lost,
  output logic             o_full_set,
  output logic             o_stopped_set,

  // record at the read pointer
  output logic [     63:0] o_data,
  output logic             o_data_valid,
  output logic [PTR_W-1:0] o_data_ptr
);

  localparam int unsigned GROUPS = THREADS / GROUP;
  localparam int unsigned PUSH_MAX = 4;
  localparam int unsigned PUSH_W = $clog2(PUSH_MAX + 1);
  localparam int unsigned ROOM_W = $clog2(QUEUE_DEPTH + 1);
  localparam int unsigned RECORDS = ROWS * TRACE_ROW_RECORDS;

  // Room kept free in stop mode: every queue entry, and each merge register twice, because
  // the records that leave the queues in the cycle of the decision make room for CLOSE records.
  localparam int unsigned RESERVE = THREADS * QUEUE_DEPTH + 2 * GROUPS + 2;
  localparam int unsigned FULL_AT = RECORDS - RESERVE;
  localparam int unsigned DRAIN_WAIT = 3;
  localparam int unsigned GROUP_LOST_W = $clog2(GROUP * PUSH_MAX + 1);
  localparam int unsigned LOST_INC_W = $clog2(THREADS * PUSH_MAX + 1);

  if (THREADS % GROUP != 0 || RESERVE >= RECORDS) begin : g_size_check
    $error("alp_trace: thread count, group size or buffer size out of range");
  end

  typedef enum logic [2:0] {
    TRACE_IDLE,
    TRACE_RUN,
    TRACE_DRAIN,
    TRACE_FLUSH,
    TRACE_LAST
  } trace_state_e;

  // Control inputs pass one register, as the events do, so that a control change and an event
  // sampled at the same edge are ordered alike in every former. The enable reaches the state
  // register directly, and the hold takes the inputs directly, so that it follows a change
  // one cycle late at most.
  logic stop_mode_r;
  logic [THREADS-1:0] mask_r;
  logic lost_clear_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stop_mode_r <= 1'b0;
      mask_r <= '0;
      lost_clear_r <= 1'b0;
    end else begin
      stop_mode_r <= i_stop_mode;
      mask_r <= i_mask;
      lost_clear_r <= i_lost_clear;
    end
  end

  // trace state
  trace_state_e state_r;
  logic trace_on_r;
  logic full_r;
  logic stopped_r;
  logic full_set_r;
  logic stopped_set_r;
  logic [1:0] drain_wait_r;
  logic full_hold_r;
  logic busy_r;
  logic start;
  logic flush;
  logic full_due;
  logic [PTR_W-1:0] wptr;
  logic wrapped;
  logic write_busy;

  // a trace stopped by a full buffer starts again only after the enable has been low
  assign start = (state_r == TRACE_IDLE) && i_enable && !full_hold_r;
  assign flush = (state_r == TRACE_FLUSH);
  assign full_due = stop_mode_r && (int'(wptr) >= int'(FULL_AT) || wrapped);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= TRACE_IDLE;
      trace_on_r <= 1'b0;
      full_r <= 1'b0;
      stopped_r <= 1'b0;
      full_set_r <= 1'b0;
      stopped_set_r <= 1'b0;
      drain_wait_r <= '0;
      full_hold_r <= 1'b0;
    end else begin
      full_set_r <= 1'b0;
      stopped_set_r <= 1'b0;
      if (!i_enable) begin
        full_hold_r <= 1'b0;
      end
      case (state_r)
        TRACE_IDLE: begin
          if (start) begin
            state_r <= TRACE_RUN;
            trace_on_r <= 1'b1;
            full_r <= 1'b0;
            stopped_r <= 1'b0;
          end
        end
        TRACE_RUN: begin
          if (!i_enable || full_due) begin
            state_r <= TRACE_DRAIN;
            trace_on_r <= 1'b0;
            drain_wait_r <= 2'(DRAIN_WAIT);
          end
          if (i_enable && full_due) begin
            full_r <= 1'b1;
            full_set_r <= 1'b1;
            full_hold_r <= 1'b1;
          end
        end
        TRACE_DRAIN: begin
          if (drain_wait_r != '0) begin
            drain_wait_r <= drain_wait_r - 1'b1;
          end else if (!busy_r && !write_busy) begin
            state_r <= TRACE_FLUSH;
          end
        end
        TRACE_FLUSH: begin
          state_r <= TRACE_LAST;
        end
        default: begin
          state_r <= TRACE_IDLE;
          stopped_r <= 1'b1;
          stopped_set_r <= 1'b1;
        end
      endcase
    end
  end

  // per thread: former and queue
  logic [THREADS-1:0][PUSH_W-1:0] push_count;
  trc_rec_t [THREADS-1:0][PUSH_MAX-1:0] push_rec;
  logic [THREADS-1:0][ROOM_W-1:0] room;
  logic [THREADS-1:0][PUSH_W-1:0] lost;
  logic [THREADS-1:0] queue_valid;
  logic [THREADS-1:0] queue_ready;
  trc_rec_t [THREADS-1:0] queue_rec;

  for (genvar t = 0; t < THREADS; t++) begin : g_thread
    alp_trace_former #(
      .QUEUE_DEPTH(QUEUE_DEPTH),
      .HOLD_ROOM(HOLD_ROOM)
    ) u_former (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_thread(TID_W'(t)),
      .i_evt(i_evt[t]),
      .i_trace_on(trace_on_r),
      .i_mask(mask_r[t]),
      .i_hold_allow(i_stall && i_enable && i_mask[t]),
      .i_room(room[t]),
      .o_push_count(push_count[t]),
      .o_push_rec(push_rec[t]),
      .o_lost(lost[t]),
      .o_hold(o_hold[t])
    );

    alp_trace_queue #(
      .DEPTH(QUEUE_DEPTH),
      .PUSH_MAX(PUSH_MAX)
    ) u_queue (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_push_count(push_count[t]),
      .i_push_rec(push_rec[t]),
      .o_room(room[t]),
      .o_valid(queue_valid[t]),
      .i_ready(queue_ready[t]),
      .o_rec(queue_rec[t])
    );
  end

  // per group (quad): round robin over its threads
  logic [GROUPS-1:0] group_valid;
  logic [GROUPS-1:0] group_ready;
  trc_rec_t [GROUPS-1:0] group_rec;

  for (genvar g = 0; g < GROUPS; g++) begin : g_group
    alp_trace_merge #(
      .INPUTS(GROUP)
    ) u_merge (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(queue_valid[g*GROUP+:GROUP]),
      .o_ready(queue_ready[g*GROUP+:GROUP]),
      .i_rec(queue_rec[g*GROUP+:GROUP]),
      .o_valid(group_valid[g]),
      .i_ready(group_ready[g]),
      .o_rec(group_rec[g])
    );
  end

  // cluster merge, one record a cycle into the buffer
  logic merged_valid;
  trc_rec_t merged_rec;

  alp_trace_merge #(
    .INPUTS(GROUPS)
  ) u_merge (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_valid(group_valid),
    .o_ready(group_ready),
    .i_rec(group_rec),
    .o_valid(merged_valid),
    .i_ready(1'b1),
    .o_rec(merged_rec)
  );

  // Records still on their way, registered. Once the formers have stopped forming, records
  // only move forward, so an empty snapshot stays true.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= 1'b0;
    end else begin
      busy_r <= (queue_valid != '0) || (group_valid != '0) || merged_valid;
    end
  end

  alp_trace_buffer #(
    .ROWS(ROWS)
  ) u_buffer (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_valid(merged_valid),
    .i_rec(merged_rec),
    .i_start(start),
    .i_flush(flush),
    .i_active(state_r != TRACE_IDLE),
    .o_wptr(wptr),
    .o_wrapped(wrapped),
    .o_write_busy(write_busy),
    .i_rptr(i_rptr),
    .o_data(o_data),
    .o_data_valid(o_data_valid),
    .o_data_ptr(o_data_ptr)
  );

  // lost records: summed per group, then over the groups, then counted
  logic [GROUPS-1:0][GROUP_LOST_W-1:0] group_lost;
  logic [GROUPS-1:0][GROUP_LOST_W-1:0] group_lost_r;
  logic [LOST_INC_W-1:0] lost_inc;
  logic [LOST_INC_W-1:0] lost_inc_r;
  logic [31:0] lost_r;

  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      group_lost[g] = '0;
      for (int t = 0; t < GROUP; t++) begin
        group_lost[g] = group_lost[g] + GROUP_LOST_W'(lost[g*GROUP+t]);
      end
    end
  end

  always_comb begin
    lost_inc = '0;
    for (int g = 0; g < GROUPS; g++) begin
      lost_inc = lost_inc + LOST_INC_W'(group_lost_r[g]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      group_lost_r <= '0;
      lost_inc_r <= '0;
    end else begin
      group_lost_r <= group_lost;
      lost_inc_r <= lost_inc;
    end
  end

  // The low bits take the add and the high bits choose between their value and its
  // increment, so the counter has no 32-bit carry chain. It stops at all ones.
  logic [LOST_INC_W:0] lost_low_sum;
  logic [31-LOST_INC_W:0] lost_high;
  logic [31:0] lost_counted;

  assign lost_low_sum = {1'b0, lost_r[LOST_INC_W-1:0]} + (LOST_INC_W + 1)'(lost_inc_r);
  assign lost_high = lost_r[31:LOST_INC_W];

  always_comb begin
    if (!lost_low_sum[LOST_INC_W]) begin
      lost_counted = {lost_high, lost_low_sum[LOST_INC_W-1:0]};
    end else if (&lost_high) begin
      lost_counted = '1;
    end else begin
      lost_counted = {lost_high + 1'b1, lost_low_sum[LOST_INC_W-1:0]};
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || start) begin
      lost_r <= '0;
    end else if (lost_clear_r) begin
      lost_r <= 32'(lost_inc_r);
    end else begin
      lost_r <= lost_counted;
    end
  end

  assign o_active = (state_r != TRACE_IDLE);
  assign o_full = full_r;
  assign o_stopped = stopped_r;
  assign o_wrapped = wrapped;
  assign o_wptr = wptr;
  assign o_lost = lost_r;
  assign o_full_set = full_set_r;
  assign o_stopped_set = stopped_set_r;

  // Order check, simulation only: every record that a thread pushes is kept in a reference
  // queue of that thread, and a record placed in the row register must be the oldest one.
`ifndef SYNTHESIS
  localparam int unsigned REF_DEPTH = 64;
  localparam int unsigned REF_W = $clog2(REF_DEPTH);
  localparam int unsigned THREAD_IDX_W = (THREADS > 1) ? $clog2(THREADS) : 1;

  trc_rec_t ref_rec_r[THREADS][REF_DEPTH];
  logic [THREADS-1:0][REF_W-1:0] ref_head_r;
  logic [THREADS-1:0][REF_W-1:0] ref_tail_r;
  logic order_ok;
  logic order_room_ok;
  logic [THREAD_IDX_W-1:0] arrived_thread;

  assign arrived_thread = THREAD_IDX_W'(merged_rec.thread);
  assign order_ok = !merged_valid
      || (ref_rec_r[arrived_thread][ref_head_r[arrived_thread]] == merged_rec);

  always_comb begin
    order_room_ok = 1'b1;
    for (int t = 0; t < THREADS; t++) begin
      if (int'(REF_W'(ref_tail_r[t] - ref_head_r[t])) + int'(push_count[t]) >= REF_DEPTH) begin
        order_room_ok = 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ref_head_r <= '0;
      ref_tail_r <= '0;
    end else begin
      for (int t = 0; t < THREADS; t++) begin
        for (int p = 0; p < PUSH_MAX; p++) begin
          if (p < int'(push_count[t])) begin
            ref_rec_r[t][REF_W'(ref_tail_r[t]+REF_W'(p))] <= push_rec[t][p];
          end
        end
        ref_tail_r[t] <= ref_tail_r[t] + REF_W'(push_count[t]);
      end
      if (merged_valid) begin
        ref_head_r[arrived_thread] <= ref_head_r[arrived_thread] + 1'b1;
      end
    end
  end

  a_thread_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) order_ok);
  a_order_reference_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) order_room_ok);
`endif

  // set while stop mode has held since the trace started
  logic stop_whole_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !stop_mode_r) begin
      stop_whole_r <= 1'b0;
    end else if (start) begin
      stop_whole_r <= 1'b1;
    end
  end

  a_idle_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (state_r == TRACE_IDLE) && !$past(
      trace_on_r
  ) |-> (push_count == '0));
  a_no_hold_when_off :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !trace_on_r |=> (o_hold == '0));
  a_stopped_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r == TRACE_FLUSH) |-> !merged_valid && (queue_valid == '0) && (group_valid == '0));
  a_stop_mode_no_wrap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stop_whole_r |-> !wrapped);

endmodule
