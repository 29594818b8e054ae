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
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  mem_size_t mem_size;
  subst_t slice_subst;
  logic [RUN_W-1:0] run = '0;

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
    .i_mem_size(mem_size),
    .i_slice_subst(slice_subst),
    .i_run(run),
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

  // knobs, in percent a cycle
  int ej_rate = 60;
  int drain_rate = 70;
  int meg_rsp_rate = 70;
  int min_req_rate = 70;
  int be_rx_rate = 70;
  int be_tx_rate = 80;
  bit hold_inject = 1'b0;
  bit slice_hold = 1'b0;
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
  } ingress_t;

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
    int tgt;
    int due;
  } pend_t;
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

  function automatic void expect_min(logic [127:0] d, tgt_t t);
    ingress_t e;
    e.req = ingress_model(d);
    e.run = int'(d[102:101]);
    exp_min[min_key(e.req, t)].push_back(e);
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

  // packets ejected to the interface, with the outcome the table gives them
  task automatic eject(int vc, flit_t flits[$]);
    foreach (flits[i]) begin
      flits[i].vc = 2'(vc);
      ej_q[vc].push_back(flits[i]);
    end
  endtask

  task automatic send_good_request(int vc);
    logic [127:0] d;
    int tag;
    int offset;
    tag = rnd(1, 15);
    offset = good_offset();
    d = request_bits(rnd(0, 15), rnd(0, 15) * 2 + vc, good_op(), tag, offset);
    expect_min(d, tgt_t'(slice_subst[home_slice_model(tag, offset >> 6)]));
    eject(vc, '{one_flit(vc, d)});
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
    expect_min(d, tgt_t'(slice_subst[home_slice_model(tag, offset >> 6)]));
    eject(vc, '{one_flit(vc, d)});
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
    bag_add(exp_answer, flit_key(error_answer(d)));
    eject(vc, '{one_flit(vc, d)});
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
    if (fault != 1) bag_add(exp_answer, flit_key(error_answer(d)));
    exp_drops++;
    eject(vc, '{one_flit(vc, d)});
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

  task automatic send_good_line();
    flit_t flits[$];
    line_packet(flits, rnd(0, 15));
    foreach (flits[i]) exp_be_rx.push_back(flits[i]);
    eject(0, flits);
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
    if (fault != 1) bag_add(exp_answer, flit_key(error_answer(flits[0].data)));
    exp_drops++;
    eject(0, flits);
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
    crsp_t r;
    d = response_bits(K_RSP, rnd(0, 15) * 2 + vc - 2, int'(run));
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
    bag_add(exp_meg_rsp, $sformatf("%0h", r));
    eject(vc, '{one_flit(vc, d)});
    count_case("response delivered");
    count_case(r.missed ? "response delivered, missed" : "response delivered, not missed");
  endtask

  task automatic send_good_ack();
    logic [127:0] d;
    d = response_bits(K_ACK, rnd(0, 31), int'(run));
    bag_add(exp_be_ack, $sformatf("%0h_%0h_%0d", d[113:109], d[106:105], d[98]));
    eject(2, '{one_flit(2, d)});
    count_case("line ack delivered");
  endtask

  task automatic send_faulty_response(int vc, int fault);
    logic [127:0] d;
    d = apply_fault(response_bits(rnd(0, 1) ? K_RSP : K_ACK, rnd(0, 31), int'(run)), fault);
    exp_drops++;
    eject(vc, '{one_flit(vc, d)});
    count_case({"response dropped, ", fault_name(fault)});
  endtask

  // an answer to a request of another run, dropped and counted
  task automatic send_stale_response(int vc, int kind);
    logic [127:0] d;
    d = response_bits(kind, (kind == K_ACK) ? rnd(0, 31) : rnd(0, 15) * 2 + vc - 2,
                      int'(run + 2'(rnd(1, 3))));
    exp_drops++;
    eject(vc, '{one_flit(vc, d)});
    count_case((kind == K_ACK) ? "line ack dropped, run" : "response dropped, run");
  endtask

  // body flits without a head, dropped up to their tail and counted once
  task automatic send_stray(int vc);
    flit_t flits[$];
    flit_t f;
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
    exp_drops++;
    eject(vc, flits);
    count_case(vc < 2 ? "request network, stray flits" : "response network, stray flits");
  endtask

  // a good response head followed by a body flit
  task automatic send_long_response(int vc);
    flit_t head;
    flit_t body;
    head = one_flit(vc, response_bits(K_RSP, rnd(0, 15) * 2 + vc - 2, int'(run)));
    head.tail = 1'b0;
    body = one_flit(vc, {rnd64(), rnd64()});
    body.head = 1'b0;
    exp_drops++;
    eject(vc, '{head, body});
    count_case("response dropped, length");
  endtask

  // this cluster's requests to others
  task automatic send_egress(int vc);
    creq_t r;
    logic [127:0] d;
    int dst;
    int tag;
    int id;
    dst = other_cluster();
    id = rnd(0, 15) * 2 + ((vc < 0) ? rnd(0, 1) : vc);
    tag = rnd(1, 15);
    r.op = mop_e'(good_op());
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
    d = head_bits(K_REQ, dst, OWN, int'(r.src.id), int'(r.slot), int'(r.gen), int'(r.epoch),
                  int'(run));
    d[100:97] = r.op;
    d[96:93] = r.amo;
    d[92:91] = r.size;
    d[90:65] = r.addr[25:0];
    d[64] = r.wpoison;
    d[63:0] = r.wdata;
    exp_req[r.src.id[0]].push_back(one_flit(int'(r.src.id[0]), seal(d)));
    count_case("egress request");
  endtask

  // the engine leaves src, run and both parities to the interface
  task automatic send_engine_line();
    flit_t flits[$];
    line_packet(flits, OWN);
    flits[0].data[102:101] = run;
    flits[0].data = seal(flits[0].data);
    foreach (flits[i]) exp_line.push_back(flits[i]);
    flits[0].data[117:114] = 4'(rnd(0, 15));
    flits[0].data[102:101] = 2'(rnd(0, 3));
    flits[0].data[B_HDR] = 1'(rnd(0, 1));
    flits[0].data[B_RET] = 1'(rnd(0, 1));
    foreach (flits[i]) begin
      flits[i].vc = 2'(rnd(0, 3));
      be_tx_q.push_back(flits[i]);
    end
    count_case("engine line write");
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
      end
    end else if (bag_take(exp_slice, flit_key(f))) begin
      slice_injected++;
      lat_slice = cycle - t_min_rsp;
    end else if (!bag_take(exp_answer, flit_key(f)) && !bag_take(exp_ack, flit_key(f))) begin
      fail($sformatf("unexpected response packet %s", flit_key(f)));
    end
  endtask

  // cache switch: egress requests in, responses out
  always @(posedge clk) begin
    if (!rst_n) begin
      meg_req_valid <= 1'b0;
      meg_rsp_ready <= 1'b0;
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
    end else begin
      if (min_req_valid && min_req_ready) begin
        pend_t p;
        string key;
        key = min_key(min_req, min_req_tgt);
        if (!exp_min.exists(key)) begin
          fail($sformatf("unexpected ingress request %s", key));
          p.orig = min_req;
          p.run = 0;
        end else begin
          ingress_t e;
          e = exp_min[key].pop_front();
          p.orig = e.req;
          p.run = e.run;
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
      if (!slice_hold && slice_pend.size() > 0) begin
        int k;
        k = rnd(0, slice_pend.size() - 1);
        if (slice_pend[k].due <= cycle && !busy_rsp[slice_pend[k].tgt]) begin
          logic [127:0] d;
          crsp_t r;
          creq_t o;
          int o_run;
          r = slice_pend[k].rsp;
          o = slice_pend[k].orig;
          o_run = slice_pend[k].run;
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
          bag_add(exp_slice, flit_key(one_flit(2 + int'(r.dst.id[0]), seal(d))));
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
        bag_add(exp_ack, flit_key(one_flit(2, seal(d))));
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

  // nothing is accepted and nothing leaves during reset
  logic rst_q = 1'b0;

  always @(posedge clk) begin
    rst_q <= rst_n;
    if (!rst_n && !rst_q) begin
      if (meg_req_ready || be_tx_ready || min_rsp_ready || ej_credit != '0 || inj_valid ||
          min_req_valid || meg_rsp_valid || be_rx_valid || be_ack_valid || err_drop)
        fail("port active in reset");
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
    for (int v = 0; v < NUM_VCS; v++) queued += ej_q[v].size();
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

  task automatic forget();
    for (int v = 0; v < NUM_VCS; v++) ej_q[v].delete();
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
    eject(0, flits);
    while (ej_q[0].size() != 0) @(posedge clk);
    repeat (10) @(posedge clk);
    engine_flits = be_rx_flits;
    drops = seen_drops;

    for (int i = 0; i < 2 * TABLE; i++) send_slice_request(1, i % NUM_SLICES);
    for (int i = 0; i < 4; i++) send_good_response(2 + i % 2);
    send_good_ack();
    send_good_ack();
    waited = 0;
    while (waited < 1000 && (exp_min_count() != 0 || exp_slice.num() != 0 ||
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
    bag_add(exp_answer, flit_key(error_answer(flits[0].data)));
    exp_drops++;
    eject(0, '{tail});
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

  // every cluster reset starts a new run
  task automatic do_reset(int cycles);
    rst_n <= 1'b0;
    run <= run + 1'b1;
    repeat (cycles) @(posedge clk);
    forget();
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);
  endtask

  // Answers of the run before the reset arrive among those of the new run. Only the new
  // run's are delivered, and every old one is dropped and counted.
  task automatic check_old_run();
    logic [RUN_W-1:0] old;
    old = run;
    do_reset(3);
    for (int i = 0; i < 8; i++) begin
      logic [127:0] d;
      int kind;
      int vc;
      kind = (i % 3 == 2) ? K_ACK : K_RSP;
      vc = (kind == K_ACK) ? 2 : 2 + i % 2;
      d = response_bits(kind, (kind == K_ACK) ? rnd(0, 31) : rnd(0, 15) * 2 + vc - 2, int'(old));
      exp_drops++;
      eject(vc, '{one_flit(vc, d)});
      if (i % 2 == 0) send_good_response(2 + i % 4 / 2);
      else send_good_ack();
    end
    drain("old run");
    count_case("answers of the old run dropped after a reset");
  endtask

  initial begin
    if (NUM_SLICES == 8) mem_size = mem_size_t'(32'h0018_0000);
    else mem_size = mem_size_t'(32'h0000_8000);
    for (int s = 0; s < MAX_SLICES; s++) slice_subst[s] = SLICE_W'(rnd(0, NUM_SLICES - 1));

    do_reset(5);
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
      count_case("reset in traffic");
      do_reset(rnd(2, 8));
      check_full_credits();
    end
    check_old_run();
    random_traffic("after reset", 400);

    foreach (cases[name]) $display("  %-36s %0d", name, cases[name]);
    if (cases.num() < 35) fail($sformatf("only %0d cases reached", cases.num()));
    foreach (missed_cases[i]) begin
      if (!cases.exists(missed_cases[i])) fail({"never reached: ", missed_cases[i]});
    end
    foreach (place_cases[i]) begin
      if (!cases.exists(place_cases[i])) fail({"never reached: ", place_cases[i]});
    end
    if (errors == 0) $display("mesh_if: PASS");
    else $display("mesh_if: FAIL (%0d errors)", errors);
    $finish;
  end

endmodule
