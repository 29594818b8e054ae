module alp_mem_tb
  import alp_pkg::*, alp_cfg_pkg::*;
;

  localparam int REQS = NUM_MREQ;
  localparam int TAG_W = $clog2(NUM_MREQ) + MREQ_ID_W;
  localparam int BANK_LINES = BANK_ROWS / 2;
  localparam int SWEEP_CYCLES = (BANK_ROWS > 2048) ? 2048 : BANK_ROWS;
  localparam int CHECK_PORTS = 256;
  localparam int MAX_OUT = 16;
  localparam logic [MAX_BANKS-1:0] ABSENT = ~MAX_BANKS'((1 << NUM_BANKS) - 1);

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  // design under test
  logic [MAX_BANKS-1:0] defect;
  logic mem_ready;
  logic [REQS-1:0] mreq_valid;
  mreq_t [REQS-1:0] mreq;
  logic [REQS-1:0] mreq_ready;
  logic [REQS-1:0] mrsp_valid;
  mrsp_t [REQS-1:0] mrsp;
  logic [NUM_BANKS-1:0] bank_init_done;
  logic [NUM_BANKS-1:0] bank_valid;
  logic [NUM_BANKS-1:0] bank_we;
  logic [NUM_BANKS-1:0][BANK_ROW_W-1:0] bank_row;
  logic [NUM_BANKS-1:0][TAG_W-1:0] bank_tag;
  beat_t [NUM_BANKS-1:0] bank_wdata;
  logic [NUM_BANKS-1:0] bank_rsp_valid;
  logic [NUM_BANKS-1:0] bank_rsp_ack;
  logic [NUM_BANKS-1:0][TAG_W-1:0] bank_rsp_tag;
  beat_t [NUM_BANKS-1:0] bank_rsp_rdata;

  alp_mem_switch u_switch (
    .i_clk(clk),
    .i_rst_n(rst_n),
    .i_bank_defect(defect),
    .o_mem_ready(mem_ready),
    .i_mreq_valid(mreq_valid),
    .i_mreq(mreq),
    .o_mreq_ready(mreq_ready),
    .o_mrsp_valid(mrsp_valid),
    .o_mrsp(mrsp),
    .i_bank_init_done(bank_init_done),
    .o_bank_valid(bank_valid),
    .o_bank_we(bank_we),
    .o_bank_row(bank_row),
    .o_bank_tag(bank_tag),
    .o_bank_wdata(bank_wdata),
    .i_bank_rsp_valid(bank_rsp_valid),
    .i_bank_rsp_ack(bank_rsp_ack),
    .i_bank_rsp_tag(bank_rsp_tag),
    .i_bank_rsp_rdata(bank_rsp_rdata)
  );

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    alp_bank #(
      .ROWS (BANK_ROWS),
      .TAG_W(TAG_W)
    ) u_bank (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .o_init_done(bank_init_done[b]),
      .i_req_valid(bank_valid[b]),
      .i_req_we(bank_we[b]),
      .i_req_row(bank_row[b]),
      .i_req_tag(bank_tag[b]),
      .i_req_wdata(bank_wdata[b]),
      .o_rsp_valid(bank_rsp_valid[b]),
      .o_rsp_ack(bank_rsp_ack[b]),
      .o_rsp_tag(bank_rsp_tag[b]),
      .o_rsp_rdata(bank_rsp_rdata[b])
    );
  end

  // a second remap, checked exhaustively against the expected-value function
  logic [MAX_BANKS-1:0] check_defect;
  row_t [CHECK_PORTS-1:0] check_row;
  logic [CHECK_PORTS-1:0][BANK_W-1:0] check_bank;
  logic [CHECK_PORTS-1:0][BANK_ROW_W-1:0] check_bank_row;

  alp_mem_remap #(
    .PORTS(CHECK_PORTS)
  ) u_check (
    .i_clk(clk),
    .i_rst_n(rst_n),
    .i_bank_defect(check_defect),
    .i_row(check_row),
    .o_bank(check_bank),
    .o_bank_row(check_bank_row)
  );

  int errors = 0;
  int checks = 0;

  task automatic fail(string msg);
    errors++;
    if (errors <= 20) begin
      $display("FAIL t=%0t %s", $time, msg);
    end
  endtask

  // expected placement: ranges of 8, 4, 2 and 1 banks in that order, each taking the next good
  // banks in ascending order, line_count dealt round robin within a range
  function automatic void expect_map(input logic [MAX_BANKS-1:0] dmap, input int line,
                                     output int bank, output int bank_line);
    int good  [$];
    int count;
    int start;
    int base;
    int size;
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (!dmap[b]) begin
        good.push_back(b);
      end
    end
    count = good.size();
    start = 0;
    base = 0;
    bank = -1;
    bank_line = -1;
    for (size = 8; size >= 1; size = size / 2) begin
      if ((count / size) % 2 == 1) begin
        if (line < start + size * BANK_LINES) begin
          bank = good[base+(line-start)%size];
          bank_line = (line - start) / size;
          return;
        end
        start = start + size * BANK_LINES;
        base  = base + size;
      end
    end
  endfunction

  function automatic int mem_rows(input logic [MAX_BANKS-1:0] dmap);
    int n;
    n = 0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (!dmap[b]) begin
        n++;
      end
    end
    return n * BANK_ROWS;
  endfunction

  // requester model
  beat_t model[int];
  logic [REQS-1:0] want;
  mreq_t [REQS-1:0] next_req;
  int outstanding[REQS];
  logic [MAX_OUT-1:0] id_busy[REQS];
  logic [3:0] next_id[REQS];
  beat_t exp_data[REQS][MAX_OUT];
  logic exp_ack[REQS][MAX_OUT];
  int exp_row[REQS][MAX_OUT];
  int order_q[REQS][MAX_BANKS][$];
  int issued = 0;
  int answered = 0;
  int ack_seen[REQS];
  longint cycle = 0;

  // racing phase: reads are checked by the phase itself, against the order the banks saw
  bit racing = 1'b0;
  beat_t got_data[REQS][MAX_OUT];
  int got_count[REQS][MAX_OUT];
  beat_t bank_model[int];
  int lock_row[NUM_BANKS];
  int lock_splits = 0;

  function automatic beat_t random_beat();
    beat_t v;
    for (int i = 0; i < BEAT_W / 32; i++) begin
      v[i*32+:32] = $urandom;
    end
    return v;
  endfunction

  function automatic int bank_of(input int row);
    int bank;
    int bank_line;
    expect_map(defect, row / 2, bank, bank_line);
    return bank;
  endfunction

  // handshakes and responses, sampled at the clock edge
  always @(posedge clk) begin
    if (rst_n) begin
      cycle++;
      for (int r = 0; r < REQS; r++) begin
        if (mreq_valid[r] && mreq_ready[r]) begin
          int id;
          int row;
          id  = int'(mreq[r].id);
          row = int'(mreq[r].row);
          if (id_busy[r][id]) begin
            fail($sformatf("requester %0d reused id %0d", r, id));
          end
          id_busy[r][id] = 1'b1;
          outstanding[r]++;
          issued++;
          exp_ack[r][id] = mreq[r].we;
          exp_row[r][id] = row;
          if (mreq[r].we && !racing) begin
            model[row] = mreq[r].wdata;
          end else if (!racing) begin
            exp_data[r][id] = model.exists(row) ? model[row] : '0;
          end
          order_q[r][bank_of(row)].push_back(id);
        end
        if (mrsp_valid[r]) begin
          int id;
          int bank;
          int head;
          id = int'(mrsp[r].id);
          answered++;
          checks++;
          if (!id_busy[r][id]) begin
            fail($sformatf("requester %0d got a response for idle id %0d", r, id));
          end else begin
            bank = bank_of(exp_row[r][id]);
            head = (order_q[r][bank].size() > 0) ? order_q[r][bank].pop_front() : -1;
            if (head != id) begin
              fail($sformatf(
                   "requester %0d bank %0d order: got id %0d, expected %0d", r, bank, id, head));
            end
            if (mrsp[r].ack != exp_ack[r][id]) begin
              fail($sformatf("requester %0d id %0d ack %0b", r, id, mrsp[r].ack));
            end else if (!exp_ack[r][id] && !racing && mrsp[r].rdata != exp_data[r][id]) begin
              fail($sformatf("requester %0d row %0d read data mismatch", r, exp_row[r][id]));
            end
            if (exp_ack[r][id]) begin
              ack_seen[r]++;
            end
            got_data[r][id] = mrsp[r].rdata;
            got_count[r][id]++;
            id_busy[r][id] = 1'b0;
            outstanding[r]--;
          end
        end
      end
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (bank_valid[b] && defect[b]) begin
          fail($sformatf("request sent to defective bank %0d", b));
        end
      end
    end
  end

  // bank order: no write of another requester may reach a row between the lock read of
  // MREQ_CTRL and its write
  always @(posedge clk) begin
    if (!rst_n) begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        lock_row[b] = -1;
      end
    end else begin
      bit owner_wrote;
      owner_wrote = 1'b0;
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (bank_valid[b]) begin
          int req;
          int id;
          int row;
          req = int'(bank_tag[b][TAG_W-1:MREQ_ID_W]);
          id  = int'(bank_tag[b][MREQ_ID_W-1:0]);
          row = int'(bank_row[b]);
          if (bank_we[b]) begin
            bank_model[b*BANK_ROWS+row] = bank_wdata[b];
            if (req == MREQ_CTRL) begin
              owner_wrote = 1'b1;
            end else if (lock_row[b] == row) begin
              lock_splits++;
              fail(
                  $sformatf(
                  "bank %0d row %0d: write of requester %0d inside a read-modify-write", b, row, req
                  ));
            end
          end else if (req == MREQ_CTRL && id == int'(MREQ_ID_LOCK)) begin
            lock_row[b] = row;
          end
        end
      end
      if (owner_wrote) begin
        for (int b = 0; b < NUM_BANKS; b++) begin
          lock_row[b] = -1;
        end
      end
    end
  end

  // requests change after the edge
  always @(negedge clk) begin
    mreq_valid <= want;
    mreq <= next_req;
  end

  task automatic wait_idle();
    int guard;
    guard = 0;
    while ((issued != answered || want != '0 || mreq_valid != '0) && guard < 100000) begin
      @(posedge clk);
      guard++;
    end
    if (guard >= 100000) begin
      fail("traffic did not drain");
    end
  endtask

  // put one request into a requester's slot and wait for it to be taken; only a lock read of
  // MREQ_CTRL uses the lock id
  task automatic send(input int r, input logic we, input int row, input beat_t data, input bit lock,
                      output int id);
    if (r == MREQ_CTRL && !lock && next_id[r] == MREQ_ID_LOCK) begin
      next_id[r] = next_id[r] + 1'b1;
    end
    while (outstanding[r] >= MAX_OUT - 1 || id_busy[r][lock?MREQ_ID_LOCK : next_id[r]]) begin
      @(posedge clk);
    end
    if (lock) begin
      id = int'(MREQ_ID_LOCK);
    end else begin
      id = int'(next_id[r]);
      next_id[r] = next_id[r] + 1'b1;
    end
    next_req[r].we = we;
    next_req[r].row = row_t'(row);
    next_req[r].id = 4'(id);
    next_req[r].wdata = data;
    want[r] = 1'b1;
    @(posedge clk);
    while (!(mreq_valid[r] && mreq_ready[r])) begin
      @(posedge clk);
    end
    want[r] = 1'b0;
  endtask

  task automatic issue(input int r, input logic we, input int row, input beat_t data);
    int id;
    send(r, we, row, data, 1'b0, id);
  endtask

  // issue one request and wait for its response, at most limit cycles
  task automatic access (input int r, input logic we, input int row, input beat_t data,
                         input bit lock, input int limit, output beat_t rdata);
    int id;
    int seen;
    int waited;
    send(r, we, row, data, lock, id);
    seen = got_count[r][id];
    waited = 0;
    while (got_count[r][id] == seen && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    if (got_count[r][id] == seen) begin
      fail($sformatf("requester %0d row %0d: no response in %0d cycles", r, row, limit));
    end
    rdata = got_data[r][id];
  endtask

  // rows of the racing phase: three per other requester, two of them in bank 0
  function automatic int race_row(input int r, input int k);
    return (k < 2) ? 2 * NUM_BANKS * (r + 1) + k : 2 * (NUM_BANKS * (r + 1) + 1);
  endfunction

  function automatic int window_word(input int row);
    return row % BEAT_WORDS;
  endfunction

  // MREQ_CTRL merges one code word into a row, as the memory window does
  task automatic window_rmw(input int row);
    beat_t old_row;
    beat_t ignored;
    beat_t fresh;
    access (MREQ_CTRL, 1'b0, row, '0, 1'b1, 1000, old_row);
    fresh = random_beat();
    repeat ($urandom % 3) @(posedge clk);
    old_row[window_word(row)*CW_W+:CW_W] = fresh[CW_W-1:0];
    access (MREQ_CTRL, 1'b1, row, old_row, 1'b0, 1000, ignored);
  endtask

  // another requester writes its own rows and reads each back once acknowledged; the words
  // outside the window's word must be its own
  task automatic row_writer(input int r, input int ops);
    for (int i = 0; i < ops; i++) begin
      int row;
      int w;
      beat_t v;
      beat_t back;
      row = race_row(r, $urandom % 3);
      w = window_word(row);
      v = random_beat();
      access (r, 1'b1, row, v, 1'b0, 1000, back);
      access (r, 1'b0, row, '0, 1'b0, 1000, back);
      checks++;
      for (int q = 0; q < BEAT_WORDS; q++) begin
        if (q != w && back[q*CW_W+:CW_W] != v[q*CW_W+:CW_W]) begin
          fail($sformatf("requester %0d row %0d word %0d lost after its acknowledgment", r, row, q
               ));
        end
      end
    end
  endtask

  // random traffic from one requester on its own rows
  task automatic random_traffic(input int r, input int ops, input int rows, input bit hot);
    for (int i = 0; i < ops; i++) begin
      int row;
      int gap;
      if (hot) begin
        row = (($urandom % (rows / 16 / REQS)) * REQS + r) * 16;
      end else begin
        row = ($urandom % (rows / REQS)) * REQS + r;
      end
      issue(r, ($urandom % 2) == 1, row, random_beat());
      gap = $urandom % 4;
      repeat (gap == 3 ? 2 : 0) @(posedge clk);
    end
  endtask

  task automatic fill_and_check(input logic [MAX_BANKS-1:0] dmap, input bit read_first);
    int rows;
    defect = dmap | ABSENT;
    repeat (3) @(posedge clk);
    rows = mem_rows(defect);
    for (int r = 0; r < REQS; r++) begin
      automatic int rr = r;
      fork
        begin
          // every row not written yet still holds the zero code word of the sweep
          if (read_first) begin
            for (int row = rr; row < rows; row += REQS) begin
              issue(rr, 1'b0, row, '0);
            end
          end
          for (int row = rr; row < rows; row += REQS) begin
            beat_t v;
            v = random_beat();
            v[31:0] = 32'(row);
            issue(rr, 1'b1, row, v);
          end
          for (int row = rr; row < rows; row += REQS) begin
            issue(rr, 1'b0, row, '0);
          end
        end
      join_none
    end
    wait fork;
    wait_idle();
    $display("  defect map %02x: %0d rows written and read back", dmap, rows);
  endtask

  initial begin
    int sweep_cycles;
    int acks_before;

    want = '0;
    next_req = '0;
    mreq_valid = '0;
    mreq = '0;
    defect = ABSENT;
    check_defect = ABSENT;
    check_row = '0;
    for (int r = 0; r < REQS; r++) begin
      outstanding[r] = 0;
      id_busy[r] = '0;
      next_id[r] = '0;
      ack_seen[r] = 0;
    end

    repeat (4) @(posedge clk);
    rst_n = 1'b1;

    // power-up sweep: no request is taken acks_before every row holds a zero code word
    $display("sweep");
    sweep_cycles = 0;
    fork
      issue(0, 1'b0, 0, '0);
    join_none
    while (!mem_ready) begin
      if (mreq_ready != '0) begin
        fail("request accepted during the sweep");
      end
      @(posedge clk);
      sweep_cycles++;
    end
    wait fork;
    if (sweep_cycles < SWEEP_CYCLES) begin
      fail($sformatf("memory ready after %0d cycles, below %0d", sweep_cycles, SWEEP_CYCLES));
    end
    wait_idle();
    for (int i = 0; i < 64; i++) begin
      issue(i % REQS, 1'b0, ($urandom % mem_rows(defect)), '0);
    end
    wait_idle();
    $display("  ready after %0d cycles, reads return zero code words", sweep_cycles);

    // random traffic, then all requesters on one bank
    $display("random traffic");
    for (int r = 0; r < REQS; r++) begin
      automatic int rr = r;
      fork
        random_traffic(rr, 600, mem_rows(defect), 1'b0);
      join_none
    end
    wait fork;
    wait_idle();
    $display("hot bank");
    for (int r = 0; r < REQS; r++) begin
      automatic int rr = r;
      fork
        random_traffic(rr, 300, mem_rows(defect), 1'b1);
      join_none
    end
    wait fork;
    wait_idle();

    // a write acknowledgment means another requester reads the new data
    $display("write acknowledgment order");
    for (int i = 0; i < 300; i++) begin
      int a;
      int b;
      int row;
      beat_t v;
      a = $urandom % REQS;
      b = (a + 1 + $urandom % (REQS - 1)) % REQS;
      row = $urandom % mem_rows(defect);
      v = random_beat();
      acks_before = ack_seen[a];
      issue(a, 1'b1, row, v);
      while (ack_seen[a] == acks_before) begin
        @(posedge clk);
      end
      issue(b, 1'b0, row, '0);
    end
    wait_idle();

    // window read-modify-writes racing whole-row writes of every other requester
    $display("window read-modify-write against row writes");
    racing = 1'b1;
    fork
      for (int i = 0; i < 400; i++) begin
        int r;
        r = $urandom % MREQ_CTRL;
        window_rmw(race_row(r, $urandom % 3));
      end
    join_none
    for (int r = 0; r < REQS; r++) begin
      automatic int rr = r;
      if (rr != MREQ_CTRL) begin
        fork
          row_writer(rr, 150);
        join_none
      end
    end
    wait fork;
    wait_idle();
    for (int r = 0; r < MREQ_CTRL; r++) begin
      for (int k = 0; k < 3; k++) begin
        int row;
        int key;
        int bank;
        int bank_line;
        beat_t back;
        row = race_row(r, k);
        expect_map(defect, row / 2, bank, bank_line);
        key = bank * BANK_ROWS + 2 * bank_line + row % 2;
        access (0, 1'b0, row, '0, 1'b0, 1000, back);
        checks++;
        if (!bank_model.exists(key) || back != bank_model[key]) begin
          fail($sformatf("row %0d differs from the last write its bank performed", row));
        end
        model[row] = back;
      end
    end
    racing = 1'b0;
    $display("  %0d writes inside a read-modify-write", lock_splits);

    // a lock whose write goes to another bank after a map change must still end
    $display("lock across a map change");
    begin
      beat_t back;
      beat_t v;
      access (MREQ_CTRL, 1'b0, 2, '0, 1'b1, 1000, back);
      defect = ABSENT | MAX_BANKS'(2);
      repeat (3) @(posedge clk);
      access (MREQ_CTRL, 1'b1, 2, back, 1'b0, 1000, back);
      defect = ABSENT;
      repeat (3) @(posedge clk);
      v = random_beat();
      access (0, 1'b1, 2, v, 1'b0, 1000, back);
      model[2] = v;
      wait_idle();

      // the write under the other map landed in the storage of another row
      racing = 1'b1;
      for (int row = 0; row < 64; row++) begin
        access (0, 1'b0, row, '0, 1'b0, 1000, back);
        model[row] = back;
      end
      racing = 1'b0;
    end

    // whole memory under several defect maps
    $display("defect maps, whole memory");
    fill_and_check(8'h00, 1'b1);
    fill_and_check(8'h10, 1'b0);
    fill_and_check(8'h81, 1'b0);
    fill_and_check(8'h6B, 1'b0);
    fill_and_check(8'hFE, 1'b0);
    defect = ABSENT;

    // the remap for every defect map and every line
    $display("remap, every defect map");
    for (int m = 0; m < 256; m++) begin
      logic [MAX_BANKS-1:0] dmap;
      int line_count;
      dmap = MAX_BANKS'(m);
      if ((dmap & ABSENT) == ABSENT) begin
        check_defect = dmap;
        @(posedge clk);
        @(posedge clk);
        line_count = mem_rows(dmap) / 2;
        for (int first = 0; first < line_count; first += CHECK_PORTS) begin
          for (int p = 0; p < CHECK_PORTS; p++) begin
            check_row[p] = row_t'(2 * (first + p) + ($urandom % 2));
          end
          #1;
          for (int p = 0; p < CHECK_PORTS && first + p < line_count; p++) begin
            int bank;
            int bank_line;
            expect_map(dmap, first + p, bank, bank_line);
            checks++;
            if (int'(check_bank[p]) != bank
              || int'(check_bank_row[p]) != 2 * bank_line + int'(check_row[p][0])) begin
              fail($sformatf(
                   "map %02x line %0d: bank %0d row %0d, expected bank %0d row %0d",
                   dmap,
                   first + p,
                   check_bank[p],
                   check_bank_row[p],
                   bank,
                   2 * bank_line + check_row[p][0]
                   ));
            end
          end
        end
      end
    end

    // a cluster reset ends an open lock
    $display("reset with a lock open");
    begin
      beat_t back;
      beat_t v;
      racing = 1'b1;
      access (MREQ_CTRL, 1'b0, 2, '0, 1'b1, 1000, back);
      rst_n = 1'b0;
      racing = 1'b0;
      model.delete();
      repeat (4) @(posedge clk);
      rst_n = 1'b1;
      while (!mem_ready) begin
        @(posedge clk);
      end
      v = random_beat();
      access (0, 1'b1, 2, v, 1'b0, 1000, back);
      access (1, 1'b0, 2, '0, 1'b0, 1000, back);
      wait_idle();
    end

    if (issued != answered) begin
      fail($sformatf("%0d requests, %0d responses", issued, answered));
    end
    $display("mem: %0d requests, %0d checks, %0d errors", issued, checks, errors);
    if (errors == 0) begin
      $display("PASS mem");
    end else begin
      $display("FAIL mem");
      $fatal(1);
    end
    $finish;
  end

  initial begin
    #50000000;
    $display("FAIL mem: watchdog");
    $fatal(1);
  end

endmodule
