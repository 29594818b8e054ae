module alp_fpu_tb;

  import alp_pkg::*;

  localparam int NT = THREADS_PER_QUAD;
  localparam int NUM_OPS = 21;
  localparam int KEYS = 64;
  localparam int STALL_LIMIT = 5000;
  localparam int RESET_AT = 3000;
  localparam int RESET_CYCLES = 4;
  localparam int THROUGHPUT_OPS = 2000;
  localparam int PIPE_LATENCY = 8;
  localparam int LONE_OPS = 4000;

  typedef struct {
    fop_e op;
    logic dbl;
    logic [2:0] rm;
    ifmt_e ifmt;
    logic [63:0] a;
    logic [63:0] b;
    logic [63:0] c;
    logic [63:0] result;
    logic [4:0] flags;
  } vec_t;

  typedef struct {
    logic busy;
    int vec;
    int seq;
    int unit;
    longint born;
  } pending_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [NT-1:0] req_valid;
  freq_t [NT-1:0] req;
  logic [NT-1:0] req_ready;
  logic [NT-1:0] rsp_valid;
  frsp_t [NT-1:0] rsp;
  logic [NT-1:0] rsp_ready;

  alp_fpu dut (
    .i_clk      (clk),
    .i_rst_n    (rst_n),
    .i_req_valid(req_valid),
    .i_req      (req),
    .o_req_ready(req_ready),
    .o_rsp_valid(rsp_valid),
    .o_rsp      (rsp),
    .i_rsp_ready(rsp_ready)
  );

  always #5 clk = ~clk;

  always @(posedge clk) now <= now + 1;

  // how often an iterative result had to wait, and how often the pipe was held for it
  int hold_waits = 0;
  int pipe_holds = 0;
  always @(posedge clk) begin
    if (rst_n && ((dut.fdiv_done && !dut.fdiv_taken) || (dut.idiv_done && !dut.idiv_taken))) begin
      hold_waits <= hold_waits + 1;
    end
    if (rst_n && (dut.u_issue.pipe_mask & dut.u_issue.pipe_raw) != '0) begin
      pipe_holds <= pipe_holds + 1;
    end
  end

  vec_t vecs[$];
  pending_t pending[NT][KEYS];
  int todo[NT][$];
  int seq[NT];
  int outstanding[NT];
  int current[NT];
  int current_key[NT];
  logic result_full[NT];
  int pass_count[NUM_OPS][2];
  int fail_count[NUM_OPS][2];
  int lost_in_reset;
  int errors;
  int cycle;
  int idle_cycles;
  int issue_prob;
  int drain_prob;
  int max_wait[3];
  longint now = 0;
  longint min_latency[3] = '{default: 1000000};
  longint max_latency[3];
  int wait_count[3][NT];
  string op_names[NUM_OPS] = '{
      "add",
      "sub",
      "mul",
      "madd",
      "msub",
      "nmsub",
      "nmadd",
      "min",
      "max",
      "eq",
      "lt",
      "le",
      "f2f",
      "f2i",
      "i2f",
      "div",
      "sqrt",
      "idiv",
      "idivu",
      "irem",
      "iremu"
  };

  function automatic int unit_of(fop_e op);
    if (op == FOP_DIV || op == FOP_SQRT) return 1;
    if (op >= FOP_IDIV) return 2;
    return 0;
  endfunction

  task automatic load_vectors(string path);
    int fd;
    int n;
    vec_t v;
    logic [31:0] op;
    logic [31:0] dbl;
    logic [31:0] rm;
    logic [31:0] ifmt;
    logic [31:0] flags;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $fatal(1, "FAIL: cannot open vector file %s", path);
    end
    while (!$feof(
        fd
    )) begin
      n = $fscanf(fd, "%h %h %h %h %h %h %h %h %h\n", op, dbl, rm, ifmt, v.a, v.b, v.c, v.result,
                  flags);
      if (n != 9) break;
      v.op = fop_e'(op[4:0]);
      v.dbl = dbl[0];
      v.rm = rm[2:0];
      v.ifmt = ifmt_e'(ifmt[1:0]);
      v.flags = flags[4:0];
      vecs.push_back(v);
    end
    $fclose(fd);
  endtask

  function automatic int pick_key(int t);
    int key;
    key = $urandom_range(KEYS - 1);
    while (pending[t][key].busy) key = (key + 1) % KEYS;
    return key;
  endfunction

  function automatic void check_result(int t, frsp_t r);
    int key;
    pending_t p;
    vec_t v;
    int column;
    key = {r.rd_fp, r.rd};
    p   = pending[t][key];
    if (!p.busy) begin
      $display("FAIL: thread %0d result for idle rd %0d fp %0d", t, r.rd, r.rd_fp);
      errors++;
      return;
    end
    for (int k = 0; k < KEYS; k++) begin
      if (pending[t][k].busy && pending[t][k].unit == p.unit && pending[t][k].seq < p.seq) begin
        $display("FAIL: thread %0d result out of order (rd %0d before an older one)", t, r.rd);
        errors++;
        break;
      end
    end
    v = vecs[p.vec];
    if (now - p.born < min_latency[p.unit]) min_latency[p.unit] = now - p.born;
    if (now - p.born > max_latency[p.unit]) max_latency[p.unit] = now - p.born;
    column = (p.unit == 2) ? int'(v.ifmt == IFMT_L) : int'(v.dbl);
    if (r.data === v.result && r.flags === v.flags) begin
      pass_count[v.op][column]++;
    end else begin
      fail_count[v.op][column]++;
      errors++;
      if (errors < 30) begin
        $display("FAIL: %s dbl=%0d rm=%0d ifmt=%0d a=%h b=%h c=%h got %h/%b expected %h/%b",
                 op_names[v.op], v.dbl, v.rm, v.ifmt, v.a, v.b, v.c, r.data, r.flags, v.result,
                 v.flags);
      end
    end
    pending[t][key].busy = 1'b0;
    outstanding[t]--;
  endfunction

  function automatic freq_t make_req(int t, int vi, int key);
    freq_t q;
    vec_t  v;
    v = vecs[vi];
    q.op = v.op;
    q.dbl = v.dbl;
    q.rm = v.rm;
    q.ifmt = v.ifmt;
    q.a = v.a;
    q.b = v.b;
    q.c = v.c;
    q.rd = key[4:0];
    q.rd_fp = key[5];
    return q;
  endfunction

  // grants to other threads while a request waits, watched on the issue arbiters
  task automatic watch_fairness();
    logic [NT-1:0] want[3];
    logic [NT-1:0] got[3];
    logic any[3];
    want[0] = dut.u_issue.pipe_raw;
    got[0]  = dut.u_issue.pipe_gnt;
    any[0]  = dut.u_issue.o_pipe_valid;
    want[1] = dut.u_issue.fdiv_req;
    got[1]  = dut.u_issue.fdiv_gnt & {NT{dut.u_issue.i_fdiv_ready}};
    any[1]  = dut.u_issue.o_fdiv_valid && dut.u_issue.i_fdiv_ready;
    want[2] = dut.u_issue.idiv_req;
    got[2]  = dut.u_issue.idiv_gnt & {NT{dut.u_issue.i_idiv_ready}};
    any[2]  = dut.u_issue.o_idiv_valid && dut.u_issue.i_idiv_ready;
    for (int u = 0; u < 3; u++) begin
      for (int t = 0; t < NT; t++) begin
        if (!want[u][t] || got[u][t]) begin
          wait_count[u][t] = 0;
        end else if (any[u]) begin
          wait_count[u][t]++;
          if (wait_count[u][t] > max_wait[u]) max_wait[u] = wait_count[u][t];
        end
      end
    end
  endtask

  task automatic reset_phase(int cycles);
    rst_n <= 1'b0;
    for (int i = 0; i < cycles; i++) begin
      @(posedge clk);
      if (i > 0 && (req_ready !== '0 || rsp_valid !== '0)) begin
        $display("FAIL: FPU ports active in reset (ready %b valid %b)", req_ready, rsp_valid);
        errors++;
      end
    end
    for (int t = 0; t < NT; t++) begin
      for (int k = 0; k < KEYS; k++) begin
        if (pending[t][k].busy) begin
          lost_in_reset++;
          pending[t][k].busy = 1'b0;
        end
      end
      outstanding[t] = 0;
      result_full[t] = 1'b0;
      for (int u = 0; u < 3; u++) wait_count[u][t] = 0;
    end
    rsp_ready <= '1;
    rst_n <= 1'b1;
  endtask

  // one traffic run over the per-thread lists; the mixed run varies the rates and resets once
  task automatic run_traffic(input bit mixed, output int busy_cycles, output int accepts);
    int done;
    int reset_done;
    int all_valid;
    reset_done  = !mixed;
    cycle       = 0;
    idle_cycles = 0;
    busy_cycles = 0;
    accepts     = 0;
    forever begin
      @(posedge clk);
      cycle++;
      watch_fairness();

      // results: the thread holds one result register and drains it at random
      for (int t = 0; t < NT; t++) begin
        if (rsp_valid[t] && rsp_ready[t]) begin
          check_result(t, rsp[t]);
          result_full[t] = 1'b1;
          idle_cycles = 0;
        end
        if (result_full[t] && $urandom_range(99) < drain_prob) result_full[t] = 1'b0;
      end

      // requests
      all_valid = (req_valid == '1);
      for (int t = 0; t < NT; t++) begin
        if (req_valid[t] && req_ready[t]) begin
          pending[t][current_key[t]] = '{
              busy: 1'b1,
              vec: current[t],
              seq: seq[t],
              unit: unit_of(vecs[current[t]].op),
              born: now
          };
          seq[t]++;
          outstanding[t]++;
          current[t]  = -1;
          idle_cycles = 0;
          if (all_valid) accepts++;
        end
      end
      if (all_valid) busy_cycles++;

      // reset in mid-traffic, then keep issuing from the first cycle after it
      if (!reset_done && cycle == RESET_AT) begin
        reset_done = 1;
        for (int t = 0; t < NT; t++) begin
          if (current[t] >= 0) begin
            todo[t].push_front(current[t]);
            current[t] = -1;
          end
        end
        req_valid <= '0;
        reset_phase(RESET_CYCLES);
      end

      // traffic phases: full rate, then sparse issue with heavy backpressure
      if (mixed && cycle % 4000 == 2000) begin
        issue_prob = 25;
        drain_prob = 15;
      end else if (mixed && cycle % 4000 == 0) begin
        issue_prob = 95;
        drain_prob = 70;
      end

      done = 1;
      for (int t = 0; t < NT; t++) begin
        if (current[t] < 0 && todo[t].size() != 0 && $urandom_range(99) < issue_prob) begin
          // the scoreboard of a thread keeps every destination unique among its pending ops
          current[t] = todo[t].pop_front();
          current_key[t] = pick_key(t);
          req[t] <= make_req(t, current[t], current_key[t]);
        end
        req_valid[t] <= (current[t] >= 0);
        if (current[t] >= 0 || todo[t].size() != 0 || outstanding[t] != 0) done = 0;
      end
      rsp_ready <= ~{result_full[3], result_full[2], result_full[1], result_full[0]};

      idle_cycles++;
      if (done) break;
      if (idle_cycles > STALL_LIMIT) begin
        $display("FAIL: no progress for %0d cycles", STALL_LIMIT);
        for (int t = 0; t < NT; t++) begin
          $display("  thread %0d: %0d outstanding, %0d to issue", t, outstanding[t],
                   todo[t].size());
        end
        errors++;
        break;
      end
    end
  endtask

  initial begin
    string path;
    int seed;
    int busy_cycles;
    int accepts;
    int total_cycles;
    if (!$value$plusargs("vectors=%s", path)) path = "fpu_vectors.txt";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    load_vectors(path);
    $display("loaded %0d vectors", vecs.size());
    if (vecs.size() == 0) begin
      $fatal(1, "FAIL: no vectors");
    end

    errors = 0;
    lost_in_reset = 0;
    for (int t = 0; t < NT; t++) begin
      seq[t] = 0;
      outstanding[t] = 0;
      current[t] = -1;
      result_full[t] = 1'b0;
      for (int k = 0; k < KEYS; k++) pending[t][k].busy = 1'b0;
    end
    for (int i = 0; i < vecs.size(); i++) todo[i%NT].push_back(i);
    req_valid  = '0;
    rsp_ready  = '1;
    issue_prob = 90;
    drain_prob = 60;

    reset_phase(5);
    run_traffic(1'b1, busy_cycles, accepts);
    total_cycles = cycle;

    // pipe throughput: four threads that always have an operation ready and never stall
    for (int i = 0, n = 0; i < vecs.size() && n < THROUGHPUT_OPS; i++) begin
      if (unit_of(vecs[i].op) == 0) begin
        todo[n%NT].push_back(i);
        n++;
      end
    end
    issue_prob = 100;
    drain_prob = 100;
    run_traffic(1'b0, busy_cycles, accepts);
    total_cycles += cycle;
    $display("pipe throughput: %0d operations accepted in %0d cycles with all threads requesting",
             accepts, busy_cycles);
    if (busy_cycles < THROUGHPUT_OPS / 2 || accepts * 100 < busy_cycles * 95) begin
      $display("FAIL: the pipe accepts fewer than one operation a cycle");
      errors++;
    end

    // one thread alone mixing pipe and iterative operations, so that iterative results meet
    // its own pipe results at the response buffer
    for (int i = 0, n = 0, k = 0; i < vecs.size() && n < LONE_OPS; i++) begin
      if ((unit_of(vecs[i].op) == 0) == (k % 8 != 7)) begin
        todo[0].push_back(i);
        n++;
        k++;
      end
    end
    run_traffic(1'b0, busy_cycles, accepts);
    total_cycles += cycle;
    $display("iterative results that waited: %0d cycles, pipe issue held for them: %0d cycles",
             hold_waits, pipe_holds);
    if (hold_waits == 0 || pipe_holds == 0) begin
      $display("FAIL: the result holding path was not exercised");
      errors++;
    end

    $display("operation  binary32 or W pass/fail  binary64 or L pass/fail");
    for (int o = 0; o < NUM_OPS; o++) begin
      $display("%-9s  %8d / %-6d     %8d / %-6d", op_names[o], pass_count[o][0], fail_count[o][0],
               pass_count[o][1], fail_count[o][1]);
    end
    $display("cycles %0d, results dropped by the mid-traffic reset %0d", total_cycles,
             lost_in_reset);
    $display("latency from request to result, min/max: pipe %0d/%0d, fdiv %0d/%0d, idiv %0d/%0d",
             min_latency[0], max_latency[0], min_latency[1], max_latency[1], min_latency[2],
             max_latency[2]);
    if (min_latency[0] != PIPE_LATENCY) begin
      $display("FAIL: shortest pipe latency %0d, specified %0d", min_latency[0], PIPE_LATENCY);
      errors++;
    end
    $display("most grants to other threads while waiting: pipe %0d, fdiv %0d, idiv %0d",
             max_wait[0], max_wait[1], max_wait[2]);
    for (int u = 0; u < 3; u++) begin
      if (max_wait[u] > NT - 1) begin
        $display("FAIL: a thread waited behind %0d others", max_wait[u]);
        errors++;
      end
    end
    for (int o = 0; o < NUM_OPS; o++) begin
      if (pass_count[o][0] + pass_count[o][1] == 0) begin
        $display("FAIL: no %s operation was checked", op_names[o]);
        errors++;
      end
    end
    if (errors != 0) begin
      $fatal(1, "FAIL: alp_fpu, %0d errors", errors);
    end
    $display("PASS: alp_fpu");
    $finish;
  end

endmodule
