module alp_trace_former
  import alp_pkg::*;
#(
  parameter int unsigned QUEUE_DEPTH = 16,
  parameter int unsigned HOLD_ROOM = 12,
  localparam int unsigned PUSH_MAX = 4,
  localparam int unsigned PUSH_W = $clog2(PUSH_MAX + 1),
  localparam int unsigned ROOM_W = $clog2(QUEUE_DEPTH + 1)
) (
  input logic i_clk,
  input logic i_rst_n,

  input tid_t     i_thread,
  input trc_evt_t i_evt,

  // tracing runs, the thread's mask bit, and the hold is allowed (stall mode, enable and mask
  // bit, as they are at the unit's inputs)
  input logic i_trace_on,
  input logic i_mask,
  input logic i_hold_allow,

  // records into the thread's queue, in order
  input  logic     [  ROOM_W-1:0] i_room,
  output logic     [  PUSH_W-1:0] o_push_count,
  output trc_rec_t [PUSH_MAX-1:0] o_push_rec,
  output logic     [  PUSH_W-1:0] o_lost,
  output logic                    o_hold
);

  localparam int unsigned SLOTS = 5;
  localparam int unsigned SLOT_TIME = 0;
  localparam int unsigned SLOT_SYNC = 1;
  localparam int unsigned SLOT_MAIN = 2;
  localparam int unsigned SLOT_HANDLER = 3;
  localparam int unsigned SLOT_CLOSE = 4;
  localparam int unsigned RETIRED_W = $clog2(TRACE_SEQ_LIMIT);
  localparam logic [TRACE_TARGET_W-1:0] ELAPSED_MAX = '1;
  localparam logic [TRACE_COUNT_W-1:0] SYNC_ARMED = TRACE_COUNT_W'(0);
  localparam logic [TRACE_COUNT_W-1:0] SYNC_STARTED = TRACE_COUNT_W'(1);
  localparam logic [TRACE_COUNT_W-1:0] SYNC_AFTER_LOSS = TRACE_COUNT_W'(2);

  // A thread held since its start has nothing past issue, so its opening needs room for the
  // SYNC, a TIME and a CLOSE only.
  localparam int unsigned START_ROOM = 3;

  if (HOLD_ROOM > QUEUE_DEPTH || HOLD_ROOM < START_ROOM) begin : g_hold_check
    $error("alp_trace_former: HOLD_ROOM out of range");
  end

  trc_evt_t evt_r;
  logic run_r;
  logic open_r;
  logic sync_owed_r;
  logic sync_start_r;
  logic lost_r;
  logic [TRACE_TARGET_W-1:0] next_pc_r;
  logic [RETIRED_W-1:0] retired_r;
  logic [TRACE_TARGET_W-1:0] elapsed_r;
  logic hold_r;
  logic start_held_r;
  logic allow_r;
  logic allow_rise_r;
  logic start_owed_r;

  // events are registered at the unit's edge
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      evt_r <= '0;
    end else begin
      evt_r <= i_evt;
    end
  end

  // stretch open and close
  logic armed;
  logic open_due;
  logic start_due;
  logic start_held;
  logic room_full;
  logic room_start;
  logic open_allowed;
  logic stall_close;
  logic opening;
  logic closing;
  logic open_nxt;
  logic traced;

  assign armed = i_trace_on && i_mask;
  assign open_due = !open_r && armed && !evt_r.stop && (evt_r.start || run_r);
  assign start_due = evt_r.start || start_owed_r;
  assign room_full = (int'(i_room) >= int'(HOLD_ROOM));
  assign room_start = (int'(i_room) >= int'(START_ROOM));

  // The thread registers the hold, and its first instruction can issue in the cycle in which
  // the start reaches evt_r. A start is held only if the hold was high in the cycle before
  // too, and it stays held while the hold stays high. The register takes the start at the
  // input, to keep the event register off the opening path.
  assign start_held = hold_r && start_held_r;

  // In stall mode a stretch opens only with room for everything that the thread's
  // instructions past issue can still form, and the hold keeps the thread waiting.
  assign open_allowed = !allow_r || room_full || (start_held && room_start);
  assign opening = open_due && open_allowed;

  // a thread traced when stall mode is set closes if its queue is short of room
  assign stall_close = allow_rise_r && !room_full;
  assign closing = open_r && (evt_r.stop || !armed || stall_close);
  assign open_nxt = opening || (open_r && !closing);
  assign traced = (open_r || opening) && !closing;

  // candidate records in their order
  logic [SLOTS-1:0] slot_valid;
  trc_rec_t [SLOTS-1:0] slot_rec;
  logic [RETIRED_W-1:0] base;
  logic seq_due;
  logic time_due;
  logic [TRACE_TIME_W-1:0] first_delta;

  assign slot_valid[SLOT_SYNC] = opening || (open_r && sync_owed_r && !closing);
  assign base = slot_valid[SLOT_SYNC] ? '0 : retired_r;
  assign seq_due = (base == RETIRED_W'(TRACE_SEQ_LIMIT - 1));
  assign slot_valid[SLOT_MAIN] = traced
      && (evt_r.trap || (evt_r.retire && (evt_r.taken || evt_r.mret || seq_due)));
  assign slot_valid[SLOT_HANDLER] = traced && evt_r.trap;
  assign slot_valid[SLOT_CLOSE] = closing && !sync_owed_r;

  // a saturated delta counter gets a TIME record of its own, so no cycle is lost
  assign time_due = (elapsed_r[TRACE_TARGET_W-1:TRACE_TIME_W] != '0);
  assign slot_valid[SLOT_TIME] = (time_due && (slot_valid[SLOT_SYNC] || slot_valid[SLOT_MAIN]
                                               || slot_valid[SLOT_CLOSE]))
      || (open_r && !sync_owed_r && !closing && elapsed_r == ELAPSED_MAX);
  assign first_delta = slot_valid[SLOT_TIME] ? '0 : elapsed_r[TRACE_TIME_W-1:0];

  always_comb begin
    slot_rec = '0;
    for (int s = 0; s < SLOTS; s++) begin
      slot_rec[s].thread = i_thread;
    end

    slot_rec[SLOT_TIME].kind = TRC_TIME;
    slot_rec[SLOT_TIME].target = elapsed_r;

    slot_rec[SLOT_SYNC].kind = TRC_SYNC;
    if (lost_r) begin
      slot_rec[SLOT_SYNC].count = SYNC_AFTER_LOSS;
    end else if (opening ? start_due : sync_start_r) begin
      slot_rec[SLOT_SYNC].count = SYNC_STARTED;
    end else begin
      slot_rec[SLOT_SYNC].count = SYNC_ARMED;
    end
    slot_rec[SLOT_SYNC].delta = first_delta;
    slot_rec[SLOT_SYNC].target = evt_r.start ? evt_r.target : next_pc_r;

    slot_rec[SLOT_MAIN].delta = slot_valid[SLOT_SYNC] ? '0 : first_delta;
    if (evt_r.trap) begin
      slot_rec[SLOT_MAIN].kind = TRC_TRAP;
      slot_rec[SLOT_MAIN].count = TRACE_COUNT_W'(base);
      slot_rec[SLOT_MAIN].target = evt_r.epc;
    end else begin
      if (evt_r.mret) begin
        slot_rec[SLOT_MAIN].kind = TRC_MRET;
      end else if (evt_r.taken) begin
        slot_rec[SLOT_MAIN].kind = TRC_BRANCH;
      end else begin
        slot_rec[SLOT_MAIN].kind = TRC_SEQ;
      end
      slot_rec[SLOT_MAIN].count = TRACE_COUNT_W'(base) + 1'b1;
      slot_rec[SLOT_MAIN].target = evt_r.target;
    end

    slot_rec[SLOT_HANDLER].kind = TRC_HANDLER;
    slot_rec[SLOT_HANDLER].count[TRACE_COUNT_W-1] = evt_r.cause_irq;
    slot_rec[SLOT_HANDLER].count[5:0] = evt_r.cause_code;
    slot_rec[SLOT_HANDLER].target = evt_r.target;

    slot_rec[SLOT_CLOSE].kind = TRC_CLOSE;
    slot_rec[SLOT_CLOSE].count = TRACE_COUNT_W'(retired_r);
    slot_rec[SLOT_CLOSE].delta = first_delta;
    slot_rec[SLOT_CLOSE].target = next_pc_r;
  end

  // valid slots packed to the front
  trc_rec_t [PUSH_MAX-1:0] list;
  logic [PUSH_W-1:0] offered;

  always_comb begin
    list = '0;
    offered = '0;
    for (int s = 0; s < SLOTS; s++) begin
      if (slot_valid[s] && int'(offered) < PUSH_MAX) begin
        list[offered[PUSH_W-2:0]] = slot_rec[s];
        offered = offered + 1'b1;
      end
    end
  end

  // The queue takes what fits, the rest is lost, and a SYNC that does not fit stays owed. A
  // thread traced in drop mode keeps its last entry for its CLOSE, which then fits also in the
  // first cycle of stall mode.
  logic keep_last;
  logic [ROOM_W-1:0] room_free;
  logic [PUSH_W-1:0] written;
  logic sync_written;
  logic sync_refused;
  logic [PUSH_W-1:0] lost;

  assign keep_last = open_nxt && !allow_r;
  assign room_free = (keep_last && i_room != '0) ? i_room - 1'b1 : i_room;
  assign written = (int'(offered) > int'(room_free)) ? PUSH_W'(room_free) : offered;
  assign sync_written = slot_valid[SLOT_SYNC] && (written > PUSH_W'(slot_valid[SLOT_TIME]));
  assign sync_refused = slot_valid[SLOT_SYNC] && !sync_written;
  assign lost = offered - written - PUSH_W'(sync_refused);

  // thread state, always followed so that a SYNC knows the next pc
  logic [RETIRED_W-1:0] retired_nxt;
  logic [TRACE_TARGET_W-1:0] elapsed_nxt;

  always_comb begin
    if (!open_nxt || slot_valid[SLOT_MAIN]) begin
      retired_nxt = '0;
    end else begin
      retired_nxt = base + RETIRED_W'(traced && evt_r.retire);
    end
  end

  // a push is told without the pushed count, which is as late as the increment
  always_comb begin
    if (!i_trace_on) begin
      elapsed_nxt = '0;
    end else if (slot_valid != '0 && room_free != '0) begin
      elapsed_nxt = TRACE_TARGET_W'(1);
    end else if (elapsed_r != ELAPSED_MAX) begin
      elapsed_nxt = elapsed_r + 1'b1;
    end else begin
      elapsed_nxt = elapsed_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_r <= 1'b0;
      open_r <= 1'b0;
      sync_owed_r <= 1'b0;
      sync_start_r <= 1'b0;
      lost_r <= 1'b0;
      next_pc_r <= '0;
      retired_r <= '0;
      elapsed_r <= '0;
      hold_r <= 1'b0;
      start_held_r <= 1'b0;
      allow_r <= 1'b0;
      allow_rise_r <= 1'b0;
      start_owed_r <= 1'b0;
    end else begin
      if (evt_r.start) begin
        run_r <= 1'b1;
      end else if (evt_r.stop) begin
        run_r <= 1'b0;
      end
      open_r <= open_nxt;
      sync_owed_r <= open_nxt && (sync_refused || lost != '0);
      if (opening) begin
        sync_start_r <= start_due;
      end
      start_owed_r <= open_due && !opening && start_due;
      start_held_r <= i_evt.start ? hold_r : (open_due && !opening && start_held);
      // a loss of the last trace must not reach the first SYNC of the next
      if (!i_trace_on) begin
        lost_r <= 1'b0;
      end else if (lost != '0) begin
        lost_r <= 1'b1;
      end else if (sync_written) begin
        lost_r <= 1'b0;
      end
      if (evt_r.start || evt_r.retire || evt_r.trap) begin
        next_pc_r <= evt_r.target;
      end
      retired_r <= retired_nxt;
      elapsed_r <= elapsed_nxt;
      hold_r <= i_hold_allow && i_trace_on && (int'(i_room) - int'(written) < int'(HOLD_ROOM));
      allow_r <= i_hold_allow;
      allow_rise_r <= i_hold_allow && !allow_r;
    end
  end

  assign o_push_count = written;
  assign o_push_rec = list;
  assign o_lost = lost;
  assign o_hold = hold_r;

  a_slots_fit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $countones(slot_valid) <= PUSH_MAX);
  a_handler_after_trap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    slot_valid[SLOT_HANDLER] |-> slot_valid[SLOT_MAIN]);
  a_close_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    slot_valid[SLOT_CLOSE] |-> !slot_valid[SLOT_SYNC] && !slot_valid[SLOT_MAIN]);
  a_stop_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    evt_r.stop |-> !evt_r.retire && !evt_r.trap && !evt_r.start);
  a_start_when_stopped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) evt_r.start |-> !run_r);
  a_retire_or_trap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(evt_r.retire && evt_r.trap));
  a_retired_below_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(retired_r) < int'(TRACE_SEQ_LIMIT));
  a_no_push_when_off :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !i_trace_on && !open_r |-> (offered == '0));
  a_lost_forgotten :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_trace_on |=> !lost_r);
  a_stall_no_loss :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) allow_r |-> (lost == '0));
  a_stall_close_no_loss :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !armed && $past(
      allow_r
  ) |-> (lost == '0));
  a_stall_open_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    opening && allow_r |-> room_full || (start_held && room_start));
  a_start_held_owed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) start_held |-> start_due);

endmodule
