module alp_mem_switch_formal_sim
  import alp_pkg::*, alp_cfg_pkg::*;
#(
    parameter int unsigned CYCLES     = 8000,
    parameter bit          LIVE       = 1'b0,
    parameter int unsigned DELIVER    = 24,
    parameter int unsigned WATCH_REQ  = 0,
    parameter int unsigned WATCH_BANK = 0
);

  localparam int unsigned REQS = 3;
  localparam int unsigned BANKS = 2;
  localparam int unsigned ROWS = 8;
  localparam int unsigned REQ_IDX_W = $clog2(REQS);
  localparam int unsigned BANK_IDX_W = $clog2(BANKS);

  logic                  clk;
  logic                  rst_n;
  logic [      REQS-1:0] mreq_valid;
  logic [      REQS-1:0] mreq_we;
  row_t [      REQS-1:0] mreq_row;
  logic [     BANKS-1:0] bank_init_done;
  logic [ REQ_IDX_W-1:0] watch_req;
  logic [BANK_IDX_W-1:0] watch_bank;
  logic                  mark;
  logic                  lock;

  alp_mem_switch_formal #(
      .LIVE   (LIVE),
      .DELIVER(DELIVER),
      .REQS   (REQS),
      .BANKS  (BANKS),
      .ROWS   (ROWS)
  ) u_harness (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_mreq_valid    (mreq_valid),
      .i_mreq_we       (mreq_we),
      .i_mreq_row      (mreq_row),
      .i_bank_init_done(bank_init_done),
      .i_watch_req     (watch_req),
      .i_watch_bank    (watch_bank),
      .i_mark          (mark),
      .i_lock          (lock)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Each bank ends its sweep at a random time after reset and stays done until the next one.
  // A done bank still reads done in the reset cycle itself, as the harness requires.
  int sweep_left[BANKS];
  bit restart;
  int req_pct;
  int mark_pct;

  task automatic drive();
    for (int b = 0; b < BANKS; b++) begin
      if (restart) begin
        bank_init_done[b] = 1'b0;
      end
      if (!rst_n) begin
        sweep_left[b] = $urandom_range(0, 40);
      end else if (sweep_left[b] > 0) begin
        sweep_left[b]--;
      end else if (!restart) begin
        bank_init_done[b] = 1'b1;
      end
    end
    for (int r = 0; r < REQS; r++) begin
      mreq_valid[r] = ($urandom_range(0, 99) < req_pct);
      mreq_we[r] = $urandom_range(0, 1);
      mreq_row[r] = row_t'($urandom_range(0, BANKS * ROWS - 1));
    end
    mark = ($urandom_range(0, 99) < mark_pct);
    lock = !LIVE && ($urandom_range(0, 1) == 1);
    restart = !rst_n;
  endtask

  initial begin
    watch_req = REQ_IDX_W'(WATCH_REQ % REQS);
    watch_bank = BANK_IDX_W'(WATCH_BANK % BANKS);
    rst_n = 1'b0;
    mreq_valid = '0;
    mreq_we = '0;
    mreq_row = '0;
    bank_init_done = '0;
    mark = 1'b0;
    lock = 1'b0;
    restart = 1'b1;
    repeat (3) @(negedge clk);
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      if (cycle % 200 == 0) begin
        req_pct = $urandom_range(10, 100);
        mark_pct = $urandom_range(2, 30);
      end
      rst_n = ($urandom_range(0, 299) != 0);
      drive();
      @(negedge clk);
    end
    finish_run();
  end

  // exercise counts
  int unsigned n_sweep;
  int unsigned n_issue_first;
  int unsigned n_issue_second;
  int unsigned n_issue_write;
  int unsigned n_answer_first;
  int unsigned n_answer_second;
  int unsigned n_answer_write;
  int unsigned n_answer;
  int unsigned n_age;
  int unsigned n_reset;
  int unsigned n_lock_held;

  always @(posedge clk) begin
    if (u_harness.checking) begin
      if (!(&u_harness.init_done_r)) n_sweep++;
      if (u_harness.issue_first) n_issue_first++;
      if (u_harness.issue_second) n_issue_second++;
      if (u_harness.issue && u_harness.bank_we[u_harness.watch_bank_r]) n_issue_write++;
      if (u_harness.answer_first) n_answer_first++;
      if (u_harness.answer_second) n_answer_second++;
      if (u_harness.answer_first && u_harness.first_r.we) n_answer_write++;
      if (u_harness.o_mrsp_valid[u_harness.watch_req_r]) n_answer++;
      if (u_harness.age_r > 1) n_age++;
      for (int b = 0; b < BANKS; b++) begin
        if (u_harness.lock_open_r[b] && u_harness.u_switch.in_valid[0] && u_harness.u_switch.in_head[0].we
            && (u_harness.u_switch.in_head[0].bank == 3'(b)))
          n_lock_held++;
      end
    end
    if (u_harness.reset_seen_r && !rst_n) n_reset++;
  end

  task automatic need(string name, int unsigned count);
    if (count == 0) $error("%s was never exercised", name);
    $display("  %s: %0d", name, count);
  endtask

  task automatic finish_run();
    bit ok;
    $display("memory switch, live %0d, watch requester %0d and bank %0d, %0d cycles", LIVE, watch_req,
             watch_bank, CYCLES);
    need("reset after start", n_reset);
    ok = (n_reset != 0);
    if (!LIVE) begin
      need("a_no_early_issue (sweep running)", n_sweep);
      need("a_issue_once and a_issue_row", n_issue_first);
      need("a_issue_order", n_issue_second);
      need("a_issue_wdata", n_issue_write);
      need("a_answer_once, a_answer_data and a_answer_ack", n_answer_first);
      need("a_answer_ack (write)", n_answer_write);
      need("a_answer_order", n_answer_second);
      need("a_answer_owner", n_answer);
      need("a_no_write_in_rmw (write waiting on a locked bank)", n_lock_held);
      ok = ok && (n_sweep != 0) && (n_issue_first != 0) && (n_issue_second != 0) && (n_issue_write != 0)
        && (n_answer_first != 0) && (n_answer_write != 0) && (n_answer_second != 0) && (n_answer != 0) && (n_lock_held != 0);
    end else begin
      need("a_deliver (marked request waiting)", n_age);
      ok = ok && (n_age != 0);
    end
    if (ok) $display("PASS mem_switch_formal");
    else $display("FAIL mem_switch_formal");
    $finish;
  endtask

endmodule
