module alp_icache_tb
  import alp_pkg::*, alp_cfg_pkg::*;
#(
  parameter int PORTS = 8
);

  localparam int WAYS = 8;
  localparam int DATA_COLS = 5;
  localparam int SETS_USED = 4;
  localparam int TAGS_USED = 12;
  localparam int LINES = SETS_USED * TAGS_USED;
  localparam int BANKS = 8;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  logic  [PORTS-1:0]              fetch_valid;
  row_t  [PORTS-1:0]              fetch_addr;
  logic  [PORTS-1:0]              fetch_ready;
  logic  [PORTS-1:0]              rsp_valid;
  logic  [PORTS-1:0][FETCH_W-1:0] rsp_data;
  logic  [PORTS-1:0]              rsp_err;
  logic  [PORTS-1:0]              inval;
  logic                           mreq_valid;
  mreq_t                          mreq;
  logic                           mreq_ready;
  logic                           mrsp_valid;
  mrsp_t                          mrsp;
  logic                           err_corrected;
  logic                           err_uncorrected;
  logic                           err_parity;

  alp_icache #(
    .PORTS(PORTS)
  ) u_dut (
    .i_clk(clk),
    .i_rst_n(rst_n),
    .i_fetch_valid(fetch_valid),
    .i_fetch_addr(fetch_addr),
    .o_fetch_ready(fetch_ready),
    .o_fetch_rsp_valid(rsp_valid),
    .o_fetch_rsp_data(rsp_data),
    .o_fetch_rsp_err(rsp_err),
    .i_inval(inval),
    .o_mreq_valid(mreq_valid),
    .o_mreq(mreq),
    .i_mreq_ready(mreq_ready),
    .i_mrsp_valid(mrsp_valid),
    .i_mrsp(mrsp),
    .o_err_corrected(err_corrected),
    .o_err_uncorrected(err_uncorrected),
    .o_err_parity(err_parity)
  );

  // memory model: the contents of a row depend on its version
  int unsigned row_version[row_t];
  bit bad_row[row_t];
  bit poison_row[row_t];
  int unsigned epoch;

  typedef struct {
    mrsp_t rsp;
    int unsigned due;
    bit single;
    bit double_err;
  } pending_t;

  pending_t bank_q[BANKS][$];

  typedef struct {
    row_t row;
    int unsigned min_epoch;
  } expect_t;

  expect_t expect_q[PORTS][$];

  int unsigned errors;
  int unsigned cycle;
  int unsigned fetches;
  int unsigned answers;
  int unsigned miss_reads;
  int unsigned err_answers;
  int unsigned exp_corrected;
  int unsigned exp_uncorrected;
  int unsigned got_corrected;
  int unsigned got_uncorrected;
  int unsigned got_parity;
  int unsigned injected_data;
  int unsigned injected_tag;
  int unsigned inval_count;

  int unsigned issue_pct;
  int unsigned inval_per_mille;
  int unsigned pool_lines;
  int unsigned ready_pct;
  int unsigned ready_period;
  int unsigned single_pct;
  int unsigned max_delay;
  int unsigned min_delay;
  bit issuing;
  bit hs[PORTS];
  row_t cursor[PORTS];

  // starvation case: every fetch is a new line, memory answers the oldest due read first
  bit fresh_lines;
  bit oldest_first;
  int unsigned fresh_count;
  int unsigned present_cycle[PORTS];
  int unsigned worst_wait[PORTS];

  task automatic fail(string msg);
    errors++;
    if (errors < 20) begin
      $display("ERROR cycle %0d: %s", cycle, msg);
    end
  endtask

  function automatic row_t pool_row(int unsigned line, bit half);
    int unsigned set;
    int unsigned tag;
    set = line % SETS_USED;
    tag = line / SETS_USED;
    return row_t'({9'(tag + 3), 6'(set * 5 + 2), half});
  endfunction

  function automatic logic [FETCH_W-1:0] row_data(row_t row, int unsigned version);
    logic [FETCH_W-1:0] d;
    for (int i = 0; i < FETCH_W / 32; i++) begin
      d[32*i+:32] = 32'(row) * 32'h9E37_79B9 ^ 32'(version) * 32'h85EB_CA6B ^ 32'(i) * 32'h27D4_EB2F;
    end
    return d;
  endfunction

  function automatic int unsigned version_of(row_t row);
    if (row_version.exists(row)) begin
      return row_version[row];
    end
    return 0;
  endfunction

  // independent SECDED encoder over the package's column table
  function automatic cw_t encode(logic [63:0] data);
    logic [CHK_W-1:0] check;
    check = '0;
    for (int i = 0; i < 64; i++) begin
      if (data[i]) begin
        check ^= SECDED_COLS[i];
      end
    end
    return {check, data};
  endfunction

  // a read: the data is taken when the request is accepted
  task automatic memory_read(mreq_t r);
    pending_t p;
    logic [FETCH_W-1:0] d;
    int unsigned bank;
    d = row_data(r.row, version_of(r.row));
    p.rsp = '0;
    p.rsp.ack = 1'b0;
    p.rsp.id = r.id;
    for (int k = 0; k < BEAT_WORDS; k++) begin
      p.rsp.rdata[k*CW_W+:CW_W] = encode(d[64*k+:64]);
    end
    p.single = 1'b0;
    p.double_err = 1'b0;
    if (bad_row.exists(r.row)) begin
      if (poison_row.exists(r.row)) begin
        p.rsp.rdata[2*CW_W+64+:CHK_W] ^= POISON_CHK;
      end else begin
        p.rsp.rdata[CW_W+5] ^= 1'b1;
        p.rsp.rdata[CW_W+40] ^= 1'b1;
        p.double_err = 1'b1;
      end
    end else if ($urandom_range(0, 99) < single_pct) begin
      int unsigned b;
      b = $urandom_range(0, BEAT_W - 1);
      p.rsp.rdata[b] ^= 1'b1;
      p.single = 1'b1;
    end
    p.due = cycle + $urandom_range(min_delay, max_delay);
    bank  = int'(r.row[3:1]);
    bank_q[bank].push_back(p);
    miss_reads++;
  endtask

  task automatic sample ();
    // answers
    for (int p = 0; p < PORTS; p++) begin
      if (rsp_valid[p] && fresh_lines && cycle - present_cycle[p] > worst_wait[p]) begin
        worst_wait[p] = cycle - present_cycle[p];
      end
      if (rsp_valid[p]) begin
        if (expect_q[p].size() == 0) begin
          fail($sformatf("port %0d answered without a request", p));
        end else begin
          expect_t e;
          bit bad;
          bit ok;
          e   = expect_q[p].pop_front();
          bad = bad_row.exists(e.row);
          answers++;
          if (rsp_err[p] != bad) begin
            fail($sformatf("port %0d row %h err %0d expected %0d", p, e.row, rsp_err[p], bad));
          end
          if (rsp_err[p]) begin
            err_answers++;
          end
          if (!bad) begin
            ok = 1'b0;
            for (int unsigned v = e.min_epoch; v <= epoch; v++) begin
              // versions only move at invalidations; find the row's version at each epoch
              if (rsp_data[p] == row_data(e.row, version_at(e.row, v))) begin
                ok = 1'b1;
              end
            end
            if (!ok) begin
              fail($sformatf(
                   "port %0d row %h wrong data (epoch %0d..%0d)", p, e.row, e.min_epoch, epoch));
            end
          end
        end
      end
    end

    // fetch handshakes
    for (int p = 0; p < PORTS; p++) begin
      hs[p] = fetch_valid[p] && fetch_ready[p];
      if (fetch_ready[p] && !fetch_valid[p]) begin
        fail($sformatf("ready without valid on port %0d", p));
      end
      if (hs[p]) begin
        expect_t e;
        e.row = fetch_addr[p];
        e.min_epoch = epoch;
        expect_q[p].push_back(e);
        fetches++;
      end
    end

    // memory requests and responses
    if (mreq_valid && mreq_ready) begin
      if (mreq.we) begin
        fail("the I-cache wrote memory");
      end
      memory_read(mreq);
    end

    got_corrected += int'(err_corrected);
    got_uncorrected += int'(err_uncorrected);
    got_parity += int'(err_parity);

    // the invalidation of this cycle comes with new code for some rows
    if (inval != '0) begin
      epoch++;
      inval_count++;
      for (int i = 0; i < 6; i++) begin
        row_t r;
        r = pool_row($urandom_range(0, LINES - 1), 1'($urandom_range(0, 1)));
        row_history[r].push_back(epoch);
        row_version[r] = epoch;
      end
    end
  endtask

  // epochs at which each row changed; version at epoch v is the last change at or before v
  int unsigned row_history[row_t][$];

  function automatic int unsigned version_at(row_t row, int unsigned v);
    int unsigned ver;
    ver = 0;
    if (row_history.exists(row)) begin
      foreach (row_history[row][i]) begin
        if (row_history[row][i] <= v) begin
          ver = row_history[row][i];
        end
      end
    end
    return ver;
  endfunction

  task automatic drive();
    int unsigned ready_banks[$];

    for (int p = 0; p < PORTS; p++) begin
      if (hs[p]) begin
        fetch_valid[p] = 1'b0;
        hs[p] = 1'b0;
      end
      if (!fetch_valid[p] && fresh_lines && issuing && expect_q[p].size() == 0) begin
        // sets 32 to 63 hold no line of the pool
        fetch_addr[p] = row_t'({9'(fresh_count / 32), 6'(32 + fresh_count % 32), 1'(p % 2)});
        fresh_count++;
        fetch_valid[p] = 1'b1;
        present_cycle[p] = cycle;
      end else if (!fetch_valid[p] && !fresh_lines && issuing && $urandom_range(0, 99) < issue_pct) begin
        int unsigned roll;
        roll = $urandom_range(0, 99);
        if (roll < 70) begin
          cursor[p] = row_t'(cursor[p] + 1'b1);
          if (!row_in_pool(cursor[p])) begin
            cursor[p] = pool_row($urandom_range(0, pool_lines - 1), 1'b0);
          end
        end else begin
          cursor[p] = pool_row($urandom_range(0, pool_lines - 1), 1'($urandom_range(0, 1)));
        end
        fetch_addr[p]  = cursor[p];
        fetch_valid[p] = 1'b1;
      end
    end

    inval = '0;
    if (issuing && $urandom_range(0, 999) < inval_per_mille) begin
      inval[$urandom_range(0, PORTS-1)] = 1'b1;
    end

    if (ready_period != 0) begin
      mreq_ready = (cycle % ready_period) == 0;
    end else begin
      mreq_ready = $urandom_range(0, 99) < ready_pct;
    end

    // one response a cycle, in order per bank
    mrsp_valid = 1'b0;
    mrsp = '0;
    for (int b = 0; b < BANKS; b++) begin
      if (bank_q[b].size() != 0 && bank_q[b][0].due <= cycle) begin
        ready_banks.push_back(b);
      end
    end
    if (ready_banks.size() != 0) begin
      pending_t pend;
      int unsigned b;
      b = ready_banks[$urandom_range(0, ready_banks.size()-1)];
      if (oldest_first) begin
        foreach (ready_banks[i]) begin
          if (bank_q[ready_banks[i]][0].due < bank_q[b][0].due) begin
            b = ready_banks[i];
          end
        end
      end
      pend = bank_q[b].pop_front();
      mrsp_valid = 1'b1;
      mrsp = pend.rsp;
      exp_corrected += int'(pend.single);
      exp_uncorrected += int'(pend.double_err);
    end
  endtask

  function automatic bit row_in_pool(row_t r);
    for (int l = 0; l < int'(pool_lines); l++) begin
      if (r[ROW_W-1:1] == pool_row(l, 1'b0) [ROW_W-1:1]) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  task automatic step();
    @(posedge clk);
    if (rst_n) begin
      sample ();
    end
    cycle++;
    #1;
    drive();
  endtask

  // parity injection into the arrays, through the simulation models
  int unsigned flip_way;
  int unsigned flip_row;
  int unsigned flip_bit;

  for (genvar w = 0; w < WAYS; w++) begin : g_inject
    task automatic flip_data(int unsigned row, int unsigned b);
      case (b / 64)
        0: u_dut.g_way[w].u_data.g_macro.g_row[0].g_col[0].g_128x64.u_macro.mem[row][b%64] ^= 1'b1;
        1: u_dut.g_way[w].u_data.g_macro.g_row[0].g_col[1].g_128x64.u_macro.mem[row][b%64] ^= 1'b1;
        2: u_dut.g_way[w].u_data.g_macro.g_row[0].g_col[2].g_128x64.u_macro.mem[row][b%64] ^= 1'b1;
        3: u_dut.g_way[w].u_data.g_macro.g_row[0].g_col[3].g_128x64.u_macro.mem[row][b%64] ^= 1'b1;
        default:
        u_dut.g_way[w].u_data.g_macro.g_row[0].g_col[4].g_128x64.u_macro.mem[row][b%64] ^= 1'b1;
      endcase
    endtask

    task automatic flip_tag(int unsigned set, int unsigned b);
      u_dut.g_way[w].u_tag.g_flops.mem[set][b] ^= 1'b1;
    endtask
  end

  task automatic inject(bit tag);
    int unsigned line;
    row_t r;
    line = $urandom_range(0, LINES - 1);
    r = pool_row(line, 1'($urandom_range(0, 1)));
    flip_way = $urandom_range(0, WAYS - 1);
    if (tag) begin
      flip_bit = $urandom_range(0, 9);
      injected_tag++;
    end else begin
      flip_bit = $urandom_range(0, FETCH_W + FETCH_W / 32 - 1);
      injected_data++;
    end
    for (int w = 0; w < WAYS; w++) begin
      if (w == flip_way) begin
        case (w)
          0:
          if (tag) g_inject[0].flip_tag(int'(r[6:1]), flip_bit);
          else g_inject[0].flip_data(int'(r[6:0]), flip_bit);
          1:
          if (tag) g_inject[1].flip_tag(int'(r[6:1]), flip_bit);
          else g_inject[1].flip_data(int'(r[6:0]), flip_bit);
          2:
          if (tag) g_inject[2].flip_tag(int'(r[6:1]), flip_bit);
          else g_inject[2].flip_data(int'(r[6:0]), flip_bit);
          3:
          if (tag) g_inject[3].flip_tag(int'(r[6:1]), flip_bit);
          else g_inject[3].flip_data(int'(r[6:0]), flip_bit);
          4:
          if (tag) g_inject[4].flip_tag(int'(r[6:1]), flip_bit);
          else g_inject[4].flip_data(int'(r[6:0]), flip_bit);
          5:
          if (tag) g_inject[5].flip_tag(int'(r[6:1]), flip_bit);
          else g_inject[5].flip_data(int'(r[6:0]), flip_bit);
          6:
          if (tag) g_inject[6].flip_tag(int'(r[6:1]), flip_bit);
          else g_inject[6].flip_data(int'(r[6:0]), flip_bit);
          default:
          if (tag) g_inject[7].flip_tag(int'(r[6:1]), flip_bit);
          else g_inject[7].flip_data(int'(r[6:0]), flip_bit);
        endcase
      end
    end
  endtask

  // a reset loses the pulses of the beats still in the fill pipeline
  task automatic check_counts(string phase);
    if (got_corrected != exp_corrected) begin
      fail($sformatf("%s: corrected count %0d, expected %0d", phase, got_corrected, exp_corrected));
    end
    if (got_uncorrected != exp_uncorrected) begin
      fail($sformatf(
           "%s: uncorrected count %0d, expected %0d", phase, got_uncorrected, exp_uncorrected));
    end
    total_corrected += got_corrected;
    total_uncorrected += got_uncorrected;
    zero_counts();
  endtask

  task automatic zero_counts();
    got_corrected   = 0;
    exp_corrected   = 0;
    got_uncorrected = 0;
    exp_uncorrected = 0;
  endtask

  int unsigned total_corrected;
  int unsigned total_uncorrected;

  function automatic int unsigned outstanding();
    int unsigned n;
    n = 0;
    for (int p = 0; p < PORTS; p++) begin
      n += expect_q[p].size() + int'(fetch_valid[p]);
    end
    return n;
  endfunction

  task automatic drain(string phase);
    int unsigned limit;
    issuing = 1'b0;
    limit   = 0;
    while (outstanding() != 0 && limit < 5000) begin
      step();
      limit++;
    end
    if (outstanding() != 0) begin
      fail($sformatf("%s: %0d fetches never answered", phase, outstanding()));
    end
  endtask

  task automatic clear_models();
    for (int p = 0; p < PORTS; p++) begin
      expect_q[p].delete();
      hs[p] = 1'b0;
    end
    for (int b = 0; b < BANKS; b++) begin
      bank_q[b].delete();
    end
    fetch_valid = '0;
    inval = '0;
    mrsp_valid = 1'b0;
    mrsp = '0;
    mreq_ready = 1'b1;
  endtask

  task automatic do_reset(int unsigned cycles);
    rst_n = 1'b0;
    repeat (cycles) begin
      @(posedge clk);
      cycle++;
      #1;
      clear_models();
    end
    rst_n = 1'b1;
  endtask

  // one fetch alone, handshake to answer
  task automatic measure(int unsigned p, row_t row, output int unsigned lat,
                         output int unsigned handshake);
    bit done;
    fetch_addr[p] = row;
    fetch_valid[p] = 1'b1;
    done = 1'b0;
    lat = 0;
    handshake = 0;
    for (int i = 0; i < 200 && !done; i++) begin
      @(posedge clk);
      if (fetch_valid[p] && fetch_ready[p]) begin
        handshake = cycle;
      end
      if (rsp_valid[p]) begin
        lat  = cycle - handshake;
        done = 1'b1;
      end
      sample ();
      cycle++;
      #1;
      drive();
    end
    if (!done) begin
      fail($sformatf("fetch of %h on port %0d not answered", row, p));
    end
  endtask

  initial begin
    int unsigned lat;
    int unsigned handshake;
    int unsigned first_cycle;
    int unsigned lat_hit;
    int unsigned lat_miss;

    errors = 0;
    cycle = 0;
    epoch = 0;
    fetches = 0;
    answers = 0;
    miss_reads = 0;
    err_answers = 0;
    exp_corrected = 0;
    exp_uncorrected = 0;
    got_corrected = 0;
    got_uncorrected = 0;
    got_parity = 0;
    total_corrected = 0;
    total_uncorrected = 0;
    injected_data = 0;
    injected_tag = 0;
    inval_count = 0;
    issuing = 1'b0;
    fresh_lines = 1'b0;
    oldest_first = 1'b0;
    ready_period = 0;
    issue_pct = 60;
    inval_per_mille = 4;
    pool_lines = LINES;
    ready_pct = 70;
    single_pct = 5;
    max_delay = 20;
    min_delay = 2;
    fetch_addr = '0;
    for (int p = 0; p < PORTS; p++) begin
      cursor[p] = pool_row(p, 1'b0);
    end

    // rows that always come back bad: three uncorrectable, one poisoned
    bad_row[pool_row(33, 1'b1)] = 1'b1;
    bad_row[pool_row(38, 1'b0)] = 1'b1;
    bad_row[pool_row(44, 1'b1)] = 1'b1;
    bad_row[pool_row(41, 1'b0)] = 1'b1;
    poison_row[pool_row(41, 1'b0)] = 1'b1;

    clear_models();
    do_reset(4);

    // cold miss, then hit
    measure(0, pool_row(0, 1'b0), lat_miss, handshake);
    repeat (40) step();
    measure(1, pool_row(0, 1'b0), lat_hit, handshake);
    $display("miss answered after %0d cycles, hit after %0d cycles (aim 2)", lat_miss, lat_hit);
    if (lat_hit != 2) begin
      fail($sformatf("hit latency %0d", lat_hit));
    end

    // a tag bit flip that turns one line into another must not hit
    begin
      row_t row_a;
      row_t row_b;
      int unsigned parity_before;
      inval[0] = 1'b1;
      step();
      row_a = row_t'({9'h020, 6'd9, 1'b0});
      row_b = row_t'({9'h024, 6'd9, 1'b0});
      measure(0, row_a, lat, handshake);
      repeat (40) step();
      // the first line after the invalidation fills way 0
      g_inject[0].flip_tag(9, 2);
      parity_before = got_parity;
      measure(1, row_b, lat, handshake);
      repeat (10) step();
      if (got_parity == parity_before) begin
        fail("tag parity error not reported");
      end
    end

    // a miss that meets its line's entry in the cycle the entry is released
    begin
      min_delay = 6;
      max_delay = 6;
      ready_period = 2;
      for (int k = 0; k < 24; k++) begin
        row_t row_c;
        inval[0] = 1'b1;
        step();
        row_c = row_t'({9'(9'h030 + k), 6'd20, 1'b0});
        fetch_addr[0] = row_c;
        fetch_valid[0] = 1'b1;
        for (int i = 0; i < 80; i++) begin
          if (i == k) begin
            fetch_addr[1]  = row_c;
            fetch_valid[1] = 1'b1;
          end
          step();
        end
        if (outstanding() != 0) begin
          fail($sformatf("a miss meeting its entry %0d cycles later was never answered", k));
          drain("release race");
        end
      end
      ready_period = 0;
      min_delay = 2;
      max_delay = 20;
    end

    // four misses outstanding, a fifth waits, and a hit passes them all
    measure(PORTS - 1, pool_row(0, 1'b0), lat, handshake);
    repeat (40) step();
    begin
      localparam int MISSES = (PORTS >= 6) ? 5 : PORTS - 1;
      localparam int EARLY = (MISSES > 4) ? 4 : MISSES;
      int unsigned reads_before;
      int unsigned answer_cycle [PORTS];
      int unsigned early;
      int unsigned late;
      min_delay = 40;
      max_delay = 40;
      reads_before = miss_reads;
      for (int p = 0; p < MISSES; p++) begin
        fetch_addr[p]  = row_t'(16'h8000 + 16'(p) * 16'h0102);
        fetch_valid[p] = 1'b1;
      end
      fetch_addr[MISSES]  = pool_row(0, 1'b0);
      fetch_valid[MISSES] = 1'b1;
      for (int p = 0; p < PORTS; p++) begin
        answer_cycle[p] = 0;
      end
      for (int i = 0; i < 200; i++) begin
        @(posedge clk);
        for (int p = 0; p <= MISSES; p++) begin
          if (rsp_valid[p] && answer_cycle[p] == 0) begin
            answer_cycle[p] = i;
          end
        end
        if (i == 30 && miss_reads - reads_before != 2 * EARLY) begin
          fail($sformatf(
               "%0d memory reads with %0d misses outstanding", miss_reads - reads_before, EARLY));
        end
        sample ();
        cycle++;
        #1;
        drive();
      end
      $display("hit under %0d misses answered at %0d", EARLY, answer_cycle[MISSES]);
      if (answer_cycle[MISSES] == 0 || answer_cycle[MISSES] > 10) begin
        fail("the hit waited for the misses");
      end
      early = 0;
      late  = 0;
      for (int p = 0; p < MISSES; p++) begin
        early += int'(answer_cycle[p] != 0 && answer_cycle[p] <= 60);
        late += int'(answer_cycle[p] >= 80);
      end
      if (early != EARLY || late != MISSES - EARLY) begin
        fail("four misses were not served in parallel with a fifth waiting");
      end
      min_delay = 2;
      max_delay = 20;
    end

    // every thread misses on every fetch; the worst wait of each must stay within the bound
    begin
      localparam int unsigned ENTRIES = 4;
      localparam int unsigned LATENCY = 20;
      int unsigned reads;
      int unsigned lifetime;
      int unsigned handover;
      int unsigned alloc_at[PORTS+1];
      int unsigned bound;
      int unsigned worst;
      int unsigned fetches_before;
      reads = 2 * ENTRIES;
      // an entry from its allocation to its release: both reads wait behind the other
      // entries' reads, the memory latency, the answers of the other reads, two decode stages
      lifetime = 1 + reads + LATENCY + (reads - 1) + 2;
      // a free entry to the queue head's allocation: the retry state, the round robin and the
      // fill writes of every outstanding read, then the compare stage
      handover = 2 + (PORTS - 1) + reads + 1;
      // allocation k of the queue waits for k - 1 before it and for the entry k - ENTRIES
      alloc_at[1] = lifetime + handover;
      for (int k = 2; k <= PORTS; k++) begin
        alloc_at[k] = alloc_at[k-1] + handover;
        if (k > ENTRIES && alloc_at[k-ENTRIES] + lifetime + handover > alloc_at[k]) begin
          alloc_at[k] = alloc_at[k-ENTRIES] + lifetime + handover;
        end
      end
      bound = handover + alloc_at[PORTS] + lifetime;
      min_delay = LATENCY;
      max_delay = LATENCY;
      ready_pct = 100;
      single_pct = 0;
      inval_per_mille = 0;
      oldest_first = 1'b1;
      fresh_lines = 1'b1;
      fresh_count = 0;
      for (int p = 0; p < PORTS; p++) begin
        worst_wait[p] = 0;
      end
      fetches_before = fetches;
      issuing = 1'b1;
      repeat (6000) step();
      drain("all threads missing");
      fresh_lines = 1'b0;
      oldest_first = 1'b0;
      worst = 0;
      for (int p = 0; p < PORTS; p++) begin
        if (worst_wait[p] > worst) begin
          worst = worst_wait[p];
        end
      end
      $display("all threads missing: %0d fetches, worst wait %0d cycles, thread %0d worst %0d (bound %0d)",
               fetches - fetches_before, worst, PORTS - 1, worst_wait[PORTS-1], bound);
      if (worst > bound) begin
        fail($sformatf("a thread waited %0d cycles under sustained misses, bound %0d", worst, bound));
      end
      min_delay = 2;
      max_delay = 20;
      ready_pct = 70;
      single_pct = 5;
      inval_per_mille = 4;
    end

    // secondary misses to a line in flight merge with its fill and read nothing more
    begin
      int unsigned reads_before;
      int unsigned answers_before;
      min_delay = 20;
      max_delay = 20;
      reads_before = miss_reads;
      answers_before = answers;
      fetch_addr[0] = row_t'({9'h1F0, 6'd40, 1'b0});
      fetch_valid[0] = 1'b1;
      for (int i = 0; i < 40; i++) begin
        if (i == 1) begin
          fetch_addr[1]  = row_t'({9'h1F0, 6'd40, 1'b0});
          fetch_valid[1] = 1'b1;
        end
        if (i == 3) begin
          fetch_addr[2]  = row_t'({9'h1F0, 6'd40, 1'b1});
          fetch_valid[2] = 1'b1;
        end
        if (i == 24) begin
          fetch_addr[3]  = row_t'({9'h1F0, 6'd40, 1'b1});
          fetch_valid[3] = 1'b1;
        end
        step();
      end
      if (miss_reads - reads_before != 2 || answers - answers_before != 4) begin
        fail($sformatf("secondary misses: %0d reads and %0d answers for one line",
                       miss_reads - reads_before, answers - answers_before));
      end
      min_delay = 2;
      max_delay = 20;
    end

    // a working set that fits: after warm-up nearly every fetch hits
    begin
      int unsigned reads_before;
      int unsigned answers_before;
      pool_lines = 32;
      inval_per_mille = 0;
      issue_pct = 100;
      issuing = 1'b1;
      repeat (500) step();
      reads_before   = miss_reads;
      answers_before = answers;
      repeat (4000) step();
      $display("resident set: %0d answers in 4000 cycles, %0d memory reads",
               answers - answers_before, miss_reads - reads_before);
      if (answers - answers_before < 3600) begin
        fail("hit throughput below 0.9 a cycle");
      end
      drain("resident set");
      pool_lines = LINES;
      inval_per_mille = 4;
      issue_pct = 60;
    end

    // random traffic with misses, invalidations and ECC errors
    issuing = 1'b1;
    repeat (20000) begin
      step();
      if ($urandom_range(0, 999) < 3) begin
        inject($urandom_range(0, 1) == 1);
      end
    end
    drain("random");

    // slow memory and heavy load
    issue_pct = 95;
    ready_pct = 40;
    max_delay = 60;
    issuing   = 1'b1;
    repeat (8000) step();
    drain("slow memory");
    repeat (60) step();
    check_counts("before reset");

    // reset in mid-traffic, then a fetch in the first cycle after it
    issue_pct = 60;
    ready_pct = 80;
    max_delay = 20;
    issuing   = 1'b1;
    repeat (300) step();
    issuing = 1'b0;
    do_reset(3);
    zero_counts();
    first_cycle = cycle;
    measure(2, pool_row(3, 1'b0), lat, handshake);
    if (handshake != first_cycle) begin
      fail("no handshake in the first cycle after reset");
    end
    issuing = 1'b1;
    repeat (3000) step();
    drain("after reset");
    repeat (60) step();
    check_counts("after reset");

    if (got_parity == 0) begin
      fail("no parity error was detected");
    end
    if (err_answers == 0) begin
      fail("no bad block was answered");
    end

    $display("fetches %0d, answers %0d, memory reads %0d, invalidations %0d", fetches, answers,
             miss_reads, inval_count);
    $display(
        "corrected %0d, uncorrected %0d, bad answers %0d, parity %0d (injected %0d data, %0d tag)",
        total_corrected, total_uncorrected, err_answers, got_parity, injected_data, injected_tag);
    if (errors == 0) begin
      $display("icache: PASS");
      $display("1 passed, 0 failed");
    end else begin
      $display("icache: FAIL, %0d errors", errors);
      $display("0 passed, 1 failed");
      $fatal(1, "%0d errors", errors);
    end
    $finish;
  end

  initial begin
    #50000000;
    $display("icache: FAIL, watchdog");
    $fatal(1, "watchdog");
  end

endmodule
