module alp_trace_tb
  import alp_pkg::*, alp_cfg_pkg::*;
#(
    // instructions past issue that a held thread still retires
    parameter int unsigned PIPE = 4,
    // cycles a read may wait for its record
    parameter int unsigned READ_WAIT = 32,
    // a traced thread closes in the cycle a full buffer stops the trace
    parameter bit CLOSE_AT_FULL = 1'b1,
    // cycles from a change of the enable or of the mask at the port to the records it forms
    parameter int unsigned ENABLE_LATENCY = 0,
    parameter int unsigned MASK_LATENCY = 0,
    // records per thread queue, which sets the stop-mode reserve
    parameter int unsigned QUEUE_DEPTH = 16
);

  localparam int unsigned THREADS = NUM_THREADS;
  localparam int unsigned DELTA_MAX = (1 << TRACE_TIME_W) - 1;
  localparam int unsigned TIME_MAX = (1 << TRACE_TARGET_W) - 1;
  localparam int unsigned HOLD_LIMIT = 20000;
  localparam int NO_CUT = 32'h7FFF_FFFF;
  localparam int FULL_AT = TRACE_RECORDS - (THREADS * QUEUE_DEPTH + 2 * THREADS / 4 + 2);

  typedef logic [TRACE_TARGET_W-1:0] word_t;

  typedef struct packed {
    int cycle;
    trc_evt_t evt;
  } event_entry_t;

  typedef struct packed {
    int cycle;
    logic enable;
    logic [THREADS-1:0] mask;
  } control_entry_t;

  typedef struct packed {
    int cycle;
    trc_rec_t rec;
  } expect_entry_t;

  typedef struct packed {
    int cycle;
    word_t pc;
  } pc_entry_t;

  typedef enum int {
    I_PLAIN,
    I_TAKEN,
    I_NEXT,
    I_MRET,
    I_EXCEPTION,
    I_INTERRUPT
  } slot_kind_e;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  int cycle = 0;
  int errors = 0;
  int phase_errors = 0;
  int checks = 0;
  string phase = "reset";

  always @(posedge clk) cycle <= cycle + 1;

  task automatic fail(input string msg);
    errors++;
    phase_errors++;
    if (phase_errors <= 12) $display("FAIL %s cycle %0d: %s", phase, cycle, msg);
  endtask

  task automatic check(input bit ok, input string msg);
    checks++;
    if (!ok) fail(msg);
  endtask

  // unit under test
  trc_evt_t [THREADS-1:0] evt;
  logic [THREADS-1:0] hold;
  logic enable;
  logic stall_mode;
  logic stop_full;
  logic [THREADS-1:0] mask;
  logic active;
  logic full;
  logic stopped;
  logic wrapped;
  logic [TRACE_PTR_W-1:0] wptr;
  logic [31:0] lost;
  logic lost_clear;
  logic [TRACE_PTR_W-1:0] rptr;
  logic full_set;
  logic stopped_set;
  logic [63:0] data;
  logic data_valid;
  logic [TRACE_PTR_W-1:0] data_ptr;

  alp_trace #(
      .THREADS    (THREADS),
      .QUEUE_DEPTH(QUEUE_DEPTH)
  ) u_trace (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_evt        (evt),
      .o_hold       (hold),
      .i_enable     (enable),
      .i_stall      (stall_mode),
      .i_stop_mode  (stop_full),
      .i_mask       (mask),
      .i_rptr       (rptr),
      .i_lost_clear (lost_clear),
      .o_active     (active),
      .o_full       (full),
      .o_stopped    (stopped),
      .o_wrapped    (wrapped),
      .o_wptr       (wptr),
      .o_lost       (lost),
      .o_full_set   (full_set),
      .o_stopped_set(stopped_set),
      .o_data       (data),
      .o_data_valid (data_valid),
      .o_data_ptr   (data_ptr)
  );

  // interrupt events of the trace, and the pointer and lost count as it stopped
  int full_sets;
  int stopped_sets;
  logic [31:0] lost_at_stop;
  logic [TRACE_PTR_W-1:0] wptr_at_stop;
  logic [TRACE_PTR_W-1:0] full_wptr;

  // logs of every input the model replays
  event_entry_t event_log[THREADS][$];
  control_entry_t control_log[$];
  int full_cycle;

  // thread engines
  logic [PIPE-1:0] slot_valid[THREADS];
  slot_kind_e slot_kind[THREADS][PIPE];
  bit running[THREADS];
  bit stop_request[THREADS];
  bit start_request[THREADS];
  int quiet_until[THREADS];
  int issue_percent[THREADS];
  int hold_run[THREADS];
  // the hold as the thread registers it, which gates its issue a cycle late
  bit thread_hold[THREADS];
  word_t pc[THREADS];
  word_t boot_pc[THREADS];
  word_t handler_pc[THREADS];
  int taken_percent;
  int trap_percent;
  int mret_percent;

  // control as the phases set it
  logic enable_set;
  logic stall_set;
  logic stop_full_set;
  logic [THREADS-1:0] mask_set;
  logic enable_last;
  logic [THREADS-1:0] mask_last;
  logic [THREADS-1:0] mask_before;
  // the enable as sampled in the last cycles, the hold may follow it late by one
  logic [ENABLE_LATENCY+1:0] enable_history;
  int issued[THREADS];
  int held_cycles;

  function automatic slot_kind_e draw_kind();
    int r;
    r = $urandom_range(0, 999);
    if (r < trap_percent * 10 / 2) return I_EXCEPTION;
    if (r < trap_percent * 10) return I_INTERRUPT;
    r = $urandom_range(0, 99);
    if (r < mret_percent) return I_MRET;
    if (r < mret_percent + taken_percent) return ($urandom_range(0, 9) == 0) ? I_NEXT : I_TAKEN;
    return I_PLAIN;
  endfunction

  function automatic trc_evt_t make_event(input int t, input slot_kind_e kind);
    trc_evt_t e;
    e = '0;
    case (kind)
      I_PLAIN: begin
        e.retire = 1'b1;
        e.target = pc[t] + 1'b1;
      end
      I_TAKEN: begin
        e.retire = 1'b1;
        e.taken  = 1'b1;
        e.target = word_t'($urandom);
      end
      I_NEXT: begin
        e.retire = 1'b1;
        e.taken  = 1'b1;
        e.target = pc[t] + 1'b1;
      end
      I_MRET: begin
        e.retire = 1'b1;
        e.mret   = 1'b1;
        e.target = word_t'($urandom);
      end
      I_EXCEPTION: begin
        e.trap = 1'b1;
        e.cause_code = 6'($urandom_range(0, 11));
        e.epc = pc[t];
        e.target = handler_pc[t];
      end
      default: begin
        e.trap = 1'b1;
        e.cause_irq = 1'b1;
        e.cause_code = 6'd3;
        e.epc = pc[t];
        e.target = handler_pc[t];
      end
    endcase
    pc[t] = e.target;
    return e;
  endfunction

  // One step a cycle, at the falling edge. Every thread retires what leaves its pipe,
  // reports a finished stop or a start, and issues unless held. Control and events are
  // logged with the cycle of the rising edge that samples them.
  task automatic step();
    int sample;
    logic empty;
    trc_evt_t e;
    sample = cycle + 1;

    for (int t = 0; t < int'(THREADS); t++) begin
      e = '0;
      if (slot_valid[t][PIPE-1]) e = make_event(t, slot_kind[t][PIPE-1]);

      // a trap flushes every younger instruction
      if (e.trap) slot_valid[t] = '0;
      for (int s = PIPE - 1; s > 0; s--) begin
        slot_valid[t][s] = slot_valid[t][s-1];
        slot_kind[t][s]  = slot_kind[t][s-1];
      end
      slot_valid[t][0] = 1'b0;
      empty = (slot_valid[t] == '0);

      if (!e.retire && !e.trap) begin
        if (running[t] && stop_request[t] && empty) begin
          e.stop = 1'b1;
          e.target = pc[t];
          running[t] = 1'b0;
          stop_request[t] = 1'b0;
        end else if (!running[t] && start_request[t]) begin
          e.start = 1'b1;
          pc[t] = boot_pc[t];
          e.target = pc[t];
          running[t] = 1'b1;
          start_request[t] = 1'b0;
        end
      end

      // a held thread issues nothing, and what it issued still retires
      if (hold[t]) begin
        held_cycles++;
        hold_run[t]++;
        check(hold_run[t] < int'(HOLD_LIMIT), $sformatf(
              "thread %0d held for %0d cycles: expected the queue to drain", t, hold_run[t]));
      end else begin
        hold_run[t] = 0;
      end
      if (running[t] && !stop_request[t] && !e.start && !thread_hold[t] &&
          sample >= quiet_until[t] && $urandom_range(0, 99) < issue_percent[t]) begin
        slot_valid[t][0] = 1'b1;
        slot_kind[t][0] = draw_kind();
        issued[t]++;
      end
      thread_hold[t] = hold[t];

      evt[t] = e;
      if (e != '0) event_log[t].push_back('{sample, e});
    end

    // hold only for traced threads of a running stall-mode trace, late by the control latency
    check((hold & ~(mask | mask_before)) == '0, $sformatf("hold %h outside mask %h", hold, mask));
    check(stall_mode || hold == '0, $sformatf("hold %h in drop mode", hold));
    check(enable_history != '0 || hold == '0, $sformatf(
          "hold %h %0d cycles after enable clear", hold, ENABLE_LATENCY + 2));
    check(!stopped || hold == '0, $sformatf("hold %h after the trace stopped", hold));
    check(full_seen <= 2 || hold == '0, $sformatf("hold %h while the full buffer drains", hold));
    mask_before = mask;
    enable_history = {enable_history[ENABLE_LATENCY:0], enable_set};

    enable = enable_set;
    stall_mode = stall_set;
    stop_full = stop_full_set;
    mask = mask_set;
    // each change is logged at the cycle in which it takes effect
    if (mask_set != mask_last) begin
      log_control(sample + MASK_LATENCY, 1'b1, enable_last, mask_set);
      mask_last = mask_set;
    end
    if (enable_set != enable_last) begin
      log_control(sample + ENABLE_LATENCY, 1'b0, enable_set, mask_last);
      enable_last = enable_set;
    end
    if (full && full_cycle < 0) begin
      full_cycle = cycle;
      full_wptr = wptr;
    end
    if (full_set) full_sets++;
    if (stopped_set) stopped_sets++;
  endtask

  // keep the log in cycle order and carry each change into the later entries
  task automatic log_control(input int at, input bit is_mask, input logic enable_value,
                             input logic [THREADS-1:0] mask_value);
    control_entry_t entry;
    int i;
    entry = '{at, enable_value, mask_value};
    i = control_log.size();
    while (i > 0 && control_log[i-1].cycle > at) i--;
    control_log.insert(i, entry);
    for (int j = i + 1; j < control_log.size(); j++) begin
      if (is_mask) control_log[j].mask = mask_value;
      else control_log[j].enable = enable_value;
    end
  endtask

  // the stop-mode full flag may take two cycles to silence the hold
  int full_seen = 0;
  always @(posedge clk) full_seen <= (full && stop_full) ? full_seen + 1 : 0;

  task automatic run(input int cycles);
    repeat (cycles) begin
      @(negedge clk);
      step();
    end
  endtask

  // Quiet a thread around a control change. It stops issuing until its pipe is empty, and
  // nothing of it is sampled within two cycles of the change.
  task automatic quiet_threads(input logic [THREADS-1:0] threads, input int cycles);
    for (int t = 0; t < int'(THREADS); t++) begin
      if (threads[t]) quiet_until[t] = cycle + cycles + PIPE + 6;
    end
    run(PIPE + 3);
  endtask

  task automatic set_mask(input logic [THREADS-1:0] value);
    quiet_threads(value ^ mask_set, 0);
    mask_set = value;
    run(3);
  endtask

  task automatic start_threads(input logic [THREADS-1:0] threads);
    for (int t = 0; t < int'(THREADS); t++) begin
      if (threads[t] && (!running[t] || stop_request[t])) start_request[t] = 1'b1;
    end
    run(2);
  endtask

  task automatic stop_threads(input logic [THREADS-1:0] threads);
    for (int t = 0; t < int'(THREADS); t++) begin
      if (threads[t] && running[t]) stop_request[t] = 1'b1;
    end
  endtask

  // every phase starts from a cluster reset with every thread stopped
  task automatic reset_all(input int cycles);
    rst_n = 1'b0;
    enable_set = 1'b0;
    stall_set = 1'b0;
    stop_full_set = 1'b0;
    mask_set = '0;
    enable_last = 1'b0;
    mask_last = '0;
    mask_before = '0;
    enable_history = '0;
    lost_clear = 1'b0;
    rptr = '0;
    for (int t = 0; t < int'(THREADS); t++) begin
      slot_valid[t] = '0;
      running[t] = 1'b0;
      stop_request[t] = 1'b0;
      start_request[t] = 1'b0;
      quiet_until[t] = 0;
      issue_percent[t] = 0;
      hold_run[t] = 0;
      thread_hold[t] = 1'b0;
      issued[t] = 0;
      boot_pc[t] = word_t'(32'h2000_0000 + t * 32'h40_0000);
      handler_pc[t] = word_t'(32'h2100_0000 + t * 32'h40_0000);
      pc[t] = boot_pc[t];
      event_log[t].delete();
    end
    control_log.delete();
    full_cycle = -1;
    full_sets = 0;
    stopped_sets = 0;
    held_cycles = 0;
    taken_percent = 10;
    trap_percent = 1;
    mret_percent = 2;
    run(cycles);
    @(negedge clk);
    rst_n = 1'b1;
    step();
  endtask

  // model

  expect_entry_t expected[THREADS][$];
  pc_entry_t pc_history[THREADS][$];

  // Replay one thread's events and the control changes in cycle order. Nothing is formed
  // from the cycle cut on, except the closing records of that cycle when close_at_cut is set.
  task automatic replay(input int t, input int cut, input bit close_at_cut);
    bit on;
    bit on_next;
    bit stretch;
    bit thread_running;
    bit enabled;
    word_t next_pc;
    int count;
    int base;
    int ei;
    int ci;
    int c;
    bit take_control;
    trc_evt_t e;

    on = 0;
    stretch = 0;
    thread_running = 0;
    enabled = 0;
    next_pc = '0;
    count = 0;
    base = 0;
    ei = 0;
    ci = 0;
    expected[t].delete();
    pc_history[t].delete();

    while (ei < event_log[t].size() || ci < control_log.size() || on) begin
      if (ei < event_log[t].size() || ci < control_log.size()) begin
        take_control = ci < control_log.size() &&
            (ei >= event_log[t].size() || control_log[ci].cycle <= event_log[t][ei].cycle);
        c = take_control ? control_log[ci].cycle : event_log[t][ei].cycle;
      end else begin
        take_control = 0;
        c = cut;
      end

      // the cut ends a trace like an enable clear
      if (on && c >= cut) begin
        if (stretch && close_at_cut) emit(t, TRC_CLOSE, count, next_pc, cut, base, cut, 1'b1);
        stretch = 0;
        on = 0;
      end
      if (ei >= event_log[t].size() && ci >= control_log.size()) break;

      if (take_control) begin
        if (control_log[ci].enable && !enabled) base = c;
        enabled = control_log[ci].enable;
        on_next = control_log[ci].enable && control_log[ci].mask[t] && c < cut;
        if (on_next && !on && thread_running) begin
          emit(t, TRC_SYNC, 0, next_pc, c, base, cut, 1'b0);
          stretch = 1;
          count = 0;
        end else if (!on_next && on && stretch) begin
          emit(t, TRC_CLOSE, count, next_pc, c, base, cut, 1'b0);
          stretch = 0;
        end
        on = on_next;
        ci++;
      end else begin
        e = event_log[t][ei].evt;
        if (e.start) begin
          thread_running = 1;
          next_pc = e.target;
          if (on) begin
            emit(t, TRC_SYNC, 1, next_pc, c, base, cut, 1'b0);
            stretch = 1;
            count = 0;
          end
        end else if (e.stop) begin
          if (stretch) emit(t, TRC_CLOSE, count, next_pc, c, base, cut, 1'b0);
          stretch = 0;
          thread_running = 0;
        end else if (e.trap) begin
          if (stretch) begin
            emit(t, TRC_TRAP, count, e.epc, c, base, cut, 1'b0);
            emit(t, TRC_HANDLER, {e.cause_irq, 6'd0, e.cause_code}, e.target, c, base, cut, 1'b0);
            count = 0;
          end
          next_pc = e.target;
        end else if (e.retire) begin
          next_pc = e.target;
          if (stretch) begin
            count++;
            if (e.mret) begin
              emit(t, TRC_MRET, count, e.target, c, base, cut, 1'b0);
              count = 0;
            end else if (e.taken) begin
              emit(t, TRC_BRANCH, count, e.target, c, base, cut, 1'b0);
              count = 0;
            end else if (count == int'(TRACE_SEQ_LIMIT)) begin
              emit(t, TRC_SEQ, count, e.target, c, base, cut, 1'b0);
              count = 0;
            end
          end
        end
        pc_history[t].push_back('{c, next_pc});
        ei++;
      end
    end
  endtask

  task automatic emit(input int t, input trc_kind_e kind, input int count, input word_t target,
                      input int c, inout int base, input int cut, input bit closing);
    trc_rec_t rec;
    int delta;
    if (c >= cut && !closing) return;
    delta = c - base;
    if (delta > int'(DELTA_MAX)) begin
      rec = '0;
      rec.thread = tid_t'(t);
      rec.kind = TRC_TIME;
      rec.target = word_t'((delta > int'(TIME_MAX)) ? TIME_MAX : delta);
      expected[t].push_back('{c, rec});
      delta = 0;
    end
    rec.thread = tid_t'(t);
    rec.kind = kind;
    rec.count = TRACE_COUNT_W'(count);
    rec.delta = TRACE_TIME_W'(delta);
    rec.target = target;
    expected[t].push_back('{c, rec});
    base = c;
  endtask

  // read back

  trc_rec_t buffer_records[$];
  trc_rec_t observed[THREADS][$];

  function automatic string show(input trc_rec_t r);
    return $sformatf("%s count %0d delta %0d target %h", r.kind.name(), r.count, r.delta,
                     r.target);
  endfunction

  // the host reads only once the trace has stopped
  task automatic wait_stopped(input int limit, input string why);
    int waited;
    waited = 0;
    while (!stopped && waited < limit) begin
      run(1);
      waited++;
    end
    check(stopped, $sformatf("%s: expected TRACE_STATUS stopped within %0d cycles, observed %0b",
                             why, limit, stopped));
    wptr_at_stop = wptr;
    lost_at_stop = lost;
    check(!active, "stopped trace still reads active");
    run(2);
    check(stopped_sets == 1, $sformatf("%s: expected one stopped event, observed %0d", why,
                                       stopped_sets));
    check(full_sets == (full_cycle >= 0 && stop_full ? 1 : 0), $sformatf(
          "%s: expected %0d full events, observed %0d", why, full_cycle >= 0 && stop_full ? 1 : 0,
          full_sets));
  endtask

  // every record is read at a random pace, and the answer must name its pointer
  task automatic read_buffer(input int first, input int records);
    int waited;
    buffer_records.delete();
    @(negedge clk);
    evt = '0;
    for (int i = 0; i < records; i++) begin
      rptr = TRACE_PTR_W'(first + i);
      waited = 0;
      do begin
        @(negedge clk);
        waited++;
      end while (!(data_valid && data_ptr == rptr) && waited < int'(READ_WAIT));
      check(data_valid && data_ptr == rptr, $sformatf(
            "read of record %0d: expected it within %0d cycles, observed valid %0b for record %0d",
            rptr, READ_WAIT, data_valid, data_ptr));
      buffer_records.push_back(trc_rec_t'(data));
      repeat ($urandom_range(0, 1)) @(negedge clk);
    end
  endtask

  // valid records from the oldest, since a wrapped buffer lost the rest of the row at wptr
  task automatic collect(output int records);
    int first;
    for (int t = 0; t < int'(THREADS); t++) observed[t].delete();
    if (wrapped) begin
      first = (int'(wptr) + 3) / 4 * 4 % TRACE_RECORDS;
      records = int'(TRACE_RECORDS) - ((int'(wptr) % 4 == 0) ? 0 : 4 - int'(wptr) % 4);
    end else begin
      first = 0;
      records = int'(wptr);
    end
    read_buffer(first, records);
    foreach (buffer_records[i]) observed[buffer_records[i].thread].push_back(buffer_records[i]);
  endtask

  // exact comparison of one thread, or of a suffix of its stream once the buffer wrapped
  task automatic compare_thread(input int t, input bit suffix, input bit report, inout int bad);
    int first;
    first = 0;
    if (suffix) first = expected[t].size() - observed[t].size();
    if (first < 0 || (!suffix && observed[t].size() != expected[t].size())) begin
      if (report) begin
        fail($sformatf("thread %0d: expected %0d records, observed %0d", t, expected[t].size(),
                       observed[t].size()));
      end
      bad++;
      first = 0;
    end
    for (int i = 0; i < observed[t].size() && first + i < expected[t].size(); i++) begin
      if (observed[t][i] != expected[t][first+i].rec) begin
        if (report && bad < 3) begin
          fail($sformatf("thread %0d record %0d formed at cycle %0d: expected %s, observed %s",
                         t, first + i, expected[t][first+i].cycle,
                         show(expected[t][first+i].rec), show(observed[t][i])));
        end
        bad++;
      end
    end
  endtask

  // Lossy comparison for drop mode. Every stretch after a SYNC with count 2 runs on the
  // model's stream from some later record. The first record after the sync keeps kind and
  // target and has a count and delta no larger than the model's, and the sync's target is
  // a pc the thread held between the last record kept and that record.
  task automatic compare_lossy(input int t, input bit report, output int syncs, inout int bad);
    int j;
    int last_cycle;
    trc_rec_t sync;
    bit after_sync;
    bit found;
    syncs = 0;
    j = 0;
    last_cycle = 0;
    after_sync = 0;
    sync = '0;
    for (int i = 0; i < observed[t].size(); i++) begin
      if (observed[t][i].kind == TRC_SYNC && observed[t][i].count == 2) begin
        syncs++;
        sync = observed[t][i];
        after_sync = 1;
        continue;
      end
      if (after_sync) begin
        found = 0;
        while (j < expected[t].size()) begin
          if (expected[t][j].rec.kind == observed[t][i].kind &&
              expected[t][j].rec.target == observed[t][i].target &&
              (observed[t][i].kind == TRC_HANDLER || observed[t][i].kind == TRC_TIME ||
               observed[t][i].count <= expected[t][j].rec.count) &&
              observed[t][i].delta <= expected[t][j].rec.delta) begin
            found = 1;
            break;
          end
          j++;
        end
        if (found) begin
          found = 0;
          foreach (pc_history[t][k]) begin
            if (pc_history[t][k].cycle >= last_cycle &&
                pc_history[t][k].cycle <= expected[t][j].cycle &&
                pc_history[t][k].pc == sync.target) begin
              found = 1;
            end
          end
          if (!found && report && bad < 3) begin
            fail($sformatf("thread %0d: SYNC count 2 target %h is no pc held after cycle %0d",
                           t, sync.target, last_cycle));
          end
          if (!found) bad++;
        end else begin
          if (report && bad < 3) begin
            fail($sformatf("thread %0d: after a loss, %s matches no later record", t,
                           show(observed[t][i])));
          end
          bad++;
          break;
        end
        after_sync = 0;
      end else if (j >= expected[t].size() || observed[t][i] != expected[t][j].rec) begin
        if (report && bad < 3) begin
          fail($sformatf("thread %0d record %0d: expected %s, observed %s", t, i,
                         (j < expected[t].size()) ? show(expected[t][j].rec) : "none",
                         show(observed[t][i])));
        end
        bad++;
        break;
      end
      last_cycle = expected[t][j].cycle;
      j++;
    end
  endtask

  int total_expected;

  task automatic model_all(input int cut, input bit close_at_cut);
    total_expected = 0;
    for (int t = 0; t < int'(THREADS); t++) begin
      replay(t, cut, close_at_cut);
      total_expected += expected[t].size();
    end
  endtask

  // stop the trace, read it back and compare with the model
  task automatic dump_thread(input int t);
    int d;
    if (!$value$plusargs("dump_thread=%d", d) || d != t) return;
    foreach (expected[t][i]) $display("  model %0d cycle %0d %s", i, expected[t][i].cycle,
                                      show(expected[t][i].rec));
    foreach (observed[t][i]) $display("  read  %0d %s", i, show(observed[t][i]));
    foreach (event_log[t][i]) $display("  event cycle %0d %p", event_log[t][i].cycle, event_log[t][i].evt);
  endtask

  task automatic finish_exact(input string why);
    int records;
    int bad;
    wait_stopped(20000, why);
    collect(records);
    model_all(NO_CUT, 1'b0);
    check(lost == 0, $sformatf("%s: expected TRACE_LOST 0, observed %0d", why, lost));
    check(wptr == TRACE_PTR_W'(total_expected), $sformatf(
          "%s: expected TRACE_WPTR %0d (%0d records), observed %0d", why,
          total_expected % TRACE_RECORDS, total_expected, wptr));
    check(wrapped == (total_expected >= int'(TRACE_RECORDS)), $sformatf(
          "%s: %0d records, expected wrapped %0b, observed %0b", why, total_expected,
          total_expected >= int'(TRACE_RECORDS), wrapped));
    bad = 0;
    for (int t = 0; t < int'(THREADS); t++) begin
      compare_thread(t, wrapped, 1'b1, bad);
      dump_thread(t);
    end
    $display("  %s: %0d records formed, %0d read back, %0d threads differ, %0d held thread cycles",
             why, total_expected, records, bad, held_cycles);
  endtask

  // every kind in the list must be among the records read back
  task automatic need_kinds(input string why, input trc_kind_e kinds[$]);
    int seen[8];
    string line;
    trc_kind_e kind;
    foreach (seen[k]) seen[k] = 0;
    foreach (buffer_records[i]) seen[buffer_records[i].kind]++;
    line = "";
    foreach (seen[k]) begin
      kind = trc_kind_e'(k);
      line = {line, $sformatf(" %s %0d", kind.name(), seen[k])};
    end
    $display("  %s: read%s", why, line);
    foreach (kinds[i]) begin
      check(seen[kinds[i]] > 0, $sformatf("%s: expected a %s record, observed none", why,
                                          kinds[i].name()));
    end
  endtask

  // phases

  task automatic begin_phase(input string name);
    phase = name;
    phase_errors = 0;
  endtask

  task automatic end_phase();
    if (phase_errors == 0) $display("PASS %s", phase);
    else $display("FAIL %s: %0d errors", phase, phase_errors);
  endtask

  task automatic enable_trace(input bit stall, input bit stop_when_full,
                              input logic [THREADS-1:0] traced);
    stall_set = stall;
    stop_full_set = stop_when_full;
    mask_set = traced;
    quiet_threads('1, 0);
    enable_set = 1'b1;
    run(3);
  endtask

  task automatic disable_trace();
    quiet_threads('1, 0);
    enable_set = 1'b0;
    run(1);
  endtask

  task automatic load(input logic [THREADS-1:0] threads, input int percent);
    for (int t = 0; t < int'(THREADS); t++) issue_percent[t] = threads[t] ? percent : 0;
  endtask

  // every kind, one quad at a time, with the buffer far from full
  task automatic phase_kinds();
    begin_phase("kinds");
    reset_all(4);
    start_threads(32'h0000_000F);
    taken_percent = 20;
    trap_percent = 5;
    mret_percent = 5;
    enable_trace(1'b1, 1'b0, 32'h0000_0007);
    load(32'h0000_000F, 30);
    run(300);
    set_mask(32'h0000_000D);
    run(100);
    set_mask(32'h0000_000F);
    run(100);
    stop_threads(32'h0000_0001);
    run(40);
    start_threads(32'h0000_0001);
    run(200);
    load('0, 0);
    run(9000);
    load(32'h0000_000F, 30);
    run(200);
    disable_trace();
    finish_exact("kinds");
    need_kinds("kinds", '{TRC_BRANCH, TRC_TRAP, TRC_HANDLER, TRC_MRET, TRC_SYNC, TRC_CLOSE, TRC_TIME});
    end_phase();
  endtask

  // the 4,096th sequential retirement and a gap beyond 13 bits of delta
  task automatic phase_seq_time();
    begin_phase("seq_time");
    reset_all(4);
    start_threads(32'h0000_0003);
    taken_percent = 0;
    trap_percent = 0;
    mret_percent = 0;
    enable_trace(1'b1, 1'b0, 32'h0000_0003);
    load(32'h0000_0001, 100);
    run(10000);
    load(32'h0000_0002, 100);
    run(50);
    disable_trace();
    finish_exact("seq_time");
    need_kinds("seq_time", '{TRC_SYNC, TRC_SEQ, TRC_TIME, TRC_CLOSE});
    end_phase();
  endtask

  // heavy load on every thread, half of them traced
  task automatic phase_stall();
    begin_phase("stall");
    reset_all(4);
    start_threads('1);
    taken_percent = 30;
    trap_percent = 2;
    mret_percent = 3;
    enable_trace(1'b1, 1'b0, 32'h5A5A_A5A5);
    load('1, 90);
    for (int i = 0; i < 6; i++) begin
      run(400);
      set_mask(mask_set ^ (32'h1 << $urandom_range(0, THREADS - 1)));
      stop_threads(32'h1 << $urandom_range(0, THREADS - 1));
      run(100);
      start_threads(~{THREADS{1'b0}});
    end
    disable_trace();
    check(held_cycles > 0, "stall: expected traced threads to be held under full load");
    finish_exact("stall");
    end_phase();
  endtask

  // one thread forms exactly the given number of records around the buffer size
  task automatic phase_wrap(input int records);
    int branches;
    begin_phase($sformatf("wrap_%0d", records));
    reset_all(4);
    start_threads(32'h0000_0010);
    taken_percent = 100;
    trap_percent = 0;
    mret_percent = 0;
    enable_trace(1'b1, 1'b0, 32'h0000_0010);
    branches = records - 2;
    load(32'h0000_0010, 100);
    while (issued[4] < branches) run(1);
    load('0, 0);
    run(PIPE + 2);
    disable_trace();
    finish_exact(phase);
    end_phase();
  endtask

  // drop mode under heavy load, with losses, the lost count and syncs with count 2
  task automatic phase_drop();
    int records;
    int bad;
    int syncs;
    int total_syncs;
    begin_phase("drop");
    reset_all(4);
    start_threads('1);
    taken_percent = 40;
    trap_percent = 2;
    mret_percent = 3;
    enable_trace(1'b0, 1'b0, '1);
    load('1, 90);
    run(600);
    disable_trace();
    wait_stopped(20000, "drop");
    collect(records);
    model_all(NO_CUT, 1'b0);
    bad = 0;
    total_syncs = 0;
    for (int t = 0; t < int'(THREADS); t++) begin
      if (wrapped) begin
        // a wrapped lossy stream is checked from its first sync on
        while (observed[t].size() > 0 &&
               !(observed[t][0].kind == TRC_SYNC && observed[t][0].count == 2)) begin
          void'(observed[t].pop_front());
        end
      end
      compare_lossy(t, 1'b1, syncs, bad);
      total_syncs += syncs;
    end
    check(lost > 0, "drop: expected TRACE_LOST above 0 under 32 threads of taken branches");
    check(total_syncs > 0, "drop: expected a SYNC with count 2 after a loss, observed none");
    check(int'(lost) >= total_syncs, $sformatf(
          "drop: expected TRACE_LOST at least the %0d syncs with count 2, observed %0d",
          total_syncs, lost));
    $display("  drop: %0d lost, %0d syncs with count 2, %0d read back, %0d threads differ", lost,
             total_syncs, records, bad);
    @(negedge clk);
    lost_clear = 1'b1;
    @(negedge clk);
    lost_clear = 1'b0;
    run(2);
    check(lost == 0, $sformatf("drop: expected TRACE_LOST 0 after its clear, observed %0d", lost));
    end_phase();
  endtask

  // Stop when full. From the full cycle nothing is formed or held, the queues drain, and then
  // the trace stops. With clear set the host clears the enable while the queues drain.
  task automatic phase_full(input bit stall, input bit clear, input string name);
    int records;
    int bad;
    int best;
    int best_cut;
    int syncs;
    logic [31:0] lost_at_full;
    begin_phase(name);
    reset_all(4);
    start_threads('1);
    taken_percent = 30;
    trap_percent = 2;
    mret_percent = 3;
    enable_trace(stall, 1'b1, 32'hFFFF_0F0F);
    load('1, 80);
    while (!full && cycle < 200000) run(1);
    check(full, "full: expected TRACE_STATUS full under load in stop mode");

    // full once the pointer reaches the room of every queue entry and merge register
    check(int'(full_wptr) >= FULL_AT && int'(full_wptr) <= FULL_AT + 1, $sformatf(
          "%s: expected full at TRACE_WPTR %0d, observed at %0d", name, FULL_AT, full_wptr));
    run(4);
    lost_at_full = lost;
    if (clear) enable_set = 1'b0;
    run(36);
    check(hold == '0, $sformatf("full: expected no hold after full, observed %h", hold));
    wait_stopped(20000, name);
    check(lost == lost_at_full, $sformatf(
          "%s: expected no loss after full, TRACE_LOST went from %0d to %0d", name, lost_at_full,
          lost));
    check(!wrapped, "full: stop mode wrapped");
    load('0, 0);

    // the trace stays stopped until the host clears the enable
    run(20);
    check(clear || (stopped && !active && wptr == wptr_at_stop && lost == lost_at_stop), $sformatf(
          "%s: TRACE_CTRL[0] still set 20 cycles after the stop: expected stopped, WPTR %0d, LOST %0d, observed stopped %0b active %0b WPTR %0d LOST %0d",
          name, wptr_at_stop, lost_at_stop, stopped, active, wptr, lost));
    enable_set = 1'b0;
    run(3);
    collect(records);
    if (stall) check(lost == 0, $sformatf("%s: expected TRACE_LOST 0, observed %0d", name, lost));

    // the cut is the full cycle as the unit saw it, allowing a few cycles of status latency
    best = -1;
    best_cut = 0;
    for (int cut = full_cycle - 3; cut <= full_cycle + 1 && best != 0; cut++) begin
      model_all(cut, CLOSE_AT_FULL);
      bad = 0;
      for (int t = 0; t < int'(THREADS); t++) begin
        if (stall) compare_thread(t, 1'b0, 1'b0, bad);
        else compare_lossy(t, 1'b0, syncs, bad);
      end
      if (best < 0 || bad < best) begin
        best = bad;
        best_cut = cut;
      end
    end
    model_all(best_cut, CLOSE_AT_FULL);
    bad = 0;
    for (int t = 0; t < int'(THREADS); t++) begin
      if (stall) compare_thread(t, 1'b0, 1'b1, bad);
      else compare_lossy(t, 1'b1, syncs, bad);
    end
    check(records == total_expected || !stall, $sformatf(
          "%s: expected %0d records up to the full cycle, observed %0d", name, total_expected,
          records));
    check(records < int'(TRACE_RECORDS), "full: no room was left");
    $display("  %s: full at cycle %0d, cut %0d, %0d records, %0d lost", name, full_cycle,
             best_cut, records, lost);
    end_phase();
  endtask

  // Enable clear with records queued: they drain and every traced thread closes. A thread
  // stopped and restarted with records queued closes and syncs behind them.
  task automatic phase_queued();
    begin_phase("queued");
    reset_all(4);
    start_threads('1);
    taken_percent = 50;
    trap_percent = 0;
    mret_percent = 0;
    enable_trace(1'b1, 1'b0, '1);
    load('1, 100);
    run(200);
    stop_threads(32'h0000_0101);
    run(PIPE + 3);
    start_threads(32'h0000_0101);
    run(100);
    load('0, 0);
    run(PIPE + 2);
    enable_set = 1'b0;
    run(1);
    finish_exact("queued");
    end_phase();
  endtask

  // mask bits toggled on busy threads in stall mode, with no quiet time around the change
  task automatic phase_mask_busy();
    begin_phase("mask_busy");
    reset_all(4);
    start_threads('1);
    taken_percent = 40;
    trap_percent = 4;
    mret_percent = 2;
    enable_trace(1'b1, 1'b0, '1);
    load('1, 90);
    for (int i = 0; i < 20; i++) begin
      run(60);
      mask_set = mask_set ^ THREADS'({$urandom, $urandom} & {$urandom, $urandom});
    end
    run(60);
    disable_trace();
    finish_exact("mask_busy");
    end_phase();
  endtask

  // A mask bit cleared and set again five cycles later on a busy thread in stall mode, while
  // its queue still holds the records from before the clear.
  task automatic phase_mask_flip();
    logic [THREADS-1:0] flip;
    begin_phase("mask_flip");
    reset_all(4);
    start_threads('1);
    taken_percent = 40;
    trap_percent = 10;
    mret_percent = 2;
    enable_trace(1'b1, 1'b0, '1);
    load('1, 90);
    for (int i = 0; i < 40; i++) begin
      run(40);
      flip = THREADS'({$urandom, $urandom} & {$urandom, $urandom});
      mask_set = mask_set & ~flip;
      run(5);
      mask_set = mask_set | flip;
    end
    run(60);
    disable_trace();
    finish_exact("mask_flip");
    end_phase();
  endtask

  // a reset while a partial row is held clears pointers, flags and the lost count
  task automatic phase_reset();
    begin_phase("reset");
    reset_all(4);
    start_threads(32'h0000_0003);
    taken_percent = 100;
    enable_trace(1'b0, 1'b0, 32'h0000_0003);

    // two syncs and one branch, fewer than a row, then time to reach the row register
    load(32'h0000_0001, 100);
    run(1);
    load('0, 0);
    run(PIPE + 12);
    @(negedge clk);
    rst_n = 1'b0;
    evt = '0;
    enable = 1'b0;
    mask = '0;
    repeat (2) @(negedge clk);
    check(hold == '0, "reset: hold in reset");
    rst_n = 1'b1;
    @(negedge clk);
    check(wptr == '0 && !wrapped && !stopped && !active && !full && lost == 0, $sformatf(
          "reset: expected cleared status, observed wptr %0d wrapped %0b stopped %0b active %0b full %0b lost %0d",
          wptr, wrapped, stopped, active, full, lost));
    reset_all(2);
    start_threads(32'h0000_0003);
    taken_percent = 100;
    enable_trace(1'b1, 1'b0, 32'h0000_0003);
    load(32'h0000_0003, 50);
    run(40);
    disable_trace();
    finish_exact("reset");
    end_phase();
  endtask

  // +phases=a,b runs the named phases, and every phase runs without it
  string phases;

  function automatic bit want(input string name);
    string padded;
    padded = {",", phases, ","};
    if (phases == "") return 1;
    for (int i = 0; i + name.len() + 2 <= padded.len(); i++) begin
      if (padded.substr(i, i + name.len() + 1) == {",", name, ","}) return 1;
    end
    return 0;
  endfunction

  initial begin
    if (!$value$plusargs("phases=%s", phases)) phases = "";
    reset_all(4);
    if (want("kinds")) phase_kinds();
    if (want("seq_time")) phase_seq_time();
    if (want("stall")) phase_stall();
    if (want("wrap")) begin
      phase_wrap(1023);
      phase_wrap(1024);
      phase_wrap(1025);
      phase_wrap(1030);
      phase_wrap(2500);
    end
    if (want("drop")) phase_drop();
    if (want("full")) begin
      phase_full(1'b1, 1'b0, "full_stall");
      phase_full(1'b0, 1'b0, "full_drop");
    end
    if (want("full_clear")) begin
      phase_full(1'b1, 1'b1, "full_stall_clear");
      phase_full(1'b0, 1'b1, "full_drop_clear");
    end
    if (want("queued")) phase_queued();
    if (want("mask_busy")) phase_mask_busy();
    if (want("mask_flip")) phase_mask_flip();
    if (want("reset")) phase_reset();
    if (errors == 0) $display("PASS trace: %0d checks", checks);
    else $display("FAIL trace: %0d errors in %0d checks", errors, checks);
    $finish;
  end

endmodule
