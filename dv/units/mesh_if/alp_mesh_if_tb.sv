module alp_mesh_if_tb;
  import alp_pkg::*, alp_cfg_pkg::*;

  localparam int MESH_X = 1;
  localparam int MESH_Y = 2;
  localparam int OWN = MESH_Y * 4 + MESH_X;
  localparam int TABLE = 8;
  localparam int SLICE_CAP = 4;
  localparam int EGRESS_DEPTH = 2;
  localparam int MAX_CYCLES = 200000;
  localparam int DRAIN_CYCLES = 4000;

  // head fields by bit position, from the packet format of the interface specification
  localparam int B_UNDELIV = 127;
  localparam int B_HDR = 126;
  localparam int B_RET = 125;

  localparam int K_REQ = 0;
  localparam int K_RSP = 1;
  localparam int K_LINE = 2;
  localparam int K_ACK = 3;

  logic clk = 1'b0;
  // the mesh fabric's reset leaf, and the cluster's leaf seen by the interface
  logic rst_n = 1'b0;
  logic crst_n = 1'b0;

  always #5 clk = ~clk;

  mem_size_t mem_size;
  subst_t slice_subst;
  logic run_valid;
  logic [RUN_W-1:0] run;
  logic [(1<<RUN_W)-1:0] run_idle;
  logic sent_valid;
  logic [RUN_W-1:0] sent_run;
  logic answered_valid;
  logic [RUN_W-1:0] answered_run;

  logic inj_valid;
  flit_t inj_flit;
  logic [NUM_VCS-1:0] inj_credit;
  logic ej_valid;
  flit_t ej_flit;
  logic [NUM_VCS-1:0] ej_credit;

  logic meg_req_valid;
  creq_t meg_req;
  logic meg_req_ready;
  logic meg_rsp_valid;
  crsp_t meg_rsp;
  logic meg_rsp_ready;

  logic min_req_valid;
  creq_t min_req;
  tgt_t min_req_tgt;
  logic min_req_ready;
  logic min_rsp_valid;
  crsp_t min_rsp;
  logic min_rsp_ready;

  logic be_tx_valid;
  flit_t be_tx_flit;
  logic be_tx_ready;
  logic be_ack_valid;
  logic [TID_W-1:0] be_ack_id;
  logic [GEN_W-1:0] be_ack_gen;
  logic be_ack_err;
  logic be_rx_valid;
  flit_t be_rx_flit;
  logic be_rx_ready;
  logic be_rx_done_valid;
  logic be_rx_done_err;

  logic err_drop;

  alp_mesh_if #(
    .MESH_X(MESH_X),
    .MESH_Y(MESH_Y)
  ) u_dut (
    .i_clk(clk),
    .i_rst_n(rst_n),
    .i_cluster_rst_n(crst_n),
    .i_mem_size(mem_size),
    .i_slice_subst(slice_subst),
    .i_run_valid(run_valid),
    .i_run(run),
    .i_run_idle(run_idle),
    .o_sent_valid(sent_valid),
    .o_sent_run(sent_run),
    .o_answered_valid(answered_valid),
    .o_answered_run(answered_run),
    .o_inj_valid(inj_valid),
    .o_inj_flit(inj_flit),
    .i_inj_credit(inj_credit),
    .i_ej_valid(ej_valid),
    .i_ej_flit(ej_flit),
    .o_ej_credit(ej_credit),
    .i_meg_req_valid(meg_req_valid),
    .i_meg_req(meg_req),
    .o_meg_req_ready(meg_req_ready),
    .o_meg_rsp_valid(meg_rsp_valid),
    .o_meg_rsp(meg_rsp),
    .i_meg_rsp_ready(meg_rsp_ready),
    .o_min_req_valid(min_req_valid),
    .o_min_req(min_req),
    .o_min_req_tgt(min_req_tgt),
    .i_min_req_ready(min_req_ready),
    .i_min_rsp_valid(min_rsp_valid),
    .i_min_rsp(min_rsp),
    .o_min_rsp_ready(min_rsp_ready),
    .i_be_tx_valid(be_tx_valid),
    .i_be_tx_flit(be_tx_flit),
    .o_be_tx_ready(be_tx_ready),
    .o_be_ack_valid(be_ack_valid),
    .o_be_ack_id(be_ack_id),
    .o_be_ack_gen(be_ack_gen),
    .o_be_ack_err(be_ack_err),
    .o_be_rx_valid(be_rx_valid),
    .o_be_rx_flit(be_rx_flit),
    .i_be_rx_ready(be_rx_ready),
    .i_be_rx_done_valid(be_rx_done_valid),
    .i_be_rx_done_err(be_rx_done_err),
    .o_err_drop(err_drop)
  );

  alp_mesh_run u_run (
    .i_clk(clk),
    .i_rst_n(rst_n),
    .i_cluster_rst_n(crst_n),
    .i_sent_valid(sent_valid),
    .i_sent_run(sent_run),
    .i_answered_valid(answered_valid),
    .i_answered_run(answered_run),
    .o_run_valid(run_valid),
    .o_run(run),
    .o_run_idle(run_idle)
  );

  // knobs, in percent a cycle
  int ej_rate = 60;
  int drain_rate = 70;
  int meg_rsp_rate = 70;
  int min_req_rate = 70;
  int be_rx_rate = 70;
  int be_tx_rate = 80;
  bit hold_inject = 1'b0;
  bit slice_hold = 1'b0;
  bit slice_one = 1'b0;
  bit hold_inject_vc[NUM_VCS];
  bit busy_req[MAX_SLICES];
  bit busy_rsp[MAX_SLICES];
  bit min_ready_rand;
  int done_min = 6;
  int done_max = 20;

  int errors = 0;
  int cycle = 0;

  // stimulus queues of the models
  flit_t ej_q[NUM_VCS][$];
  creq_t meg_q[$];
  flit_t be_tx_q[$];

  // expected outcomes; requests in order per VC, ingress requests by contents without
  // the slot, gen and epoch fields, which the interface uses for its own tag, and with the
  // run of their packet
  typedef struct {
    creq_t req;
    int run;
    logic [127:0] d;
  } ingress_t;

  // What the specification makes of a packet, fixed when the interface takes its head (or its
  // tail, for a drop of a longer packet). The model learns of the take from the credit it
  // returns, one cycle later, so it knows whether the cluster was in reset then.
  typedef enum int {
    M_NONE,
    M_MIN,
    M_ANSWER,
    M_LINE,
    M_RSP,
    M_ACK
  } meta_e;

  typedef struct {
    meta_e kind;
    ingress_t ing;
    tgt_t tgt;
    string key;
    int run;
    bit counts;
    bit drop;
    string reset_key;
    flit_t flits[LINE_DATA_FLITS+1];
  } meta_t;

  meta_t ej_meta[NUM_VCS][$];
  flit_t ej_buf[NUM_VCS][$];
  meta_t ej_buf_meta[NUM_VCS][$];

  // run accounting of the specification, and the lines of the engine being injected
  int m_owed[1<<RUN_W];
  int m_run = 0;
  bit m_valid = 1'b1;
  bit m_in_reset = 1'b1;
  bit model_live = 1'b0;
  bit p_rst = 1'b0;
  bit p_crst = 1'b0;
  int p_sent = -1;
  bit line_open = 1'b0;
  bit line_sink = 1'b0;
  logic [127:0] sink_head;
  logic [127:0] sent_reqs[$];

  flit_t exp_req[2][$];
  flit_t exp_line[$];
  flit_t exp_be_rx[$];
  ingress_t exp_min[string][$];
  int exp_slice[string];
  int exp_answer[string];
  int exp_ack[string];
  int exp_meg_rsp[string];
  int exp_be_ack[string];
  int exp_drops = 0;
  int seen_drops = 0;

  // model state
  int ej_credits[NUM_VCS];
  int inj_fill[NUM_VCS];
  bit inj_open[NUM_VCS];
  bit inj_line_open;
  int inj_count[NUM_VCS];
  typedef struct {
    crsp_t rsp;
    creq_t orig;
    int run;
    logic [127:0] d;
    int tgt;
    int due;
  } pend_t;
  string last_slice_key;
  string last_slice_err;
  string last_done_key;
  string last_done_err;
  pend_t slice_pend[$];
  typedef struct {
    logic [127:0] head;
    logic err;
    int due;
  } done_t;
  done_t done_q[$];
  int slice_accepted = 0;
  int slice_injected = 0;
  int table_peak = 0;
  int at_slice[MAX_SLICES];
  int slice_peak[MAX_SLICES];
  int min_taken[$];
  int be_rx_flits = 0;
  int be_rx_last = 0;

  // outcome counts by case
  int cases[string];
  string missed_cases[4] = '{
      "response delivered, missed",
      "response delivered, not missed",
      "slice answer sent, missed",
      "slice answer sent, not missed"
  };
  string reset_cases[] = '{
      "run kept with nothing owed",
      "run skipped while owed, one-cycle reset",
      "no run while every run owes",
      "request refused without a run",
      "line write refused without a run",
      "answer without a run dropped",
      "answer at a zero count dropped",
      "run released when its count reaches zero",
      "run released in reset by an answer",
      "packet taken in reset, answered",
      "answer taken in reset, not delivered",
      "table entries answered by reset",
      "one-cycle reset after a slice answer",
      "one-cycle reset with a slice answer in it",
      "slice answer in reset refused, error answer",
      "incoming line write cut by reset",
      "line writes in the engine answered by reset",
      "line writes held for the engine answered by reset",
      "engine line write cut by reset",
      "egress queue discarded in reset",
      "discarded requests owe nothing",
      "reset of both clears the run and its counts",
      "cluster reset in traffic"
  };
  string place_cases[4] = '{
      "request placed, all slices",
      "request placed, one of four",
      "request placed, one of a pair",
      "request placed, named slice"
  };

  // edges at which the last item entered, and cycles to the matching output
  int t_meg = 0;
  int t_ej = 0;
  int t_min_rsp = 0;
  int lat_egress = -1;
  int lat_ingress = -1;
  int lat_response = -1;
  int lat_slice = -1;

  task automatic fail(string msg);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, msg);
    if (errors > 20) begin
      $display("mesh_if: FAIL (%0d errors)", errors);
      $finish;
    end
  endtask

  function automatic void count_case(string name);
    if (cases.exists(name)) cases[name]++;
    else cases[name] = 1;
  endfunction

  function automatic void bag_add(ref int bag[string], input string key);
    if (bag.exists(key)) bag[key]++;
    else bag[key] = 1;
  endfunction

  function automatic bit bag_take(ref int bag[string], input string key);
    if (!bag.exists(key)) return 1'b0;
    bag[key]--;
    if (bag[key] == 0) bag.delete(key);
    return 1'b1;
  endfunction

  function automatic string flit_key(flit_t f);
    return $sformatf("%0d%0d%0d%0d_%032h", f.head, f.tail, f.vc, f.poison, f.data);
  endfunction

  // packet building by field position
  function automatic logic [127:0] head_bits(int kind, int dst, int src, int id, int slot,
                                             int gen, int epoch, int run);
    logic [127:0] d;
    d = '0;
    d[124:122] = 3'(kind);
    d[121:118] = 4'(dst);
    d[117:114] = 4'(src);
    d[113:109] = 5'(id);
    d[108:107] = 2'(slot);
    d[106:105] = 2'(gen);
    d[104:103] = 2'(epoch);
    d[102:101] = 2'(run);
    return d;
  endfunction

  function automatic logic [127:0] seal(logic [127:0] d);
    d[B_HDR] = ^{d[124:118], d[100:0]};
    d[B_RET] = ^d[117:101];
    return d;
  endfunction

  function automatic flit_t one_flit(int vc, logic [127:0] d);
    flit_t f;
    f.head = 1'b1;
    f.tail = 1'b1;
    f.vc = 2'(vc);
    f.poison = '0;
    f.data = d;
    return f;
  endfunction

  // the answer that the table gives for a request or line write with good return parity
  function automatic flit_t error_answer(logic [127:0] d);
    logic [127:0] a;
    int kind;
    int op;
    bit store;
    kind = int'(d[124:122]);
    op = int'(d[100:97]);
    store = (kind == K_REQ) && (op == int'(MOP_STORE) || op == int'(MOP_CBO_CLEAN) ||
                                op == int'(MOP_CBO_FLUSH) || op == int'(MOP_CBO_INVAL));
    a = head_bits((kind == K_LINE) ? K_ACK : K_RSP, int'(d[117:114]), int'(d[117:114]),
                  int'(d[113:109]), int'(d[108:107]), int'(d[106:105]), int'(d[104:103]),
                  int'(d[102:101]));
    a[100] = (kind == K_LINE) || store;
    a[99] = !((kind == K_LINE) || store);
    a[98] = 1'b1;
    return one_flit((kind == K_LINE) ? 2 : 2 + int'(d[109]), seal(a));
  endfunction

  function automatic int home_slice_model(int tag, int line);
    int h;
    h = (line & 7) ^ ((line >> 3) & 7) ^ ((line >> 6) & 7) ^ ((line >> 9) & 7) ^ ((line >> 12) & 7);
    if (tag == 1) return h;
    if ((tag >> 1) == 1) return ((tag & 1) << 2) | (h & 3);
    if ((tag >> 2) == 1) return ((tag & 3) << 1) | (h & 1);
    return tag & 7;
  endfunction

  function automatic string place_case(int tag);
    if (tag == 1) return "request placed, all slices";
    if ((tag >> 1) == 1) return "request placed, one of four";
    if ((tag >> 2) == 1) return "request placed, one of a pair";
    return "request placed, named slice";
  endfunction

  function automatic string min_key(creq_t r, tgt_t t);
    r.slot = '0;
    r.gen = '0;
    r.epoch = '0;
    return $sformatf("%0h_%0h", t, r);
  endfunction

  function automatic meta_t no_meta();
    meta_t m;
    m.kind = M_NONE;
    m.key = "";
    m.run = 0;
    m.counts = 1'b0;
    m.drop = 1'b0;
    m.reset_key = "";
    return m;
  endfunction

  // a request that goes to its home slice, or gets an error answer when taken in a reset
  function automatic meta_t min_meta(logic [127:0] d, tgt_t t);
    meta_t m;
    m = no_meta();
    m.kind = M_MIN;
    m.ing.req = ingress_model(d);
    m.ing.run = int'(d[102:101]);
    m.ing.d = d;
    m.tgt = t;
    m.reset_key = flit_key(error_answer(d));
    return m;
  endfunction

  function automatic meta_t answer_meta(logic [127:0] d, bit drop);
    meta_t m;
    m = no_meta();
    m.drop = drop;
    if (d[B_RET] == ^d[117:101]) begin
      m.kind = M_ANSWER;
      m.key = flit_key(error_answer(d));
      m.reset_key = m.key;
    end
    return m;
  endfunction

  function automatic int exp_min_count();
    int n;
    n = 0;
    foreach (exp_min[k]) n += exp_min[k].size();
    return n;
  endfunction

  // random contents
  function automatic int rnd(int lo, int hi);
    return int'($urandom_range(hi, lo));
  endfunction

  function automatic logic [63:0] rnd64();
    return {$urandom(), $urandom()};
  endfunction

  function automatic int other_cluster();
    int c;
    c = rnd(0, 15);
    if (c == OWN) c = (c + 1) % 16;
    return c;
  endfunction

  function automatic int good_op();
    int pick;
    pick = rnd(0, 4);
    return (pick == 0) ? int'(MOP_LOAD) : (pick == 1) ? int'(MOP_STORE) :
           (pick == 2) ? int'(MOP_LR) : (pick == 3) ? int'(MOP_SC) : int'(MOP_AMO);
  endfunction

  function automatic int good_offset();
    return rnd(0, int'(mem_size) - 1) & ~7;
  endfunction

  // a request packet toward this cluster, sealed
  function automatic logic [127:0] request_bits(int src, int id, int op, int tag, int offset);
    logic [127:0] d;
    d = head_bits(K_REQ, OWN, src, id, rnd(0, 3), rnd(0, 3), rnd(0, 3), rnd(0, 3));
    d[100:97] = 4'(op);
    d[96:93] = (op == int'(MOP_AMO)) ? 4'(rnd(0, 8)) : 4'(rnd(0, 15));
    d[92:91] = 2'(rnd(0, 3));
    d[90:86] = 5'(tag);
    d[85:65] = 21'(offset);
    d[64] = 1'(rnd(0, 1));
    d[63:0] = rnd64();
    return seal(d);
  endfunction

  function automatic creq_t ingress_model(logic [127:0] d);
    creq_t r;
    r.op = mop_e'(d[100:97]);
    r.amo = amo_e'(d[96:93]);
    r.size = size_e'(d[92:91]);
    r.space = SPACE_MEM;
    r.addr = 32'h8000_0000 | {6'b0, d[90:65]};
    r.wpoison = d[64];
    r.wdata = d[63:0];
    r.src.mesh = 1'b1;
    r.src.cluster = d[117:114];
    r.src.id = d[113:109];
    r.slot = d[108:107];
    r.gen = d[106:105];
    r.epoch = d[104:103];
    return r;
  endfunction

  // packets ejected to the interface, with what the specification makes of them on the head,
  // or on the tail when only a drop is expected
  task automatic eject(int vc, flit_t flits[$], meta_t m, bit at_tail = 1'b0);
    foreach (flits[i]) begin
      flits[i].vc = 2'(vc);
      ej_q[vc].push_back(flits[i]);
      if ((!at_tail && i == 0) || (at_tail && i == flits.size() - 1)) ej_meta[vc].push_back(m);
      else ej_meta[vc].push_back(no_meta());
    end
  endtask

  // a response or acknowledgment, delivered if it carries the current run when it is taken
  function automatic meta_t response_meta(logic [127:0] d);
    meta_t m;
    crsp_t r;
    m = no_meta();
    m.run = int'(d[102:101]);
    m.counts = (int'(d[117:114]) == OWN);
    if (int'(d[124:122]) == K_ACK) begin
      m.kind = M_ACK;
      m.key = $sformatf("%0h_%0h_%0d", d[113:109], d[106:105], d[98]);
    end else begin
      r.dst.mesh = 1'b0;
      r.dst.cluster = '0;
      r.dst.id = d[113:109];
      r.ack = d[100];
      r.slot = d[108:107];
      r.gen = d[106:105];
      r.epoch = d[104:103];
      r.data = d[97:34];
      r.poison = d[99];
      r.err = d[98];
      r.missed = d[33];
      m.kind = M_RSP;
      m.key = $sformatf("%0h", r);
    end
    return m;
  endfunction

  task automatic send_good_request(int vc);
    logic [127:0] d;
    int tag;
    int offset;
    tag = rnd(1, 15);
    offset = good_offset();
    d = request_bits(rnd(0, 15), rnd(0, 15) * 2 + vc, good_op(), tag, offset);
    eject(vc, '{one_flit(vc, d)},
          min_meta(d, tgt_t'(slice_subst[home_slice_model(tag, offset >> 6)])));
    count_case("request performed");
    count_case(place_case(tag));
  endtask

  // tags 8 to 15 place by tag alone, and the directed phases run with each slice serving
  // itself
  task automatic send_slice_request(int vc, int slice);
    logic [127:0] d;
    int tag;
    int offset;
    tag = 8 + slice;
    offset = good_offset();
    d = request_bits(rnd(0, 15), rnd(0, 15) * 2 + vc, good_op(), tag, offset);
    eject(vc, '{one_flit(vc, d)},
          min_meta(d, tgt_t'(slice_subst[home_slice_model(tag, offset >> 6)])));
  endtask

  task automatic send_refused_request(int vc);
    logic [127:0] d;
    int pick;
    int op;
    int tag;
    int offset;
    pick = rnd(0, 3);
    op = good_op();
    tag = rnd(1, 15);
    offset = good_offset();
    case (pick)
      0: begin tag = 0; count_case("refused, private tag"); end
      1: begin tag = rnd(16, 31); count_case("refused, reserved tag"); end
      2: begin offset = rnd(int'(mem_size), (1 << 21) - 1); count_case("refused, offset"); end
      default: begin op = rnd(5, 15); count_case("refused, operation"); end
    endcase
    d = request_bits(rnd(0, 15), rnd(0, 15) * 2 + vc, op, tag, offset);
    eject(vc, '{one_flit(vc, d)}, answer_meta(d, 1'b0));
  endtask

  // fault 0 hdr_par, 1 ret_par, 2 dst, 3 undeliv, 4 kind
  function automatic logic [127:0] apply_fault(logic [127:0] d, int fault);
    case (fault)
      0: d[B_HDR] = !d[B_HDR];
      1: d[B_RET] = !d[B_RET];
      2: begin d[121:118] = 4'(other_cluster()); d = seal(d); end
      3: d[B_UNDELIV] = 1'b1;
      default: begin d[124:122] = 3'(rnd(4, 7)); d = seal(d); end
    endcase
    return d;
  endfunction

  function automatic string fault_name(int fault);
    case (fault)
      0: return "hdr_par";
      1: return "ret_par";
      2: return "dst";
      3: return "undeliv";
      default: return "kind";
    endcase
  endfunction

  task automatic send_faulty_request(int vc, int fault);
    logic [127:0] d;
    d = apply_fault(request_bits(rnd(0, 15), rnd(0, 15) * 2 + vc, good_op(), rnd(1, 15),
                                 good_offset()), fault);
    eject(vc, '{one_flit(vc, d)}, answer_meta(d, 1'b1));
    count_case({"request dropped, ", fault_name(fault)});
  endtask

  function automatic void line_packet(ref flit_t flits[$], input int src);
    logic [127:0] d;
    flit_t f;
    d = head_bits(K_LINE, OWN, src, rnd(0, 31), rnd(0, 3), rnd(0, 3), rnd(0, 3), rnd(0, 3));
    d[100:86] = 15'(rnd(0, 32767));
    flits.push_back(one_flit(0, seal(d)));
    flits[0].tail = 1'b0;
    for (int i = 0; i < LINE_DATA_FLITS; i++) begin
      f.head = 1'b0;
      f.tail = (i == LINE_DATA_FLITS - 1);
      f.vc = '0;
      f.poison = 2'(rnd(0, 2));
      f.data = {f.poison[1] ? 64'd0 : rnd64(), f.poison[0] ? 64'd0 : rnd64()};
      flits.push_back(f);
    end
  endfunction

  function automatic meta_t line_meta(flit_t flits[$]);
    meta_t m;
    m = no_meta();
    m.kind = M_LINE;
    foreach (flits[i]) m.flits[i] = flits[i];
    m.reset_key = flit_key(error_answer(flits[0].data));
    return m;
  endfunction

  task automatic send_good_line();
    flit_t flits[$];
    line_packet(flits, rnd(0, 15));
    eject(0, flits, line_meta(flits));
    count_case("line write delivered");
  endtask

  // fault 0..4 as for requests, 5 error tail, 6 one data flit too many
  task automatic send_faulty_line(int fault);
    flit_t flits[$];
    flit_t f;
    line_packet(flits, rnd(0, 15));
    if (fault < 5) begin
      flits[0].data = apply_fault(flits[0].data, fault);
      count_case({"line write dropped, ", fault_name(fault)});
    end else if (fault == 5) begin
      int cut;
      cut = rnd(0, LINE_DATA_FLITS - 1);
      while (flits.size() > cut + 1) void'(flits.pop_back());
      f.head = 1'b0;
      f.tail = 1'b1;
      f.vc = '0;
      f.poison = ERR_TAIL_POISON;
      f.data = ERR_TAIL_DATA;
      flits.push_back(f);
      count_case("line write dropped, error tail");
    end else begin
      f = flits[LINE_DATA_FLITS];
      flits[LINE_DATA_FLITS].tail = 1'b0;
      flits.push_back(f);
      count_case("line write dropped, length");
    end
    eject(0, flits, answer_meta(flits[0].data, 1'b1), 1'b1);
  endtask

  function automatic logic [127:0] response_bits(int kind, int id, int run);
    logic [127:0] d;
    d = head_bits(kind, OWN, OWN, id, rnd(0, 3), rnd(0, 3), rnd(0, 3), run);
    d[100] = 1'(rnd(0, 1));
    d[99] = 1'(rnd(0, 1));
    d[98] = 1'(rnd(0, 1));
    d[97:34] = rnd64();
    d[33] = 1'(rnd(0, 1));
    return seal(d);
  endfunction

  task automatic send_good_response(int vc);
    logic [127:0] d;
    d = response_bits(K_RSP, rnd(0, 15) * 2 + vc - 2, m_run);
    eject(vc, '{one_flit(vc, d)}, response_meta(d));
    count_case("response delivered");
    count_case(d[33] ? "response delivered, missed" : "response delivered, not missed");
  endtask

  task automatic send_good_ack();
    logic [127:0] d;
    d = response_bits(K_ACK, rnd(0, 31), m_run);
    eject(2, '{one_flit(2, d)}, response_meta(d));
    count_case("line ack delivered");
  endtask

  task automatic send_faulty_response(int vc, int fault);
    logic [127:0] d;
    meta_t m;
    d = apply_fault(response_bits(rnd(0, 1) ? K_RSP : K_ACK, rnd(0, 31), m_run), fault);
    m = no_meta();
    m.drop = 1'b1;
    eject(vc, '{one_flit(vc, d)}, m);
    count_case({"response dropped, ", fault_name(fault)});
  endtask

  // an answer to a request of another run, dropped and counted
  task automatic send_stale_response(int vc, int kind);
    logic [127:0] d;
    d = response_bits(kind, (kind == K_ACK) ? rnd(0, 31) : rnd(0, 15) * 2 + vc - 2,
                      int'(2'(m_run + rnd(1, 3))));
    eject(vc, '{one_flit(vc, d)}, response_meta(d));
    count_case((kind == K_ACK) ? "line ack dropped, run" : "response dropped, run");
  endtask

  // body flits without a head, dropped up to their tail and counted once
  task automatic send_stray(int vc);
    flit_t flits[$];
    flit_t f;
    meta_t m;
    int count;
    count = rnd(1, 3);
    for (int i = 0; i < count; i++) begin
      f.head = 1'b0;
      f.tail = (i == count - 1);
      f.vc = 2'(vc);
      f.poison = '0;
      f.data = {rnd64(), rnd64()};
      flits.push_back(f);
    end
    m = no_meta();
    m.drop = 1'b1;
    eject(vc, flits, m, 1'b1);
    count_case(vc < 2 ? "request network, stray flits" : "response network, stray flits");
  endtask

  // a good response head followed by a body flit
  task automatic send_long_response(int vc);
    flit_t head;
    flit_t body;
    meta_t m;
    head = one_flit(vc, response_bits(K_RSP, rnd(0, 15) * 2 + vc - 2, m_run));
    head.tail = 1'b0;
    body = one_flit(vc, {rnd64(), rnd64()});
    body.head = 1'b0;
    m = no_meta();
    m.drop = 1'b1;
    eject(vc, '{head, body}, m, 1'b1);
    count_case("response dropped, length");
  endtask

  // this cluster's requests to others; the packet is expected when the request is taken
  task automatic send_egress(int vc, int op = -1);
    creq_t r;
    int dst;
    int tag;
    int id;
    dst = other_cluster();
    id = rnd(0, 15) * 2 + ((vc < 0) ? rnd(0, 1) : vc);
    tag = rnd(1, 15);
    r.op = mop_e'((op < 0) ? good_op() : op);
    r.amo = amo_e'(rnd(0, 8));
    r.size = size_e'(rnd(0, 3));
    r.space = SPACE_REMOTE;
    r.addr = 32'hC000_0000 | (32'(dst) << 26) | (32'(tag) << 21) | 32'(rnd(0, (1 << 21) - 1));
    r.wdata = rnd64();
    r.wpoison = 1'(rnd(0, 1));
    r.src.mesh = 1'b0;
    r.src.cluster = '0;
    r.src.id = 5'(id);
    r.slot = 2'(rnd(0, 3));
    r.gen = 2'(rnd(0, 3));
    r.epoch = 2'(rnd(0, 3));
    meg_q.push_back(r);
    count_case("egress request");
  endtask

  function automatic flit_t egress_flit(creq_t r, int run);
    logic [127:0] d;
    d = head_bits(K_REQ, int'(r.addr[29:26]), OWN, int'(r.src.id), int'(r.slot), int'(r.gen),
                  int'(r.epoch), run);
    d[100:97] = r.op;
    d[96:93] = r.amo;
    d[92:91] = r.size;
    d[90:65] = r.addr[25:0];
    d[64] = r.wpoison;
    d[63:0] = r.wdata;
    return one_flit(int'(r.src.id[0]), seal(d));
  endfunction

  // the error response to a request refused for want of a run
  function automatic string refusal_key(creq_t q);
    crsp_t r;
    bit store;
    store = (q.op == MOP_STORE) || (q.op == MOP_CBO_CLEAN) || (q.op == MOP_CBO_FLUSH) ||
            (q.op == MOP_CBO_INVAL);
    r.dst.mesh = 1'b0;
    r.dst.cluster = '0;
    r.dst.id = q.src.id;
    r.ack = store;
    r.slot = q.slot;
    r.gen = q.gen;
    r.epoch = q.epoch;
    r.data = '0;
    r.poison = !store;
    r.err = 1'b1;
    r.missed = 1'b0;
    return $sformatf("%0h", r);
  endfunction

  // The engine leaves src, run and both parities to the interface. The packet is expected as
  // its flits are taken.
  task automatic send_engine_line(int flits_sent = LINE_DATA_FLITS + 1);
    flit_t flits[$];
    line_packet(flits, OWN);
    flits[0].data[117:114] = 4'(rnd(0, 15));
    flits[0].data[102:101] = 2'(rnd(0, 3));
    flits[0].data[B_HDR] = 1'(rnd(0, 1));
    flits[0].data[B_RET] = 1'(rnd(0, 1));
    for (int i = 0; i < flits_sent; i++) begin
      flits[i].vc = 2'(rnd(0, 3));
      be_tx_q.push_back(flits[i]);
    end
    count_case("engine line write");
  endtask

  // an answer to one of this cluster's injected requests
  task automatic send_answer(logic [127:0] req, bit counted = 1'b1);
    logic [127:0] d;
    int vc;
    d = head_bits(K_RSP, OWN, counted ? OWN : (OWN + 1) % 16, int'(req[113:109]),
                  int'(req[108:107]), int'(req[106:105]), int'(req[104:103]), int'(req[102:101]));
    d[100] = (req[100:97] == 4'(MOP_STORE));
    d[99] = 1'b0;
    d[98] = 1'b0;
    d[97:34] = rnd64();
    d = seal(d);
    vc = 2 + int'(req[109]);
    eject(vc, '{one_flit(vc, d)}, response_meta(d));
  endtask

  task automatic send_random();
    int pick;
    pick = rnd(0, 99);
    if (pick < 20) send_good_request(rnd(0, 1));
    else if (pick < 26) send_refused_request(rnd(0, 1));
    else if (pick < 36) send_faulty_request(rnd(0, 1), rnd(0, 4));
    else if (pick < 42) send_good_line();
    else if (pick < 46) send_faulty_line(rnd(0, 6));
    else if (pick < 60) send_good_response(rnd(2, 3));
    else if (pick < 66) send_good_ack();
    else if (pick < 69) send_faulty_response(rnd(2, 3), rnd(0, 4));
    else if (pick < 70) send_stale_response(rnd(2, 3), rnd(0, 1) ? K_RSP : K_ACK);
    else if (pick < 71) send_stray(rnd(0, 3));
    else if (pick < 72) send_long_response(rnd(2, 3));
    else if (pick < 92) send_egress(-1);
    else send_engine_line();
  endtask

  // router local port: ejection with credits
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      ej_valid <= 1'b0;
      for (int v = 0; v < NUM_VCS; v++) ej_credits[v] = MESH_VC_DEPTH;
    end else begin
      int start;
      bit sent;
      for (int v = 0; v < NUM_VCS; v++) begin
        if (ej_credit[v]) begin
          ej_credits[v]++;
          if (ej_credits[v] > MESH_VC_DEPTH) fail($sformatf("credit overflow on ejection VC %0d", v));
        end
      end
      ej_valid <= 1'b0;
      sent = 1'b0;
      start = rnd(0, NUM_VCS - 1);
      if (rnd(0, 99) < ej_rate) begin
        for (int i = 0; i < NUM_VCS; i++) begin
          int v;
          v = (start + i) % NUM_VCS;
          if (!sent && ej_q[v].size() > 0 && ej_credits[v] > 0) begin
            ej_valid <= 1'b1;
            ej_buf[v].push_back(ej_q[v][0]);
            ej_buf_meta[v].push_back(ej_meta[v].pop_front());
            ej_flit <= ej_q[v].pop_front();
            t_ej = cycle + 1;
            ej_credits[v]--;
            sent = 1'b1;
          end
        end
      end
    end
  end

  // router local port: injection buffers that drain at random and return credits
  always @(posedge clk) begin
    if (!rst_n) begin
      inj_credit <= '0;
      for (int v = 0; v < NUM_VCS; v++) begin
        inj_fill[v] = 0;
        inj_open[v] = 1'b0;
      end
      inj_line_open = 1'b0;
    end else begin
      logic [NUM_VCS-1:0] credit;
      credit = '0;
      for (int v = 0; v < NUM_VCS; v++) begin
        if (inj_fill[v] > 0 && !hold_inject && !hold_inject_vc[v] && rnd(0, 99) < drain_rate) begin
          inj_fill[v]--;
          credit[v] = 1'b1;
        end
      end
      inj_credit <= credit;
      if (inj_valid) check_injected(inj_flit);
    end
  end

  task automatic check_injected(flit_t f);
    int v;
    int kind;
    v = int'(f.vc);
    inj_count[v]++;
    if (inj_fill[v] >= MESH_VC_DEPTH) fail($sformatf("flit injected on VC %0d without a credit", v));
    inj_fill[v]++;
    if (inj_open[v] == f.head) fail($sformatf("packets interleave on VC %0d", v));
    inj_open[v] = !f.tail;
    kind = int'(f.data[124:122]);
    if ((v == 0 && inj_line_open) || (f.head && kind == K_LINE)) begin
      inj_line_open = !f.tail;
      if (exp_line.size() == 0) fail($sformatf("unexpected line flit %s", flit_key(f)));
      else begin
        flit_t e;
        e = exp_line.pop_front();
        if (f !== e) fail($sformatf("line flit %s, expected %s", flit_key(f), flit_key(e)));
      end
    end else if (kind == K_REQ) begin
      if (v > 1 || exp_req[v%2].size() == 0) fail($sformatf("unexpected request %s", flit_key(f)));
      else begin
        flit_t e;
        e = exp_req[v].pop_front();
        lat_egress = cycle - t_meg;
        if (f !== e) fail($sformatf("request %s, expected %s", flit_key(f), flit_key(e)));
        sent_reqs.push_back(f.data);
      end
    end else if (bag_take(exp_slice, flit_key(f))) begin
      slice_injected++;
      lat_slice = cycle - t_min_rsp;
    end else if (!bag_take(exp_answer, flit_key(f)) && !bag_take(exp_ack, flit_key(f))) begin
      fail($sformatf("unexpected response packet %s", flit_key(f)));
    end
  endtask

  // the outcome of a packet that the interface has taken
  task automatic take_meta(int vc, meta_t m, bit in_reset);
    if (in_reset) begin
      if (m.reset_key != "") bag_add(exp_answer, m.reset_key);
      if (m.kind != M_NONE) count_case(vc < 2 ? "packet taken in reset, answered" :
                                                "answer taken in reset, not delivered");
      return;
    end
    if (m.drop) exp_drops++;
    case (m.kind)
      M_MIN: exp_min[min_key(m.ing.req, m.tgt)].push_back(m.ing);
      M_ANSWER: bag_add(exp_answer, m.key);
      M_LINE: foreach (m.flits[i]) exp_be_rx.push_back(m.flits[i]);
      M_RSP, M_ACK: begin
        if (m_valid && m.run == m_run && !(m.counts && m_owed[m.run] == 0)) begin
          if (m.kind == M_RSP) bag_add(exp_meg_rsp, m.key);
          else bag_add(exp_be_ack, m.key);
        end else begin
          exp_drops++;
          if (!m_valid) count_case("answer without a run dropped");
          else if (m.run != m_run) count_case("answer of another run dropped");
          else count_case("answer at a zero count dropped");
        end
      end
      default: ;
    endcase
  endtask

  // one cycle of the run accounting
  task automatic model_step(bit frst, bit crst, int sent, int answered);
    bit found;
    if (!frst) begin
      foreach (m_owed[r]) m_owed[r] = 0;
      m_run = 0;
      m_valid = 1'b1;
      m_in_reset = 1'b1;
      return;
    end
    // the answers of a cycle are counted first, and a count never goes below zero
    if (answered >= 0 && m_owed[answered] > 0) m_owed[answered]--;
    if (sent >= 0) m_owed[sent]++;
    if ((!crst && !m_in_reset) || !m_valid) begin
      found = 1'b0;
      for (int i = 0; i < 4; i++) begin
        if (!found && m_owed[(m_run + i) % 4] == 0) begin
          found = 1'b1;
          m_run = (m_run + i) % 4;
        end
      end
      m_valid = found;
    end
    m_in_reset = !crst;
  endtask

  // Taken packets, the run and the ports that depend on it, in the middle of each cycle: the
  // credits of this cycle show what was taken in the last one.
  always @(negedge clk) begin
    int answered;
    int kind;
    answered = -1;
    for (int v = 0; v < NUM_VCS; v++) begin
      if (ej_credit[v] === 1'b1) begin
        if (ej_buf[v].size() == 0) fail($sformatf("credit on VC %0d without a flit", v));
        else begin
          flit_t f;
          meta_t m;
          f = ej_buf[v].pop_front();
          m = ej_buf_meta[v].pop_front();
          take_meta(v, m, !p_crst);
          if (v >= 2 && f.head && f.data[B_RET] == ^f.data[117:101] &&
              int'(f.data[117:114]) == OWN)
            answered = int'(f.data[102:101]);
        end
      end
    end
    if (!rst_n) begin
      for (int v = 0; v < NUM_VCS; v++) begin
        ej_buf[v].delete();
        ej_buf_meta[v].delete();
      end
      model_live = 1'b1;
    end
    model_step(p_rst, p_crst, p_sent, answered);

    if (model_live && rst_n && p_rst) begin
      if (run_valid !== m_valid || run !== 2'(m_run))
        fail($sformatf("run %0d valid %0d, expected %0d valid %0d", run, run_valid, m_run, m_valid));
    end

    // requests not sent when the reset began are discarded
    if (!p_crst && (exp_req[0].size() + exp_req[1].size()) != 0) begin
      count_case("egress queue discarded in reset");
      exp_req[0].delete();
      exp_req[1].delete();
    end
    if (!crst_n) begin
      if (line_open && rst_n) begin
        flit_t t;
        t.head = 1'b0;
        t.tail = 1'b1;
        t.vc = '0;
        t.poison = ERR_TAIL_POISON;
        t.data = ERR_TAIL_DATA;
        exp_line.push_back(t);
        count_case("engine line write cut by reset");
      end
      line_open = 1'b0;
      line_sink = 1'b0;
    end

    kind = int'(inj_flit.data[124:122]);
    p_sent = -1;
    if (rst_n && inj_valid && inj_flit.head && (kind == K_REQ || kind == K_LINE)) begin
      p_sent = int'(inj_flit.data[102:101]);
      if (!m_valid) fail("request or line write injected without a run");
    end
    p_rst = rst_n;
    p_crst = crst_n;

    // the switch's requests and the engine's flits, sent with the run or refused without one
    if (rst_n && meg_req_valid && meg_req_ready) begin
      if (m_valid) exp_req[meg_req.src.id[0]].push_back(egress_flit(meg_req, m_run));
      else begin
        bag_add(exp_meg_rsp, refusal_key(meg_req));
        count_case("request refused without a run");
      end
    end
    if (rst_n && be_tx_valid && be_tx_ready) begin
      flit_t f;
      f = be_tx_flit;
      if (line_sink || (!line_open && !m_valid)) begin
        if (f.head) sink_head = f.data;
        line_sink = !f.tail;
        if (f.tail) begin
          bag_add(exp_be_ack, $sformatf("%0h_%0h_%0d", sink_head[113:109], sink_head[106:105], 1));
          count_case("line write refused without a run");
        end
      end else begin
        f.vc = '0;
        if (f.head) begin
          f.data[117:114] = 4'(OWN);
          f.data[102:101] = 2'(m_run);
          f.data[B_UNDELIV] = 1'b0;
          f.data = seal(f.data);
        end
        exp_line.push_back(f);
        line_open = !f.tail;
      end
    end
  end

  // cache switch: egress requests in, responses out
  always @(posedge clk) begin
    if (!rst_n || !crst_n) begin
      // the threads are reset with the cluster, and the responses not yet taken are lost
      if (rst_n && exp_meg_rsp.num() != 0) begin
        count_case("responses lost in reset");
        exp_meg_rsp.delete();
      end
      meg_req_valid <= 1'b0;
      meg_rsp_ready <= 1'b0;
      meg_q.delete();
    end else begin
      if (meg_req_valid && meg_req_ready) begin
        void'(meg_q.pop_front());
        t_meg = cycle;
      end
      meg_req_valid <= meg_q.size() > 0;
      if (meg_q.size() > 0) meg_req <= meg_q[0];
      if (meg_rsp_valid && meg_rsp_ready) begin
        if (!bag_take(exp_meg_rsp, $sformatf("%0h", meg_rsp)))
          fail($sformatf("unexpected thread response %0h", meg_rsp));
        lat_response = cycle - t_ej;
      end
      meg_rsp_ready <= rnd(0, 99) < meg_rsp_rate;
    end
  end

  // cache switch and home slice: ingress requests, answered later in any order
  always @(posedge clk) begin
    if (!rst_n) begin
      min_ready_rand <= 1'b0;
      min_rsp_valid <= 1'b0;
    end else if (!crst_n) begin
      // The slices are reset with the cluster. Every request the interface passed on and got
      // no answer for, taken by a slice or not, gets an error answer instead.
      if (min_rsp_valid) begin
        void'(bag_take(exp_slice, last_slice_key));
        bag_add(exp_answer, last_slice_err);
        slice_accepted--;
        count_case("slice answer in reset refused, error answer");
      end
      if (slice_pend.size() != 0 || exp_min.num() != 0) count_case("table entries answered by reset");
      foreach (slice_pend[k]) bag_add(exp_answer, flit_key(error_answer(slice_pend[k].d)));
      slice_accepted -= slice_pend.size();
      slice_pend.delete();
      foreach (exp_min[key]) begin
        foreach (exp_min[key][i]) bag_add(exp_answer, flit_key(error_answer(exp_min[key][i].d)));
      end
      exp_min.delete();
      for (int t = 0; t < MAX_SLICES; t++) at_slice[t] = 0;
      min_ready_rand <= 1'b0;
      min_rsp_valid <= 1'b0;
    end else begin
      if (min_req_valid && min_req_ready) begin
        pend_t p;
        string key;
        key = min_key(min_req, min_req_tgt);
        if (!exp_min.exists(key)) begin
          fail($sformatf("unexpected ingress request %s", key));
          p.orig = min_req;
          p.run = 0;
          p.d = '0;
        end else begin
          ingress_t e;
          e = exp_min[key].pop_front();
          p.orig = e.req;
          p.run = e.run;
          p.d = e.d;
          if (exp_min[key].size() == 0) exp_min.delete(key);
        end
        lat_ingress = cycle - t_ej;
        p.tgt = int'(min_req_tgt);
        at_slice[p.tgt]++;
        if (at_slice[p.tgt] > slice_peak[p.tgt]) slice_peak[p.tgt] = at_slice[p.tgt];
        min_taken.push_back(int'(min_req_tgt));
        p.rsp.dst = min_req.src;
        p.rsp.ack = (min_req.op == MOP_STORE);
        p.rsp.slot = min_req.slot;
        p.rsp.gen = min_req.gen;
        p.rsp.epoch = min_req.epoch;
        p.rsp.data = rnd64() | 64'h1;
        p.rsp.poison = 1'(rnd(0, 1));
        p.rsp.err = 1'(rnd(0, 1));
        p.rsp.missed = 1'(rnd(0, 1));
        p.due = cycle + rnd(1, 30);
        slice_pend.push_back(p);
        slice_accepted++;
      end
      min_ready_rand <= rnd(0, 99) < min_req_rate;

      if (min_rsp_valid && !min_rsp_ready) fail("slice response refused");
      min_rsp_valid <= 1'b0;
      if ((!slice_hold || slice_one) && slice_pend.size() > 0) begin
        int k;
        k = slice_one ? 0 : rnd(0, slice_pend.size() - 1);
        if ((slice_pend[k].due <= cycle && !busy_rsp[slice_pend[k].tgt]) || slice_one) begin
          logic [127:0] d;
          crsp_t r;
          creq_t o;
          int o_run;
          r = slice_pend[k].rsp;
          o = slice_pend[k].orig;
          o_run = slice_pend[k].run;
          last_slice_err = flit_key(error_answer(slice_pend[k].d));
          slice_one = 1'b0;
          at_slice[slice_pend[k].tgt]--;
          slice_pend.delete(k);
          min_rsp_valid <= 1'b1;
          min_rsp <= r;
          t_min_rsp = cycle + 1;
          d = head_bits(K_RSP, int'(r.dst.cluster), int'(r.dst.cluster), int'(r.dst.id),
                        int'(o.slot), int'(o.gen), int'(o.epoch), o_run);
          d[100] = r.ack;
          d[99] = r.poison;
          d[98] = r.err;
          d[97:34] = r.data;
          d[33] = r.missed;
          last_slice_key = flit_key(one_flit(2 + int'(r.dst.id[0]), seal(d)));
          bag_add(exp_slice, last_slice_key);
          count_case(r.missed ? "slice answer sent, missed" : "slice answer sent, not missed");
        end
      end
      if (slice_accepted - slice_injected > table_peak) table_peak = slice_accepted - slice_injected;
      if (slice_accepted - slice_injected > TABLE)
        fail($sformatf("%0d requests at the slices", slice_accepted - slice_injected));
    end
  end

  // each slice target of the switch is ready on its own
  always_comb begin
    min_req_ready = min_ready_rand && !(int'(min_req_tgt) < MAX_SLICES && busy_req[min_req_tgt]);
  end

  // block engine
  always @(posedge clk) begin
    if (!rst_n) begin
      be_tx_valid <= 1'b0;
      be_rx_ready <= 1'b0;
      be_rx_done_valid <= 1'b0;
    end else if (!crst_n) begin
      // The engine is reset with the cluster. Every line write it was given and had not
      // finished, and every one still held for it, gets an error acknowledgment.
      if (be_rx_done_valid) begin
        void'(bag_take(exp_ack, last_done_key));
        bag_add(exp_ack, last_done_err);
        count_case("engine done in reset refused, error acknowledgment");
      end
      if (done_q.size() != 0) count_case("line writes in the engine answered by reset");
      foreach (done_q[k]) bag_add(exp_ack, flit_key(error_answer(done_q[k].head)));
      done_q.delete();
      foreach (exp_be_rx[k]) begin
        if (exp_be_rx[k].head) begin
          bag_add(exp_ack, flit_key(error_answer(exp_be_rx[k].data)));
          count_case("line writes held for the engine answered by reset");
        end
      end
      exp_be_rx.delete();
      exp_be_ack.delete();
      be_tx_q.delete();
      be_tx_valid <= 1'b0;
      be_rx_ready <= 1'b0;
      be_rx_done_valid <= 1'b0;
    end else begin
      bit taken;
      taken = be_tx_valid && be_tx_ready;
      if (taken) void'(be_tx_q.pop_front());
      if (be_tx_valid && !taken) begin
        be_tx_valid <= 1'b1;
      end else begin
        be_tx_valid <= (be_tx_q.size() > 0) && (rnd(0, 99) < be_tx_rate);
        if (be_tx_q.size() > 0) be_tx_flit <= be_tx_q[0];
      end

      if (be_rx_valid && be_rx_ready) begin
        be_rx_flits++;
        be_rx_last = cycle;
        if (exp_be_rx.size() == 0) fail($sformatf("unexpected line flit to the engine %s", flit_key(be_rx_flit)));
        else begin
          flit_t e;
          e = exp_be_rx.pop_front();
          if (be_rx_flit !== e) fail($sformatf("engine got %s, expected %s", flit_key(be_rx_flit), flit_key(e)));
        end
        if (be_rx_flit.head) begin
          done_t dn;
          dn.head = be_rx_flit.data;
          dn.err = 1'(rnd(0, 3) == 0);
          dn.due = cycle + rnd(done_min, done_max);
          done_q.push_back(dn);
        end
      end
      be_rx_ready <= rnd(0, 99) < be_rx_rate;

      be_rx_done_valid <= 1'b0;
      if (done_q.size() > 0 && done_q[0].due <= cycle) begin
        logic [127:0] d;
        done_t dn;
        dn = done_q.pop_front();
        be_rx_done_valid <= 1'b1;
        be_rx_done_err <= dn.err;
        d = head_bits(K_ACK, int'(dn.head[117:114]), int'(dn.head[117:114]),
                      int'(dn.head[113:109]), int'(dn.head[108:107]), int'(dn.head[106:105]),
                      int'(dn.head[104:103]), int'(dn.head[102:101]));
        d[100] = 1'b1;
        d[98] = dn.err;
        last_done_key = flit_key(one_flit(2, seal(d)));
        last_done_err = flit_key(error_answer(dn.head));
        bag_add(exp_ack, last_done_key);
      end

      if (be_ack_valid) begin
        if (!bag_take(exp_be_ack, $sformatf("%0h_%0h_%0d", be_ack_id, be_ack_gen, be_ack_err)))
          fail($sformatf("unexpected line ack %0h gen %0h err %0d", be_ack_id, be_ack_gen,
                         be_ack_err));
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && err_drop) seen_drops++;
  end

  // Nothing is offered to or taken from the cluster while it is in reset. The router port
  // is idle from the second cycle of a reset of both.
  logic rst_q = 1'b0;

  always @(posedge clk) begin
    rst_q <= rst_n;
    if (!crst_n && model_live) begin
      if (meg_req_ready || be_tx_ready || min_rsp_ready || min_req_valid || meg_rsp_valid ||
          be_rx_valid || be_ack_valid)
        fail("cluster port active in reset");
    end
    if (!rst_n && !rst_q) begin
      if (ej_credit != '0 || inj_valid) fail("router port active in reset");
    end
  end

  initial begin
    repeat (MAX_CYCLES) @(posedge clk);
    fail("watchdog");
    $display("mesh_if: FAIL (watchdog)");
    $finish;
  end

  function automatic bit idle();
    int queued;
    queued = 0;
    for (int v = 0; v < NUM_VCS; v++) queued += ej_q[v].size() + ej_buf[v].size();
    return queued == 0 && meg_q.size() == 0 && be_tx_q.size() == 0 && exp_req[0].size() == 0 &&
           exp_req[1].size() == 0 && exp_line.size() == 0 && exp_be_rx.size() == 0 &&
           exp_min.num() == 0 &&
           exp_slice.num() == 0 && exp_answer.num() == 0 && exp_ack.num() == 0 &&
           exp_meg_rsp.num() == 0 && exp_be_ack.num() == 0 && slice_pend.size() == 0 &&
           done_q.size() == 0;
  endfunction

  task automatic drain(string phase);
    int waited;
    waited = 0;
    while (!idle() && waited < DRAIN_CYCLES) begin
      @(posedge clk);
      waited++;
    end
    repeat (20) @(posedge clk);
    if (!idle()) begin
      fail($sformatf("%s: outcomes missing after %0d cycles", phase, DRAIN_CYCLES));
      $display("  queued %0d %0d %0d %0d, meg %0d, engine %0d", ej_q[0].size(), ej_q[1].size(),
               ej_q[2].size(), ej_q[3].size(), meg_q.size(), be_tx_q.size());
      $display("  expected: req %0d line %0d be_rx %0d min %0d slice %0d answer %0d ack %0d meg_rsp %0d be_ack %0d",
               exp_req[0].size() + exp_req[1].size(), exp_line.size(), exp_be_rx.size(), exp_min_count(),
               exp_slice.num(), exp_answer.num(), exp_ack.num(), exp_meg_rsp.num(),
               exp_be_ack.num());
    end
    if (seen_drops != exp_drops) fail($sformatf("%s: %0d drops counted, %0d expected", phase, seen_drops, exp_drops));
    $display("%s: done at cycle %0d", phase, cycle);
  endtask

  // flits not yet taken on the VCs from first_vc up
  function automatic int arriving(int first_vc);
    int n;
    n = 0;
    for (int v = first_vc; v < NUM_VCS; v++) n += ej_q[v].size() + ej_buf[v].size();
    return n;
  endfunction

  task automatic forget();
    for (int v = 0; v < NUM_VCS; v++) begin
      ej_q[v].delete();
      ej_meta[v].delete();
    end
    sent_reqs.delete();
    meg_q.delete();
    be_tx_q.delete();
    exp_req[0].delete();
    exp_req[1].delete();
    exp_line.delete();
    exp_be_rx.delete();
    exp_min.delete();
    exp_slice.delete();
    exp_answer.delete();
    exp_ack.delete();
    exp_meg_rsp.delete();
    exp_be_ack.delete();
    slice_pend.delete();
    done_q.delete();
    exp_drops = 0;
    seen_drops = 0;
    slice_accepted = 0;
    slice_injected = 0;
    for (int t = 0; t < MAX_SLICES; t++) at_slice[t] = 0;
  endtask

  // with no credit returned, exactly MESH_VC_DEPTH flits leave per VC
  task automatic check_full_credits();
    int start_count[NUM_VCS];
    hold_inject = 1'b1;
    repeat (2) @(posedge clk);
    for (int v = 0; v < NUM_VCS; v++) start_count[v] = inj_count[v];
    for (int i = 0; i < 2 * (MESH_VC_DEPTH + 2); i++) send_egress(i % 2);
    repeat (60) @(posedge clk);
    for (int v = 0; v < 2; v++) begin
      if (inj_count[v] - start_count[v] != MESH_VC_DEPTH)
        fail($sformatf("%0d flits on VC %0d from full credits", inj_count[v] - start_count[v], v));
    end
    hold_inject = 1'b0;
    drain("full credits");
  endtask

  task automatic random_traffic(string phase, int packets);
    for (int i = 0; i < packets; i++) begin
      send_random();
      repeat (rnd(0, 3)) @(posedge clk);
    end
    drain(phase);
  endtask

  // The table fills while the slices hold their answers, and responses still arrive.
  task automatic check_full_table();
    int base;
    base = slice_accepted;
    table_peak = 0;
    slice_hold = 1'b1;
    for (int i = 0; i < TABLE + 6; i++) send_slice_request(i % 2, i % NUM_SLICES);
    for (int i = 0; i < 6; i++) send_good_response(2 + i % 2);
    send_good_ack();
    send_good_ack();
    repeat (400) @(posedge clk);
    if (exp_meg_rsp.num() != 0 || exp_be_ack.num() != 0) fail("responses wait behind a full table");
    if (table_peak != TABLE) fail($sformatf("table peak %0d", table_peak));
    if (slice_accepted - base != TABLE) fail($sformatf("%0d requests reached the slices", slice_accepted - base));
    count_case("table full");
    slice_hold = 1'b0;
    drain("full table");
  endtask

  task automatic wait_cycles_until_empty_router();
    while (inj_fill[0] != 0 || inj_fill[1] != 0) @(posedge clk);
  endtask

  // VC 0 gets no credit back: MESH_VC_DEPTH requests leave, EGRESS_DEPTH wait inside,
  // and a VC 1 request still leaves. One more VC 0 request then holds the port.
  task automatic check_vc_pass();
    int base[2];
    int offered;
    int waited;
    wait_cycles_until_empty_router();
    hold_inject_vc[0] = 1'b1;
    base[0] = inj_count[0];
    base[1] = inj_count[1];
    for (int i = 0; i < MESH_VC_DEPTH + EGRESS_DEPTH; i++) send_egress(0);
    repeat (40) @(posedge clk);
    if (inj_count[0] - base[0] != MESH_VC_DEPTH)
      fail($sformatf("%0d VC 0 requests left without credits returned", inj_count[0] - base[0]));
    if (meg_q.size() != 0) fail("VC 0 requests refused before the VC 0 queue was full");

    send_egress(1);
    offered = cycle;
    waited = 0;
    while (inj_count[1] == base[1] && waited < 40) begin
      @(posedge clk);
      waited++;
    end
    if (inj_count[1] - base[1] != 1 || inj_count[0] - base[0] != MESH_VC_DEPTH)
      fail("VC 1 request held behind VC 0 requests that wait for a credit");
    else count_case("VC 1 passes a stalled VC 0");
    $display("vc pass: VC 1 request injected %0d cycles after it was offered, %0d VC 0 requests waiting",
             cycle - offered, EGRESS_DEPTH);

    send_egress(0);
    send_egress(1);
    repeat (40) @(posedge clk);
    if (inj_count[1] - base[1] != 1) fail("a request passed a full VC 0 queue at the egress port");
    else count_case("full VC 0 queue holds the port");

    hold_inject_vc[0] = 1'b0;
    drain("vc pass");
  endtask

  // a request for a free slice overtakes one for a busy slice that arrived before it on
  // the same VC, with the busy slice below and above the free one
  task automatic check_slice_pass();
    for (int order = 0; order < 2; order++) begin
      int busy;
      int free;
      int waited;
      busy = (order == 0) ? 0 : NUM_SLICES - 1;
      free = NUM_SLICES - 1 - busy;
      busy_req[busy] <= 1'b1;
      min_taken.delete();
      send_slice_request(0, busy);
      send_slice_request(0, free);
      waited = 0;
      while (min_taken.size() == 0 && waited < 60) begin
        @(posedge clk);
        waited++;
      end
      repeat (20) @(posedge clk);
      if (min_taken.size() != 1 || min_taken[0] != free)
        fail($sformatf("request for free slice %0d not passed to it (%0d taken)", free, min_taken.size()));
      else count_case("free slice passes a busy slice");
      $display("slice pass: request for free slice %0d taken %0d cycles after both were ejected",
               free, waited);
      busy_req[busy] <= 1'b0;
      drain("slice pass");
      if (min_taken.size() != 2 || min_taken[1] != busy) fail("busy slice request lost");
    end
  endtask

  // Slice 0 takes requests but holds its answers. It gets SLICE_CAP table entries, and
  // requests for the other slices go on through the remaining entries.
  task automatic check_busy_slice_table();
    int others;
    int other_taken;
    int start;
    for (int t = 0; t < MAX_SLICES; t++) slice_peak[t] = at_slice[t];
    busy_rsp[0] <= 1'b1;
    min_taken.delete();
    for (int i = 0; i < 2 * SLICE_CAP; i++) send_slice_request(0, 0);
    others = 4 * TABLE;
    start = cycle;
    for (int i = 0; i < others; i++) send_slice_request(1, 1 + i % (NUM_SLICES - 1));
    for (int i = 0; i < 2000; i++) begin
      @(posedge clk);
      other_taken = 0;
      foreach (min_taken[k]) other_taken += (min_taken[k] != 0);
      if (other_taken == others && exp_slice.num() == 0 && slice_pend.size() == SLICE_CAP) break;
    end
    other_taken = 0;
    foreach (min_taken[k]) other_taken += (min_taken[k] != 0);
    if (other_taken != others) fail($sformatf("%0d of %0d requests for free slices performed", other_taken, others));
    if (slice_peak[0] != SLICE_CAP)
      fail($sformatf("busy slice held %0d table entries, expected %0d", slice_peak[0], SLICE_CAP));
    else count_case("table serves others while a slice is busy");
    $display("busy slice: slice 0 holds %0d entries, %0d requests for other slices done in %0d cycles",
             slice_peak[0], other_taken, cycle - start);
    busy_rsp[0] <= 1'b0;
    drain("busy slice");
  endtask

  // line writes back to back, ejected as fast as credits allow into an engine that is
  // always ready and reports each line 8 cycles after its head
  task automatic measure_line_rate();
    int lines;
    int start;
    int first;
    lines = 12;
    ej_rate = 100;
    drain_rate = 100;
    be_rx_rate = 100;
    done_min = 8;
    done_max = 8;
    repeat (4) @(posedge clk);
    first = be_rx_flits;
    start = cycle;
    for (int i = 0; i < lines; i++) send_good_line();
    drain("line rate");
    if (be_rx_flits - first != lines * (LINE_DATA_FLITS + 1)) fail("line flits missing");
    $display("line rate: %0d line writes back to back in %0d cycles, %0d flits",
             lines, be_rx_last - start, be_rx_flits - first);
    if (be_rx_last - start > lines * (LINE_DATA_FLITS + 1) + 12)
      fail($sformatf("%0d line writes took %0d cycles", lines, be_rx_last - start));
    else count_case("line writes at the link rate");
    done_min = 6;
    done_max = 20;
    fast_ports();
  endtask

  // A line write stops after its head and two data flits. Requests on VC 1, responses and
  // acknowledgments go on meanwhile, and the error tail that a router appends when the link
  // falls ends the line as a drop, after which the next line write is delivered.
  task automatic check_open_line();
    flit_t flits[$];
    flit_t tail;
    int engine_flits;
    int drops;
    int waited;
    line_packet(flits, rnd(0, 15));
    while (flits.size() > 3) void'(flits.pop_back());
    eject(0, flits, no_meta());
    while (ej_q[0].size() != 0) @(posedge clk);
    repeat (10) @(posedge clk);
    engine_flits = be_rx_flits;
    drops = seen_drops;

    for (int i = 0; i < 2 * TABLE; i++) send_slice_request(1, i % NUM_SLICES);
    for (int i = 0; i < 4; i++) send_good_response(2 + i % 2);
    send_good_ack();
    send_good_ack();
    waited = 0;
    while (waited < 1000 && (exp_min_count() != 0 || exp_slice.num() != 0 || arriving(1) != 0 ||
                             exp_meg_rsp.num() != 0 || exp_be_ack.num() != 0)) begin
      @(posedge clk);
      waited++;
    end
    if (exp_min_count() != 0 || exp_slice.num() != 0 || exp_meg_rsp.num() != 0 ||
        exp_be_ack.num() != 0)
      fail("requests on VC 1 or responses wait behind an open line write");
    if (be_rx_flits != engine_flits) fail("part of an open line write reached the engine");
    if (seen_drops != drops) fail("an open line write was dropped before its tail");
    $display("open line: %0d VC 1 requests and 6 responses done in %0d cycles with a line write open",
             2 * TABLE, waited);

    tail.head = 1'b0;
    tail.tail = 1'b1;
    tail.vc = '0;
    tail.poison = ERR_TAIL_POISON;
    tail.data = ERR_TAIL_DATA;
    eject(0, '{tail}, answer_meta(flits[0].data, 1'b1));
    send_good_line();
    drain("open line");
    count_case("open line write ended by its error tail");
  endtask

  // every fault of the table on each network, one at a time
  task automatic check_each_fault();
    for (int f = 0; f < 5; f++) begin
      send_faulty_request(0, f);
      send_faulty_request(1, f);
      send_faulty_line(f);
      send_faulty_response(2, f);
      send_faulty_response(3, f);
    end
    send_faulty_line(5);
    send_faulty_line(6);
    for (int v = 0; v < NUM_VCS; v++) send_stray(v);
    send_long_response(2);
    send_long_response(3);
    send_stale_response(2, K_RSP);
    send_stale_response(3, K_RSP);
    send_stale_response(2, K_ACK);
    for (int i = 0; i < 8; i++) send_refused_request(i % 2);
    drain("each fault");
  endtask

  task automatic slow_ports();
    ej_rate = 90;
    drain_rate = 15;
    meg_rsp_rate = 20;
    min_req_rate = 20;
    be_rx_rate = 20;
    be_tx_rate = 50;
  endtask

  task automatic fast_ports();
    ej_rate = 60;
    drain_rate = 70;
    meg_rsp_rate = 70;
    min_req_rate = 70;
    be_rx_rate = 70;
    be_tx_rate = 80;
  endtask

  // one item at a time through idle ports that are always ready
  task automatic measure_latency();
    ej_rate = 100;
    drain_rate = 100;
    meg_rsp_rate = 100;
    min_req_rate = 100;
    repeat (4) @(posedge clk);
    send_egress(0);
    drain("latency, egress");
    send_good_request(1);
    drain("latency, ingress");
    send_good_response(3);
    drain("latency, response");
    $display("latency: egress request %0d, ingress request %0d, response %0d, slice response %0d",
             lat_egress, lat_ingress, lat_response, lat_slice);
    fast_ports();
  endtask

  // a reset of both ports, as at power-up, which also clears the run and its counts
  task automatic reset_both(int cycles);
    rst_n <= 1'b0;
    crst_n <= 1'b0;
    repeat (cycles) @(posedge clk);
    forget();
    rst_n <= 1'b1;
    crst_n <= 1'b1;
    repeat (2) @(posedge clk);
  endtask

  // a cluster reset alone, under which the interface keeps running
  task automatic cluster_reset(int cycles);
    crst_n <= 1'b0;
    repeat (cycles) @(posedge clk);
    crst_n <= 1'b1;
    @(posedge clk);
  endtask

  // the newest injected request of a run
  function automatic logic [127:0] request_of_run(int r);
    for (int i = sent_reqs.size() - 1; i >= 0; i--) begin
      if (int'(sent_reqs[i][102:101]) == r) return sent_reqs[i];
    end
    errors++;
    $display("ERROR cycle %0d: no request of run %0d was sent", cycle, r);
    return '0;
  endfunction

  task automatic expect_run(bit valid, int r, string name);
    if (run_valid !== valid || (valid && run !== 2'(r)))
      fail($sformatf("%s: run %0d valid %0d, expected %0d valid %0d", name, run, run_valid, r, valid));
    else count_case(name);
  endtask

  // one request that stays unanswered, and the run it was sent with
  task automatic owe(string phase, int r);
    int sent;
    sent = sent_reqs.size();
    send_egress(0);
    drain(phase);
    if (sent_reqs.size() != sent + 1 || int'(sent_reqs[sent][102:101]) != r)
      fail($sformatf("%s: request not sent on run %0d", phase, r));
  endtask

  // Answers of the run before the reset arrive among those of the new run. Only the new
  // run's are delivered, and every old one is dropped and counted.
  task automatic check_old_run();
    int old;
    old = m_run;
    owe("old run, request", old);
    cluster_reset(3);
    expect_run(1'b1, (old + 1) % 4, "run moved past one that owes an answer");
    for (int i = 0; i < 8; i++) begin
      logic [127:0] d;
      int kind;
      int vc;
      kind = (i % 3 == 2) ? K_ACK : K_RSP;
      vc = (kind == K_ACK) ? 2 : 2 + i % 2;
      d = response_bits(kind, (kind == K_ACK) ? rnd(0, 31) : rnd(0, 15) * 2 + vc - 2, old);
      eject(vc, '{one_flit(vc, d)}, response_meta(d));
      if (i % 2 == 0) send_good_response(2 + i % 4 / 2);
      else send_good_ack();
    end
    drain("old run");
    count_case("answers of the old run dropped after a reset");
  endtask

  // A run that owes nothing is kept at a cluster reset, one that owes is left for the next
  // free one, and with every run owed the cluster has none until an answer frees one.
  task automatic check_runs();
    reset_both(3);
    cluster_reset(2);
    expect_run(1'b1, 0, "run kept with nothing owed");
    owe("run kept", 0);
    cluster_reset(1);
    expect_run(1'b1, 1, "run skipped while owed, one-cycle reset");
    send_answer(request_of_run(0));
    owe("run skipped", 1);

    cluster_reset(2);
    expect_run(1'b1, 2, "run after a freed one");
    owe("second run", 2);
    cluster_reset(2);
    owe("third run", 3);
    cluster_reset(2);
    owe("fourth run", 0);
    cluster_reset(2);
    expect_run(1'b0, 0, "no run while every run owes");

    // requests and line writes refused at once, answers dropped
    send_egress(0, int'(MOP_STORE));
    send_egress(1, int'(MOP_LOAD));
    send_egress(0, int'(MOP_AMO));
    send_egress(1, int'(MOP_SC));
    send_engine_line();
    send_engine_line();
    send_answer(request_of_run(1), 1'b0);
    send_answer(request_of_run(3), 1'b0);
    drain("no run");
    expect_run(1'b0, 0, "no run kept without an answer");

    send_answer(request_of_run(2));
    drain("run released");
    expect_run(1'b1, 2, "run released when its count reaches zero");
    owe("released run", 2);
  endtask

  // Every run owes an answer when the cluster resets. In the reset one answer frees a run,
  // without reaching a thread, and every request and line write that arrives is answered
  // with an error without a drop being counted.
  task automatic check_reset_traffic();
    crst_n <= 1'b0;
    repeat (3) @(posedge clk);
    expect_run(1'b0, 0, "no run at a reset with every run owed");
    send_answer(request_of_run(3));
    send_good_request(0);
    send_good_request(1);
    send_refused_request(0);
    send_faulty_request(1, 0);
    send_faulty_request(0, 1);
    send_good_line();
    send_stray(1);
    send_answer(request_of_run(1), 1'b0);
    while (arriving(0) != 0) @(posedge clk);
    repeat (6) @(posedge clk);
    expect_run(1'b1, 3, "run released in reset by an answer");
    crst_n <= 1'b1;
    @(posedge clk);
    drain("traffic in reset");
  endtask

  // Table entries across a one-cycle reset: a slice answer in the last cycle before it, or in
  // its only cycle, where it is not taken. Every entry is answered once.
  task automatic check_table_reset(bit late);
    slice_hold = 1'b1;
    busy_req[NUM_SLICES-1] <= 1'b1;
    for (int i = 0; i < 6; i++) send_slice_request(i % 2, i % NUM_SLICES);
    while (arriving(0) != 0 || slice_pend.size() < 2) @(posedge clk);
    repeat (10) @(posedge clk);
    @(negedge clk);
    slice_one = 1'b1;
    @(posedge clk);
    if (!late) @(posedge clk);
    crst_n <= 1'b0;
    @(posedge clk);
    crst_n <= 1'b1;
    slice_hold = 1'b0;
    busy_req[NUM_SLICES-1] <= 1'b0;
    drain(late ? "table, answer in the reset" : "table, answer before the reset");
    count_case(late ? "one-cycle reset with a slice answer in it" :
                      "one-cycle reset after a slice answer");
  endtask

  // line writes cut or held when the cluster resets
  task automatic check_line_resets();
    flit_t flits[$];
    flit_t rest[$];

    // incoming, cut after its head and two data flits
    line_packet(flits, rnd(0, 15));
    for (int i = 3; i < flits.size(); i++) rest.push_back(flits[i]);
    eject(0, '{flits[0], flits[1], flits[2]}, line_meta(flits));
    while (arriving(0) != 0) @(posedge clk);
    repeat (3) @(posedge clk);
    cluster_reset(3);
    eject(0, rest, no_meta());
    drain("incoming line write cut");
    count_case("incoming line write cut by reset");

    // one line in the engine, two held for it
    be_rx_rate = 100;
    done_min = 400;
    done_max = 400;
    send_good_line();
    while (arriving(0) != 0 || exp_be_rx.size() != 0) @(posedge clk);
    be_rx_rate = 0;
    send_good_line();
    send_good_line();
    while (arriving(0) != 0) @(posedge clk);
    repeat (10) @(posedge clk);
    cluster_reset(1);
    done_min = 6;
    done_max = 20;
    be_rx_rate = 70;
    drain("line writes at the engine");

    // outgoing, the engine stops after its head and two data flits
    send_engine_line(3);
    while (be_tx_q.size() != 0) @(posedge clk);
    repeat (5) @(posedge clk);
    cluster_reset(2);
    send_engine_line();
    drain("outgoing line write cut");
  endtask

  // Requests waiting in the egress queue are discarded and never counted: once the four
  // that left are answered, the first run is free again after three more resets.
  task automatic check_discard();
    reset_both(3);
    wait_cycles_until_empty_router();
    sent_reqs.delete();
    hold_inject_vc[0] = 1'b1;
    for (int i = 0; i < MESH_VC_DEPTH + EGRESS_DEPTH; i++) send_egress(0);
    repeat (40) @(posedge clk);
    if (sent_reqs.size() != MESH_VC_DEPTH || meg_q.size() != 0)
      fail($sformatf("%0d requests left with no credit returned", sent_reqs.size()));
    cluster_reset(2);
    hold_inject_vc[0] = 1'b0;
    foreach (sent_reqs[i]) send_answer(sent_reqs[i]);
    drain("egress discarded");
    owe("discard, second run", 1);
    cluster_reset(2);
    owe("discard, third run", 2);
    cluster_reset(2);
    owe("discard, fourth run", 3);
    cluster_reset(2);
    expect_run(1'b1, 0, "discarded requests owe nothing");

    // a reset of both clears the counts
    owe("before the reset of both", 0);
    reset_both(3);
    cluster_reset(2);
    expect_run(1'b1, 0, "reset of both clears the run and its counts");
  endtask

  // Cluster resets of one to eight cycles in random traffic. Only packets that end within
  // their first flit or are good line writes, so that every outcome is fixed by the cycle
  // in which the interface takes them.
  task automatic random_cluster_resets(string phase, int resets);
    reset_both(3);
    for (int i = 0; i < resets; i++) begin
      for (int k = 0; k < 120; k++) begin
        int pick;
        pick = rnd(0, 99);
        if (pick < 22) send_good_request(rnd(0, 1));
        else if (pick < 28) send_refused_request(rnd(0, 1));
        else if (pick < 34) send_faulty_request(rnd(0, 1), rnd(0, 4));
        else if (pick < 42) send_good_line();
        else if (pick < 56) send_good_response(rnd(2, 3));
        else if (pick < 62) send_good_ack();
        else if (pick < 65) send_faulty_response(rnd(2, 3), rnd(0, 4));
        else if (pick < 67) send_stale_response(rnd(2, 3), rnd(0, 1) ? K_RSP : K_ACK);
        else if (pick < 70 && sent_reqs.size() > 0) send_answer(sent_reqs[rnd(0, sent_reqs.size() - 1)]);
        else if (pick < 90) send_egress(-1);
        else send_engine_line();
        if (rnd(0, 1) == 1) @(posedge clk);
      end
      repeat (rnd(0, 40)) @(posedge clk);
      count_case("cluster reset in traffic");
      cluster_reset(rnd(1, 8));
    end
    drain(phase);
  endtask

  initial begin
    if (NUM_SLICES == 8) mem_size = mem_size_t'(32'h0018_0000);
    else mem_size = mem_size_t'(32'h0000_8000);
    for (int s = 0; s < MAX_SLICES; s++) slice_subst[s] = SLICE_W'(rnd(0, NUM_SLICES - 1));

    reset_both(5);
    measure_latency();
    check_full_credits();
    random_traffic("random", 600);
    check_each_fault();

    // directed phases, each slice serving itself
    for (int s = 0; s < MAX_SLICES; s++) slice_subst[s] = SLICE_W'(s % NUM_SLICES);
    check_full_table();
    check_vc_pass();
    check_slice_pass();
    check_busy_slice_table();
    measure_line_rate();
    check_open_line();

    // runs and cluster resets
    check_runs();
    check_reset_traffic();
    check_table_reset(1'b0);
    check_table_reset(1'b1);
    check_line_resets();
    check_discard();
    for (int s = 0; s < MAX_SLICES; s++) slice_subst[s] = SLICE_W'(rnd(0, NUM_SLICES - 1));

    slow_ports();
    random_traffic("backpressure", 400);
    fast_ports();

    for (int i = 0; i < 3; i++) begin
      for (int k = 0; k < 150; k++) begin
        send_random();
        if (rnd(0, 1) == 1) @(posedge clk);
      end
      repeat (rnd(20, 120)) @(posedge clk);
      count_case("reset of both in traffic");
      reset_both(rnd(2, 8));
      check_full_credits();
    end
    check_old_run();
    random_traffic("after reset", 400);
    random_cluster_resets("cluster resets in traffic", 6);
    slow_ports();
    random_cluster_resets("cluster resets under backpressure", 4);
    fast_ports();

    foreach (cases[name]) $display("  %-36s %0d", name, cases[name]);
    if (cases.num() < 35) fail($sformatf("only %0d cases reached", cases.num()));
    foreach (missed_cases[i]) begin
      if (!cases.exists(missed_cases[i])) fail({"never reached: ", missed_cases[i]});
    end
    foreach (place_cases[i]) begin
      if (!cases.exists(place_cases[i])) fail({"never reached: ", place_cases[i]});
    end
    foreach (reset_cases[i]) begin
      if (!cases.exists(reset_cases[i])) fail({"never reached: ", reset_cases[i]});
    end
    if (errors == 0) $display("mesh_if: PASS");
    else $display("mesh_if: FAIL (%0d errors)", errors);
    $finish;
  end

endmodule
