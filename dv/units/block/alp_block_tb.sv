module alp_block_tb
  import alp_pkg::*, alp_cfg_pkg::*;
;

  localparam int TICK_CYCLES = 64;
  localparam int MAX_CMDS = 512;
  localparam int BLOCK_WORDS = 128;
  localparam int BURST_BEATS = 16;
  localparam logic [1:0] OKAY = 2'b00;
  localparam logic [1:0] SLVERR = 2'b10;
  localparam logic [1:0] DECERR = 2'b11;
  localparam logic [CLUSTER_W-1:0] PEER = 4'h6;
  localparam mem_size_t MEM_SIZE = mem_size_t'(22'h10_0000);

  // block regions: bank sources, bank destinations and incoming line writes apart
  localparam int SRC_BLOCKS = 256;
  localparam int DST_BASE = 256;
  localparam int DST_BLOCKS = 256;
  localparam int RX_LINE_BASE = 512 * 16;
  localparam int RX_LINES = 2048;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic axi_rst_n = 1'b0;
  logic tick = 1'b0;

  always #5 clk = ~clk;

  longint cycle = 0;
  int errors = 0;
  int checks = 0;

  task automatic fail(string msg);
    errors++;
    if (errors <= 30) begin
      $display("FAIL cycle %0d: %s", cycle, msg);
    end
  endtask

  task automatic check(input bit ok, input string msg);
    checks++;
    if (!ok) begin
      fail(msg);
    end
  endtask

  // engine and isolation stage
  logic cmd_valid;
  logic [63:0] cmd;
  logic cmd_ready;
  logic done_valid;
  logic done_err;
  logic engine_idle;
  logic [BEAT_WORDS-1:0] err_corrected;
  logic [BEAT_WORDS-1:0] err_uncorrected;
  logic mreq_valid;
  mreq_t mreq;
  logic mreq_ready;
  logic mrsp_valid;
  mrsp_t mrsp;
  logic tx_valid;
  flit_t tx_flit;
  logic tx_ready;
  logic ack_valid;
  logic [TID_W-1:0] ack_id;
  logic [GEN_W-1:0] ack_gen;
  logic ack_err;
  logic rx_valid;
  flit_t rx_flit;
  logic rx_ready;
  logic rx_done_valid;
  logic rx_done_err;
  logic err_axi;
  logic err_mesh;

  logic be_awvalid;
  logic be_awready;
  logic [AXI_ID_W-1:0] be_awid;
  logic [AXI_ADDR_W-1:0] be_awaddr;
  logic [7:0] be_awlen;
  logic [2:0] be_awsize;
  logic [1:0] be_awburst;
  logic be_wvalid;
  logic be_wready;
  logic [AXI_DATA_W-1:0] be_wdata;
  logic [AXI_DATA_W/8-1:0] be_wstrb;
  logic be_wlast;
  logic be_bvalid;
  logic be_bready;
  logic [AXI_ID_W-1:0] be_bid;
  logic [1:0] be_bresp;
  logic be_arvalid;
  logic be_arready;
  logic [AXI_ID_W-1:0] be_arid;
  logic [AXI_ADDR_W-1:0] be_araddr;
  logic [7:0] be_arlen;
  logic [2:0] be_arsize;
  logic [1:0] be_arburst;
  logic be_rvalid;
  logic be_rready;
  logic [AXI_ID_W-1:0] be_rid;
  logic [AXI_DATA_W-1:0] be_rdata;
  logic [1:0] be_rresp;
  logic be_rlast;

  logic awvalid;
  logic awready;
  logic [AXI_ID_W-1:0] awid;
  logic [AXI_ADDR_W-1:0] awaddr;
  logic [7:0] awlen;
  logic [2:0] awsize;
  logic [1:0] awburst;
  logic wvalid;
  logic wready;
  logic [AXI_DATA_W-1:0] wdata;
  logic [AXI_DATA_W/8-1:0] wstrb;
  logic wlast;
  logic bvalid;
  logic bready;
  logic [AXI_ID_W-1:0] bid;
  logic [1:0] bresp;
  logic arvalid;
  logic arready;
  logic [AXI_ID_W-1:0] arid;
  logic [AXI_ADDR_W-1:0] araddr;
  logic [7:0] arlen;
  logic [2:0] arsize;
  logic [1:0] arburst;
  logic rvalid;
  logic rready;
  logic [AXI_ID_W-1:0] rid;
  logic [AXI_DATA_W-1:0] rdata;
  logic [1:0] rresp;
  logic rlast;
  logic iso_idle;

  alp_block_engine u_engine (
    .i_clk(clk),
    .i_rst_n(rst_n),
    .i_cmd_valid(cmd_valid),
    .i_cmd(cmd),
    .o_cmd_ready(cmd_ready),
    .o_done_valid(done_valid),
    .o_done_err(done_err),
    .o_idle(engine_idle),
    .i_tick(tick),
    .i_mem_size(MEM_SIZE),
    .o_err_corrected(err_corrected),
    .o_err_uncorrected(err_uncorrected),
    .o_mreq_valid(mreq_valid),
    .o_mreq(mreq),
    .i_mreq_ready(mreq_ready),
    .i_mrsp_valid(mrsp_valid),
    .i_mrsp(mrsp),
    .o_awvalid(be_awvalid),
    .i_awready(be_awready),
    .o_awid(be_awid),
    .o_awaddr(be_awaddr),
    .o_awlen(be_awlen),
    .o_awsize(be_awsize),
    .o_awburst(be_awburst),
    .o_wvalid(be_wvalid),
    .i_wready(be_wready),
    .o_wdata(be_wdata),
    .o_wstrb(be_wstrb),
    .o_wlast(be_wlast),
    .i_bvalid(be_bvalid),
    .o_bready(be_bready),
    .i_bid(be_bid),
    .i_bresp(be_bresp),
    .o_arvalid(be_arvalid),
    .i_arready(be_arready),
    .o_arid(be_arid),
    .o_araddr(be_araddr),
    .o_arlen(be_arlen),
    .o_arsize(be_arsize),
    .o_arburst(be_arburst),
    .i_rvalid(be_rvalid),
    .o_rready(be_rready),
    .i_rid(be_rid),
    .i_rdata(be_rdata),
    .i_rresp(be_rresp),
    .i_rlast(be_rlast),
    .o_tx_valid(tx_valid),
    .o_tx_flit(tx_flit),
    .i_tx_ready(tx_ready),
    .i_ack_valid(ack_valid),
    .i_ack_id(ack_id),
    .i_ack_gen(ack_gen),
    .i_ack_err(ack_err),
    .i_rx_valid(rx_valid),
    .i_rx_flit(rx_flit),
    .o_rx_ready(rx_ready),
    .o_rx_done_valid(rx_done_valid),
    .o_rx_done_err(rx_done_err),
    .o_err_axi(err_axi),
    .o_err_mesh(err_mesh)
  );

  alp_axi_iso_master u_iso (
    .i_clk(clk),
    .i_axi_rst_n(axi_rst_n),
    .i_rst_n(rst_n),
    .i_be_awvalid(be_awvalid),
    .o_be_awready(be_awready),
    .i_be_awid(be_awid),
    .i_be_awaddr(be_awaddr),
    .i_be_awlen(be_awlen),
    .i_be_awsize(be_awsize),
    .i_be_awburst(be_awburst),
    .i_be_wvalid(be_wvalid),
    .o_be_wready(be_wready),
    .i_be_wdata(be_wdata),
    .i_be_wstrb(be_wstrb),
    .i_be_wlast(be_wlast),
    .o_be_bvalid(be_bvalid),
    .i_be_bready(be_bready),
    .o_be_bid(be_bid),
    .o_be_bresp(be_bresp),
    .i_be_arvalid(be_arvalid),
    .o_be_arready(be_arready),
    .i_be_arid(be_arid),
    .i_be_araddr(be_araddr),
    .i_be_arlen(be_arlen),
    .i_be_arsize(be_arsize),
    .i_be_arburst(be_arburst),
    .o_be_rvalid(be_rvalid),
    .i_be_rready(be_rready),
    .o_be_rid(be_rid),
    .o_be_rdata(be_rdata),
    .o_be_rresp(be_rresp),
    .o_be_rlast(be_rlast),
    .o_axi_awvalid(awvalid),
    .i_axi_awready(awready),
    .o_axi_awid(awid),
    .o_axi_awaddr(awaddr),
    .o_axi_awlen(awlen),
    .o_axi_awsize(awsize),
    .o_axi_awburst(awburst),
    .o_axi_wvalid(wvalid),
    .i_axi_wready(wready),
    .o_axi_wdata(wdata),
    .o_axi_wstrb(wstrb),
    .o_axi_wlast(wlast),
    .i_axi_bvalid(bvalid),
    .o_axi_bready(bready),
    .i_axi_bid(bid),
    .i_axi_bresp(bresp),
    .o_axi_arvalid(arvalid),
    .i_axi_arready(arready),
    .o_axi_arid(arid),
    .o_axi_araddr(araddr),
    .o_axi_arlen(arlen),
    .o_axi_arsize(arsize),
    .o_axi_arburst(arburst),
    .i_axi_rvalid(rvalid),
    .o_axi_rready(rready),
    .i_axi_rid(rid),
    .i_axi_rdata(rdata),
    .i_axi_rresp(rresp),
    .i_axi_rlast(rlast),
    .o_idle(iso_idle)
  );

  // (72,64) code: data bit i takes the i-th byte of weight 3, then of weight 5, in ascending
  // order; check bit j is 1 << j; poison flips every check bit
  logic [7:0] column[64];

  initial begin
    int n;
    n = 0;
    for (int w = 3; w <= 5; w += 2) begin
      for (int v = 0; v < 256; v++) begin
        if ($countones(8'(v)) == w && n < 64) begin
          column[n] = 8'(v);
          n++;
        end
      end
    end
  end

  function automatic cw_t encode(input logic [63:0] data, input bit poison);
    logic [7:0] c;
    c = poison ? 8'hFF : 8'h00;
    for (int i = 0; i < 64; i++) begin
      if (data[i]) begin
        c = c ^ column[i];
      end
    end
    return {c, data};
  endfunction

  function automatic logic [63:0] rand64();
    return {$urandom(), $urandom()};
  endfunction

  // settings of the current phase
  int mreq_ready_pct = 75;
  int tx_ready_pct = 70;
  int axi_ready_pct = 70;
  int axi_delay_max = 24;
  int b_err_pct = 0;
  int r_err_pct = 0;
  int ack_err_pct = 0;
  int ack_drop_pct = 0;
  int ack_late_pct = 0;
  bit counts_exact = 1'b1;

  // tick
  int tick_count = 0;
  int tick_cycles = TICK_CYCLES;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    tick_count <= (tick_count >= tick_cycles - 1) ? 0 : tick_count + 1;
    tick <= (tick_count >= tick_cycles - 1);
  end

  // commands in flight, oldest first, and what each must end with
  typedef struct {
    int index;
    blk_kind_e kind;
    int local_block;
    longint far_addr;
    int dest_block;
    bit exp_err;
    bit data_unknown;
    bit timed;
    longint issued_at;
  } cmd_rec_t;

  localparam longint TIMEOUT_LIMIT = longint'(BLK_AXI_TIMEOUT_TICKS * TICK_CYCLES + 64);
  longint last_done = 0;
  int timeouts_seen = 0;

  cmd_rec_t cmds[$];
  logic [63:0] exp_words[MAX_CMDS][BLOCK_WORDS];
  bit exp_bad[MAX_CMDS][BLOCK_WORDS];
  int issued = 0;
  int completed = 0;
  int completed_err = 0;

  int exp_axi = 0;
  int exp_mesh = 0;
  int exp_corrected = 0;
  int exp_uncorrected = 0;
  int seen_axi = 0;
  int seen_mesh = 0;
  int seen_corrected = 0;
  int seen_uncorrected = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      seen_axi <= seen_axi + int'(err_axi);
      seen_mesh <= seen_mesh + int'(err_mesh);
      seen_corrected <= seen_corrected + $countones(err_corrected);
      seen_uncorrected <= seen_uncorrected + $countones(err_uncorrected);
    end
  end

  // memory switch port: rows keyed by row number, responses in random order
  beat_t bank[int];
  typedef struct {
    bit we;
    int row;
    logic [MREQ_ID_W-1:0] id;
    longint due;
  } mpend_t;
  mpend_t mpend[$];
  logic [15:0] mids_busy;

  function automatic beat_t bank_row(int row);
    if (bank.exists(row)) begin
      return bank[row];
    end
    return '0;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      mpend.delete();
      mids_busy = '0;
      mrsp_valid <= 1'b0;
      mreq_ready <= 1'b0;
    end else begin
      int pick;
      int eligible;
      if (mreq_valid && mreq_ready) begin
        mpend_t p;
        check(!mids_busy[mreq.id], $sformatf("memory id %0d reused while in flight", mreq.id));
        check(mpend.size() < 16, "more than 16 memory requests in flight");
        mids_busy[mreq.id] = 1'b1;
        p.we = mreq.we;
        p.row = int'(mreq.row);
        p.id = mreq.id;
        p.due = cycle + 2 + longint'($urandom_range(0, 14));
        if (mreq.we) begin
          bank[p.row] = mreq.wdata;
        end
        mpend.push_back(p);
      end
      mrsp_valid <= 1'b0;
      pick = -1;
      eligible = 0;
      foreach (mpend[i]) begin
        if (mpend[i].due <= cycle) begin
          eligible++;
          if ($urandom_range(0, eligible - 1) == 0) begin
            pick = i;
          end
        end
      end
      if (pick >= 0) begin
        mrsp_t r;
        r.ack = mpend[pick].we;
        r.id = mpend[pick].id;
        r.rdata = mpend[pick].we ? '0 : bank_row(mpend[pick].row);
        mrsp <= r;
        mrsp_valid <= 1'b1;
        mids_busy[mpend[pick].id] = 1'b0;
        mpend.delete(pick);
      end
      mreq_ready <= ($urandom_range(0, 99) < mreq_ready_pct);
    end
  end

  // AXI4 slave behind the isolation stage
  logic [7:0] axi_mem[longint];

  function automatic logic [7:0] axi_byte(longint addr);
    if (axi_mem.exists(addr)) begin
      return axi_mem[addr];
    end
    return 8'(addr * 37 + (addr >> 8) * 11 + 5);
  endfunction

  typedef struct {
    logic [AXI_ID_W-1:0] id;
    longint addr;
    int len;
    int beats;
    logic [1:0] resp;
    int bad_from;
    longint due;
    int owner;
    logic [BURST_BEATS-1:0][AXI_DATA_W-1:0] data;
    logic [BURST_BEATS-1:0][AXI_DATA_W/8-1:0] strb;
  } burst_t;

  // A channel can be held part-way through a burst: AWREADY, WREADY or ARREADY low, or no new
  // BVALID or RVALID, once hold_after handshakes of it have been seen since the hold was armed.
  typedef enum int {
    HOLD_NONE,
    HOLD_AW,
    HOLD_W,
    HOLD_B,
    HOLD_AR,
    HOLD_R
  } hold_e;

  hold_e hold_ch = HOLD_NONE;
  int zero_owner = -1;
  int zero_beats = 0;
  int offered_beats = 0;
  int hold_after = 0;
  int hold_seen = 0;
  bit hold_on = 1'b0;
  longint last_handshake = 0;
  longint last_engine_handshake = 0;

  // The isolation stage passes a handshake on a few cycles later, so the shortest time to a
  // timeout is measured from the engine's own ports.
  always @(posedge clk) begin
    if ((be_awvalid && be_awready) || (be_wvalid && be_wready) || be_bvalid
        || (be_arvalid && be_arready) || (be_rvalid && be_rready)) begin
      last_engine_handshake <= cycle;
    end
  end

  function automatic bit held(hold_e ch);
    return hold_on && hold_ch == ch;
  endfunction

  // AXI4 keeps the order of bursts with one ID
  function automatic bit first_of_id(burst_t list[$], int index);
    for (int i = 0; i < index; i++) begin
      if (list[i].id == list[index].id) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  burst_t aw_q[$];
  burst_t b_list[$];
  burst_t r_list[$];
  logic [AXI_DATA_W+AXI_DATA_W/8:0] w_early[$];
  int b_cur = -1;
  int r_cur = -1;
  int axi_bursts_written = 0;
  int axi_bursts_read = 0;
  int axi_stray_writes = 0;

  function automatic logic [1:0] pick_error();
    return ($urandom_range(0, 1) == 0) ? SLVERR : DECERR;
  endfunction

  task automatic check_burst(string ch, longint addr, int len, int size, int burst);
    check(burst == 1, $sformatf("%s burst type %0d", ch, burst));
    check(size == 4, $sformatf("%s size %0d", ch, size));
    check(len == BURST_BEATS - 1, $sformatf("%s length %0d", ch, len + 1));
    check(((addr & 64'hFFF) + 64'((len + 1) * 16)) <= 64'h1000, $sformatf("%s crosses 4 KB", ch));
  endtask

  // a write takes effect when its response is given
  task automatic commit_write(burst_t b);
    for (int beat = 0; beat <= b.len; beat++) begin
      for (int k = 0; k < 16; k++) begin
        if (b.strb[beat][k]) begin
          axi_mem[b.addr+longint'(beat*16+k)] = b.data[beat][k*8+:8];
        end
      end
    end
  endtask

  function automatic int active_index();
    return (cmds.size() != 0) ? cmds[0].index : -1;
  endfunction

  always @(posedge clk) begin
    if (!axi_rst_n) begin
      aw_q.delete();
      b_list.delete();
      r_list.delete();
      w_early.delete();
      b_cur = -1;
      r_cur = -1;
      bvalid <= 1'b0;
      rvalid <= 1'b0;
      awready <= 1'b0;
      wready <= 1'b0;
      arready <= 1'b0;
    end else begin
      int hs;
      hs = 0;
      if (awvalid && awready) begin
        burst_t b;
        check_burst("AW", longint'(awaddr), int'(awlen), int'(awsize), int'(awburst));
        b.id = awid;
        b.addr = longint'(awaddr);
        b.len = int'(awlen);
        b.beats = 0;
        b.resp = ($urandom_range(0, 99) < b_err_pct) ? pick_error() : OKAY;
        b.bad_from = BURST_BEATS;
        b.due = 0;
        b.owner = active_index();
        b.strb = '0;
        if (b.resp != OKAY && cmds.size() != 0) begin
          cmds[0].exp_err = 1'b1;
          exp_axi++;
        end
        aw_q.push_back(b);
        hs++;
        if (hold_ch == HOLD_AW) hold_seen++;
      end
      if (wvalid && wready) begin
        w_early.push_back({wlast, wstrb, wdata});
        hs++;
        if (hold_ch == HOLD_W) hold_seen++;
      end
      while (aw_q.size() != 0 && w_early.size() != 0) begin
        logic [AXI_DATA_W+AXI_DATA_W/8:0] beat;
        beat = w_early.pop_front();
        // A timed-out command sends the rest of its bursts with no byte enabled, except the beat
        // that the isolation stage had already offered.
        if (zero_owner >= 0 && aw_q[0].owner == zero_owner) begin
          if (beat[AXI_DATA_W+:AXI_DATA_W/8] == '0) begin
            zero_beats++;
          end else begin
            offered_beats++;
            check(zero_beats == 0 && offered_beats <= 1, "a beat after the timeout enables bytes");
          end
        end
        aw_q[0].data[aw_q[0].beats] = beat[AXI_DATA_W-1:0];
        aw_q[0].strb[aw_q[0].beats] = beat[AXI_DATA_W+:AXI_DATA_W/8];
        check(beat[AXI_DATA_W+AXI_DATA_W/8] == (aw_q[0].beats == aw_q[0].len),
              "WLAST on the wrong beat");
        aw_q[0].beats++;
        if (aw_q[0].beats == aw_q[0].len + 1) begin
          burst_t b;
          b = aw_q.pop_front();
          b.due = cycle + 1 + longint'($urandom_range(0, axi_delay_max));
          b_list.push_back(b);
          axi_bursts_written++;
        end
      end
      if (bvalid && bready) begin
        commit_write(b_list[b_cur]);
        b_list.delete(b_cur);
        b_cur = -1;
        bvalid <= 1'b0;
        hs++;
        if (hold_ch == HOLD_B) hold_seen++;
      end else if ((!bvalid || b_cur < 0) && !held(HOLD_B)) begin
        int eligible;
        eligible = 0;
        b_cur = -1;
        foreach (b_list[i]) begin
          if (b_list[i].due <= cycle && first_of_id(b_list, i)) begin
            eligible++;
            if ($urandom_range(0, eligible - 1) == 0) begin
              b_cur = i;
            end
          end
        end
        if (b_cur >= 0) begin
          bvalid <= 1'b1;
          bid <= b_list[b_cur].id;
          bresp <= b_list[b_cur].resp;
        end
      end

      if (arvalid && arready) begin
        burst_t b;
        check_burst("AR", longint'(araddr), int'(arlen), int'(arsize), int'(arburst));
        b.id = arid;
        b.addr = longint'(araddr);
        b.len = int'(arlen);
        b.beats = 0;
        b.resp = ($urandom_range(0, 99) < r_err_pct) ? pick_error() : OKAY;
        b.bad_from = (b.resp != OKAY) ? $urandom_range(0, BURST_BEATS - 1) : BURST_BEATS;
        b.due = cycle + 1 + longint'($urandom_range(0, axi_delay_max));
        b.owner = active_index();
        if (b.resp != OKAY && cmds.size() != 0) begin
          cmds[0].exp_err = 1'b1;
          exp_axi++;
        end
        r_list.push_back(b);
        hs++;
        if (hold_ch == HOLD_AR) hold_seen++;
      end
      if (rvalid && rready) begin
        r_list[r_cur].beats++;
        if (r_list[r_cur].beats == r_list[r_cur].len + 1) begin
          r_list.delete(r_cur);
          axi_bursts_read++;
        end else begin
          r_list[r_cur].due = cycle + longint'($urandom_range(0, 2));
        end
        r_cur = -1;
        rvalid <= 1'b0;
        hs++;
        if (hold_ch == HOLD_R) hold_seen++;
      end else if (!rvalid && !held(HOLD_R)) begin
        int eligible;
        eligible = 0;
        r_cur = -1;
        foreach (r_list[i]) begin
          if (r_list[i].due <= cycle && first_of_id(r_list, i)) begin
            eligible++;
            if ($urandom_range(0, eligible - 1) == 0) begin
              r_cur = i;
            end
          end
        end
        if (r_cur >= 0) begin
          longint base;
          logic [AXI_DATA_W-1:0] d;
          base = r_list[r_cur].addr + longint'(r_list[r_cur].beats * 16);
          for (int k = 0; k < 16; k++) begin
            d[k*8+:8] = axi_byte(base + k);
          end
          rvalid <= 1'b1;
          rid <= r_list[r_cur].id;
          rdata <= d;
          rresp <= (r_list[r_cur].beats >= r_list[r_cur].bad_from) ? r_list[r_cur].resp : OKAY;
          rlast <= (r_list[r_cur].beats == r_list[r_cur].len);
        end
      end
      if (hs != 0) begin
        last_handshake = cycle;
      end
      if (hold_ch != HOLD_NONE && hold_seen >= hold_after) begin
        hold_on = 1'b1;
      end
      awready <= ($urandom_range(0, 99) < axi_ready_pct) && !held(HOLD_AW);
      wready <= ($urandom_range(0, 99) < axi_ready_pct) && !held(HOLD_W);
      arready <= ($urandom_range(0, 99) < axi_ready_pct) && !held(HOLD_AR);
    end
  end

  // mesh interface side: outgoing line writes and their acknowledgments
  localparam longint NEVER = 64'h7FFF_FFFF_FFFF_FFFF;
  localparam int GENS = 1 << GEN_W;

  typedef struct {
    int id;
    int gen;
    bit err;
    longint due;
  } ack_t;

  ack_t acks[$];
  int tx_flits = 0;
  int tx_line = 0;
  int tx_id = 0;
  int tx_gen = 0;
  // acknowledgments not yet delivered, by id and generation
  logic [15:0][GENS-1:0] tx_waiting;
  int lines_sent = 0;
  int lines_acked_late = 0;
  // the acknowledgment of this line of every move is held until released, of every line at
  // HOLD_ALL
  localparam int HOLD_ALL = 16;
  int hold_line = -1;

  function automatic int waiting_gens(int id);
    return $countones(tx_waiting[id]);
  endfunction

  function automatic int acks_due();
    int n;
    n = 0;
    foreach (acks[i]) begin
      if (acks[i].due != NEVER) n++;
    end
    return n;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      acks.delete();
      tx_flits = 0;
      tx_waiting = '0;
      tx_ready <= 1'b0;
      ack_valid <= 1'b0;
    end else begin
      if (tx_valid && tx_ready) begin
        if (tx_flits == 0) begin
          pkt_line_t h;
          h = pkt_line_t'(tx_flit.data);
          check(tx_flit.head && !tx_flit.tail, "line write does not start with a head flit");
          check(h.head.kind == PKT_LINE, "line write head of another kind");
          check(h.head.undeliv == 1'b0, "line write sent undeliverable");
          if (cmds.size() != 0) begin
            check(h.head.dst == PEER, $sformatf("line write to cluster %0d", h.head.dst));
            tx_line = int'(h.line) - cmds[0].dest_block * 16;
            check(tx_line >= 0 && tx_line < 16, $sformatf("line %0d outside the block", h.line));
          end else begin
            fail("line write with no command");
          end
          tx_id = int'(h.head.id);
          tx_gen = int'(h.head.gen);
          check(!tx_waiting[tx_id[3:0]][tx_gen],
                $sformatf("line slot %0d generation %0d reused before its answer", tx_id, tx_gen));
        end else begin
          check(tx_flit.head == 1'b0, "head flag on a data flit");
          check(tx_flit.tail == (tx_flits == LINE_DATA_FLITS), "tail flag misplaced");
          if (cmds.size() != 0) begin
            for (int h = 0; h < 2; h++) begin
              int w;
              w = tx_line * 8 + (tx_flits - 1) * 2 + h;
              if (exp_bad[cmds[0].index % MAX_CMDS][w]) begin
                check(tx_flit.poison[h] && tx_flit.data[h*64+:64] == '0,
                      $sformatf("word %0d of a line write not sent as poison", w));
              end else begin
                check(!tx_flit.poison[h] && tx_flit.data[h*64+:64]
                      == exp_words[cmds[0].index % MAX_CMDS][w],
                      $sformatf("word %0d of a line write differs", w));
              end
            end
          end
        end
        tx_flits++;
        if (tx_flits == LINE_DATA_FLITS + 1) begin
          ack_t a;
          int roll;
          tx_flits = 0;
          lines_sent++;
          a.id = tx_id;
          a.gen = tx_gen;
          a.err = 1'b0;
          a.due = cycle + 1 + longint'($urandom_range(0, 30));
          roll = $urandom_range(0, 99);
          // at most two generations of an id wait at once, so random losses never put an id
          // out of use
          if (tx_line == hold_line || hold_line == HOLD_ALL) begin
            a.due = NEVER;
            roll = 100;
          end else if (waiting_gens(tx_id) >= 2) begin
            roll = 100;
          end
          if (roll < ack_err_pct) begin
            a.err = 1'b1;
          end else if (roll < ack_err_pct + ack_late_pct) begin
            // the line fails at its third tick, and its acknowledgment counts once more
            a.due = cycle + longint'((BLK_TIMEOUT_TICKS + 1) * tick_cycles);
            lines_acked_late++;
            exp_mesh++;
          end else if (roll < ack_err_pct + ack_late_pct + ack_drop_pct) begin
            a.due = NEVER;
          end
          if (roll < ack_err_pct + ack_late_pct + ack_drop_pct && cmds.size() != 0) begin
            cmds[0].exp_err = 1'b1;
            exp_mesh++;
          end
          tx_waiting[a.id[3:0]][a.gen] = 1'b1;
          acks.push_back(a);
        end
      end
      ack_valid <= 1'b0;
      foreach (acks[i]) begin
        if (acks[i].due <= cycle) begin
          ack_valid <= 1'b1;
          ack_id <= TID_W'(acks[i].id);
          ack_gen <= GEN_W'(acks[i].gen);
          ack_err <= acks[i].err;
          tx_waiting[acks[i].id[3:0]][acks[i].gen] = 1'b0;
          acks.delete(i);
          break;
        end
      end
      tx_ready <= ($urandom_range(0, 99) < tx_ready_pct);
    end
  end

  // the oldest held acknowledgment goes out now
  task automatic release_held(bit err);
    foreach (acks[i]) begin
      if (acks[i].due == NEVER) begin
        acks[i].due = cycle;
        acks[i].err = err;
        return;
      end
    end
    fail("no held acknowledgment");
  endtask

  function automatic int held_acks();
    int n;
    n = 0;
    foreach (acks[i]) begin
      if (acks[i].due == NEVER) n++;
    end
    return n;
  endfunction

  function automatic bit all_slots_waiting();
    for (int id = 0; id < 16; id++) begin
      if (waiting_gens(id) < GENS) return 1'b0;
    end
    return 1'b1;
  endfunction

  // mesh interface side: incoming line writes from other clusters
  typedef struct {
    int line;
    bit refused;
    logic [7:0][63:0] words;
    logic [7:0] poison;
  } rx_line_t;

  rx_line_t rx_todo[$];
  rx_line_t rx_wait[$];
  int rx_flit_idx = 0;
  int rx_done_count = 0;
  int rx_gap_pct = 30;

  function automatic flit_t rx_make_flit(rx_line_t l, int k);
    flit_t f;
    f = '0;
    f.vc = VC_REQ0;
    if (k == 0) begin
      pkt_line_t h;
      h = '0;
      h.head.kind = PKT_LINE;
      h.head.src = PEER;
      h.line = line_t'(l.line);
      f.head = 1'b1;
      f.data = h;
    end else begin
      for (int h = 0; h < 2; h++) begin
        f.poison[h] = l.poison[(k-1)*2+h];
        f.data[h*64+:64] = l.poison[(k-1)*2+h] ? '0 : l.words[(k-1)*2+h];
      end
      f.tail = (k == LINE_DATA_FLITS);
    end
    return f;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      rx_valid <= 1'b0;
      rx_flit_idx = 0;
      rx_wait.delete();
    end else begin
      if (rx_valid && rx_ready) begin
        if (rx_flit_idx == 0) begin
          rx_wait.push_back(rx_todo[0]);
        end
        rx_flit_idx++;
        if (rx_flit_idx == LINE_DATA_FLITS + 1) begin
          rx_flit_idx = 0;
          void'(rx_todo.pop_front());
        end
        rx_valid <= 1'b0;
      end
      if ((!rx_valid || rx_ready) && rx_todo.size() != 0 && $urandom_range(0, 99) >= rx_gap_pct) begin
        rx_valid <= 1'b1;
        rx_flit <= rx_make_flit(rx_todo[0], rx_flit_idx);
      end
      if (rx_done_valid) begin
        if (rx_wait.size() == 0) begin
          fail("incoming line write done with none open");
        end else begin
          rx_line_t l;
          l = rx_wait.pop_front();
          rx_done_count++;
          check(rx_done_err == l.refused, $sformatf("incoming line %0h done err %0b", l.line,
                                                     rx_done_err));
          if (!l.refused) begin
            for (int r = 0; r < 2; r++) begin
              beat_t row;
              row = bank_row(l.line * 2 + r);
              for (int w = 0; w < 4; w++) begin
                check(row[w*CW_W+:CW_W] == encode(l.poison[r*4+w] ? '0 : l.words[r*4+w],
                                                  l.poison[r*4+w]),
                      $sformatf("incoming line %0h word %0d written wrong", l.line, r * 4 + w));
              end
            end
          end else begin
            check(!bank.exists(l.line * 2), "refused line write reached the bank");
          end
        end
      end
    end
  end

  task automatic queue_rx(int count);
    for (int i = 0; i < count; i++) begin
      rx_line_t l;
      l.refused = ($urandom_range(0, 9) == 0);
      l.line = l.refused ? int'(MEM_SIZE >> 6) + $urandom_range(0, 4095)
                         : RX_LINE_BASE + $urandom_range(0, RX_LINES - 1);
      for (int w = 0; w < 8; w++) begin
        l.words[w] = rand64();
      end
      l.poison = ($urandom_range(0, 3) == 0) ? 8'(1 << $urandom_range(0, 7)) : 8'h00;
      rx_todo.push_back(l);
    end
  endtask

  // command driver
  int src_cursor = 0;
  int dst_cursor = 0;

  task automatic make_source(int index, int local_block, int faults);
    for (int r = 0; r < 32; r++) begin
      beat_t row;
      for (int w = 0; w < 4; w++) begin
        logic [63:0] d;
        d = rand64();
        exp_words[index%MAX_CMDS][r*4+w] = d;
        exp_bad[index%MAX_CMDS][r*4+w] = 1'b0;
        row[w*CW_W+:CW_W] = encode(d, 1'b0);
      end
      bank[local_block * 32 + r] = row;
    end
    for (int f = 0; f < faults; f++) begin
      int w;
      int r;
      int kind;
      beat_t row;
      cw_t cw;
      w = $urandom_range(0, BLOCK_WORDS - 1);
      r = w / 4;
      row = bank[local_block * 32 + r];
      cw = row[(w%4)*CW_W+:CW_W];
      if (exp_bad[index%MAX_CMDS][w] || cw != encode(exp_words[index%MAX_CMDS][w], 1'b0)) begin
        continue;
      end
      kind = $urandom_range(0, 2);
      case (kind)
        0: begin
          cw[$urandom_range(0, CW_W - 1)] ^= 1'b1;
          exp_corrected++;
        end
        1: begin
          int a;
          int b;
          cw_t bad;
          // two flips whose syndrome is the poison pattern would read as poison
          do begin
            a = $urandom_range(0, CW_W - 1);
            b = (a + 1 + $urandom_range(0, CW_W - 2)) % CW_W;
            bad = cw;
            bad[a] ^= 1'b1;
            bad[b] ^= 1'b1;
          end while ((encode(bad[63:0], 1'b0) ^ bad) == {8'hFF, 64'h0});
          cw = bad;
          exp_bad[index%MAX_CMDS][w] = 1'b1;
          exp_uncorrected++;
        end
        default: begin
          cw = encode(cw[63:0], 1'b1);
          exp_bad[index%MAX_CMDS][w] = 1'b1;
        end
      endcase
      row[(w%4)*CW_W+:CW_W] = cw;
      bank[local_block * 32 + r] = row;
    end
  endtask

  task automatic issue(blk_kind_e kind, int faults, bit now = 1'b0, int local_block = -1,
                       longint far_addr = -1);
    cmd_rec_t c;
    blk_cmd_t bits;
    c.index = issued;
    c.kind = kind;
    c.exp_err = 1'b0;
    c.data_unknown = 1'b0;
    c.timed = 1'b0;
    c.dest_block = 0;
    bits = '0;
    bits.kind = kind;
    if (kind == BLK_AXI_TO_BANK) begin
      c.local_block = DST_BASE + dst_cursor;
      dst_cursor = (dst_cursor + 1) % DST_BLOCKS;
      c.far_addr = {16'h0001, 22'($urandom()), 10'h000};
      if (local_block >= 0) c.local_block = local_block;
      if (far_addr >= 0) c.far_addr = far_addr;
    end else begin
      c.local_block = src_cursor;
      src_cursor = (src_cursor + 1) % SRC_BLOCKS;
      if (local_block >= 0) c.local_block = local_block;
      make_source(issued, c.local_block, faults);
      for (int w = 0; w < BLOCK_WORDS; w++) begin
        if (exp_bad[issued%MAX_CMDS][w]) begin
          c.exp_err = 1'b1;
        end
      end
      if (kind == BLK_BANK_TO_AXI) begin
        c.far_addr = (far_addr >= 0) ? far_addr : {16'h0002, 22'($urandom()), 10'h000};
      end else begin
        c.dest_block = $urandom_range(0, 2047);
        c.far_addr = 64'(REMOTE_BASE) | (64'(PEER) << CLUSTER_LSB) | (64'(c.dest_block) << 10);
      end
    end
    bits.local_block = BLK_LOCAL_W'(c.local_block);
    bits.far_addr = BLK_FAR_W'(c.far_addr);
    c.issued_at = cycle;
    cmds.push_back(c);
    issued++;
    if (!now) begin
      @(negedge clk);
    end
    while (!cmd_ready) begin
      @(negedge clk);
    end
    cmd_valid = 1'b1;
    cmd = bits;
    @(negedge clk);
    cmd_valid = 1'b0;
  endtask

  // AXI contents before each bank-to-AXI4 move, to check the bytes left alone
  function automatic bit check_to_axi(cmd_rec_t c);
    bit ok;
    ok = 1'b1;
    for (int w = 0; w < BLOCK_WORDS; w++) begin
      logic [63:0] got;
      for (int k = 0; k < 8; k++) begin
        got[k*8+:8] = axi_byte(c.far_addr + longint'(w * 8 + k));
      end
      if (exp_bad[c.index%MAX_CMDS][w]) begin
        for (int k = 0; k < 8; k++) begin
          if (axi_mem.exists(c.far_addr + longint'(w * 8 + k))) begin
            ok = 1'b0;
          end
        end
      end else if (got != exp_words[c.index%MAX_CMDS][w]) begin
        ok = 1'b0;
      end
    end
    return ok;
  endfunction

  function automatic bit check_from_axi(cmd_rec_t c, output int poisoned);
    bit ok;
    ok = 1'b1;
    poisoned = 0;
    for (int r = 0; r < 32; r++) begin
      beat_t row;
      row = bank_row(c.local_block * 32 + r);
      for (int w = 0; w < 4; w++) begin
        logic [63:0] d;
        cw_t cw;
        for (int k = 0; k < 8; k++) begin
          d[k*8+:8] = axi_byte(c.far_addr + longint'(r * 32 + w * 8 + k));
        end
        cw = row[w*CW_W+:CW_W];
        if (cw == encode('0, 1'b1)) begin
          poisoned++;
        end else if (cw != encode(d, 1'b0)) begin
          ok = 1'b0;
        end
      end
    end
    return ok;
  endfunction

  // completions, in order
  always @(posedge clk) begin
    if (rst_n && done_valid) begin
      if (cmds.size() == 0) begin
        fail("completion with no command");
      end else begin
        cmd_rec_t c;
        c = cmds.pop_front();
        completed++;
        if (done_err) begin
          completed_err++;
        end
        check(done_err == c.exp_err, $sformatf("command %0d kind %0d ended err %0b, expected %0b",
                                               c.index, c.kind, done_err, c.exp_err));
        // a command that waits on the fabric ends within the timeout of its last handshake
        if (c.timed) begin
          longint since;
          since = c.issued_at;
          if (last_done > since) since = last_done;
          if (last_handshake > since) since = last_handshake;
          check(cycle - since <= TIMEOUT_LIMIT,
                $sformatf("command %0d ended %0d cycles after its last handshake", c.index,
                          cycle - since));
          timeouts_seen++;
        end
        last_done = cycle;
        if (!c.data_unknown) begin
          if (c.kind == BLK_BANK_TO_AXI) begin
            check(check_to_axi(c), $sformatf("command %0d: AXI4 memory differs", c.index));
          end else if (c.kind == BLK_AXI_TO_BANK) begin
            int poisoned;
            check(check_from_axi(c, poisoned), $sformatf("command %0d: bank rows differ", c.index));
            check((poisoned != 0) == c.exp_err,
                  $sformatf("command %0d: %0d poisoned words", c.index, poisoned));
          end
        end
      end
    end
  end

  task automatic wait_quiet(int limit, string what);
    int n;
    n = 0;
    while ((cmds.size() != 0 || rx_todo.size() != 0 || rx_wait.size() != 0 || !engine_idle
            || acks_due() != 0) && n < limit) begin
      @(negedge clk);
      n++;
    end
    if (n >= limit) begin
      fail($sformatf("%s did not finish: %0d commands, %0d line writes open", what, cmds.size(),
                     rx_todo.size() + rx_wait.size()));
    end
  endtask

  task automatic check_counts(string phase);
    repeat (80) @(negedge clk);
    if (counts_exact) begin
      check(seen_axi == exp_axi, $sformatf("%s: ERR_AXI events %0d, expected %0d", phase, seen_axi,
                                           exp_axi));
      check(seen_mesh == exp_mesh, $sformatf("%s: ERR_MESH events %0d, expected %0d", phase,
                                             seen_mesh, exp_mesh));
      check(seen_corrected == exp_corrected, $sformatf("%s: corrected %0d, expected %0d", phase,
                                                       seen_corrected, exp_corrected));
      check(seen_uncorrected == exp_uncorrected,
            $sformatf("%s: uncorrected %0d, expected %0d", phase, seen_uncorrected,
                      exp_uncorrected));
    end
    $display("%s: %0d commands done (%0d with error), AXI errors %0d, mesh errors %0d, ECC %0d/%0d",
             phase, completed, completed_err, seen_axi, seen_mesh, seen_corrected,
             seen_uncorrected);
  endtask

  task automatic clear_counts();
    @(negedge clk);
    exp_axi = seen_axi;
    exp_mesh = seen_mesh;
    exp_corrected = seen_corrected;
    exp_uncorrected = seen_uncorrected;
    counts_exact = 1'b1;
  endtask

  task automatic random_mix(int count, int fault_max);
    for (int i = 0; i < count; i++) begin
      int roll;
      roll = $urandom_range(0, 2);
      issue(blk_kind_e'(roll), (fault_max == 0 || $urandom_range(0, 1) == 0) ? 0
                                : $urandom_range(1, fault_max));
      if ($urandom_range(0, 3) == 0) begin
        queue_rx($urandom_range(1, 4));
      end
    end
  endtask

  // the queue holds four commands, the fifth waits for ready
  task automatic queue_full();
    int queued;
    wait_quiet(400000, "moves before the full queue");
    axi_ready_pct = 0;
    for (int i = 0; i < 4; i++) begin
      issue(BLK_BANK_TO_AXI, 0);
    end
    @(negedge clk);
    check(!cmd_ready, "queue of four commands still ready");
    queued = cmds.size();
    check(queued == 4, $sformatf("%0d commands open", queued));
    axi_ready_pct = 70;
  endtask

  task automatic expect_timeout();
    cmds[cmds.size()-1].exp_err = 1'b1;
    cmds[cmds.size()-1].data_unknown = 1'b1;
    cmds[cmds.size()-1].timed = 1'b1;
    exp_axi++;
  endtask

  task automatic wait_done(longint limit, string what);
    longint n;
    n = 0;
    while (cmds.size() != 0 && n < limit) begin
      @(negedge clk);
      n++;
    end
    check(cmds.size() == 0, $sformatf("%s: %0d commands still open", what, cmds.size()));
  endtask

  // answers to the bursts of a timed-out command come late, and those that can carry an error do
  task automatic release_late(int owner);
    foreach (b_list[i]) begin
      if (b_list[i].owner == owner) begin
        b_list[i].resp = SLVERR;
        b_list[i].due = cycle + 60;
      end
    end
    foreach (aw_q[i]) begin
      if (aw_q[i].owner == owner) aw_q[i].resp = SLVERR;
    end
    foreach (r_list[i]) begin
      if (r_list[i].owner == owner) begin
        r_list[i].resp = SLVERR;
        r_list[i].bad_from = r_list[i].beats;
        r_list[i].due = cycle + 60;
      end
    end
    hold_ch = HOLD_NONE;
    hold_on = 1'b0;
  endtask

  function automatic beat_t axi_row(longint far_addr, int r);
    beat_t row;
    for (int w = 0; w < 4; w++) begin
      logic [63:0] d;
      for (int k = 0; k < 8; k++) begin
        d[k*8+:8] = axi_byte(far_addr + longint'(r * 32 + w * 8 + k));
      end
      row[w*CW_W+:CW_W] = encode(d, 1'b0);
    end
    return row;
  endfunction

  // One channel is held part-way through a burst. The command must fail within the timeout,
  // the late answers must change no bank and no status, and a new command to the same block,
  // whose bursts queue behind the late ones on the same IDs, must leave its own data.
  task automatic timeout_case(hold_e ch, int after);
    blk_kind_e kind;
    cmd_rec_t old_cmd;
    cmd_rec_t new_cmd;
    beat_t old_rows[32];
    beat_t at_done[32];
    longint since;
    int errors_before;
    kind = (ch == HOLD_AR || ch == HOLD_R) ? BLK_AXI_TO_BANK : BLK_BANK_TO_AXI;
    wait_quiet(400000, "moves before a held channel");
    errors_before = seen_axi;
    hold_seen = 0;
    hold_after = after;
    hold_ch = ch;
    issue(kind, 0);
    expect_timeout();
    old_cmd = cmds[cmds.size()-1];
    for (int r = 0; r < 32; r++) begin
      old_rows[r] = bank_row(old_cmd.local_block * 32 + r);
    end
    wait_done(4 * TIMEOUT_LIMIT + 4000, $sformatf("held channel %0d", ch));
    zero_owner = old_cmd.index;
    zero_beats = 0;
    offered_beats = 0;
    check(hold_on, $sformatf("channel %0d was never held", ch));
    since = (last_engine_handshake > old_cmd.issued_at) ? last_engine_handshake
                                                         : old_cmd.issued_at;
    check(last_done - since >= longint'((BLK_AXI_TIMEOUT_TICKS - 1) * TICK_CYCLES),
          $sformatf("held channel %0d: timed out %0d cycles after the last handshake", ch,
                    last_done - since));

    // rows are old or new, and stay so while the late beats arrive with other data
    for (int r = 0; r < 32; r++) begin
      at_done[r] = bank_row(old_cmd.local_block * 32 + r);
      if (kind == BLK_AXI_TO_BANK) begin
        check(at_done[r] == old_rows[r] || at_done[r] == axi_row(old_cmd.far_addr, r),
              $sformatf("held channel %0d: row %0d is neither old nor new", ch, r));
      end
    end
    if (kind == BLK_AXI_TO_BANK) begin
      for (int b = 0; b < 1024; b++) begin
        axi_mem[old_cmd.far_addr+longint'(b)] = 8'($urandom());
      end
    end
    release_late(old_cmd.index);

    issue(kind, 0, 1'b0, old_cmd.local_block, old_cmd.far_addr);
    new_cmd = cmds[cmds.size()-1];
    wait_quiet(40000, $sformatf("the command after held channel %0d", ch));
    check(iso_idle, "isolation stage still holds bursts after the late answers");
    if (kind == BLK_BANK_TO_AXI) begin
      check(check_to_axi(new_cmd), $sformatf("held channel %0d: a late write overtook", ch));
    end else begin
      int poisoned;
      check(check_from_axi(new_cmd, poisoned) && poisoned == 0,
            $sformatf("held channel %0d: a late read beat reached the banks", ch));
    end
    check_counts($sformatf("held channel %0d", ch));
    check(seen_axi == errors_before + 1, "late answers were counted");
    if (ch == HOLD_W) begin
      check(zero_beats != 0, "no beat was left to send after the held write data");
    end
    zero_owner = -1;
  endtask

  // a fabric that stops answering: every command ends in error, then a fabric reset clears it
  task automatic never_answers(hold_e ch, int count);
    blk_kind_e kind;
    kind = (ch == HOLD_AR || ch == HOLD_R) ? BLK_AXI_TO_BANK : BLK_BANK_TO_AXI;
    wait_quiet(400000, "moves before a silent fabric");
    hold_seen = 0;
    hold_after = 0;
    hold_ch = ch;
    for (int i = 0; i < count; i++) begin
      issue(kind, 0);
      expect_timeout();
    end
    wait_done(longint'(count) * TIMEOUT_LIMIT + 4000, $sformatf("silent channel %0d", ch));
    check_counts($sformatf("silent channel %0d", ch));
    hold_ch = HOLD_NONE;
    hold_on = 1'b0;
    axi_rst_n = 1'b0;
    repeat (4) @(negedge clk);
    axi_rst_n = 1'b1;
    wait_quiet(40000, "the fabric reset after a silent fabric");
    check(iso_idle, "isolation stage still holds bursts after the fabric reset");
    issue(kind, 0);
    wait_quiet(40000, "a command after a silent fabric");
    check_counts($sformatf("after silent channel %0d", ch));
  endtask

  task automatic expect_mesh_failure();
    cmds[cmds.size()-1].exp_err = 1'b1;
    exp_mesh++;
  endtask

  // The first move's acknowledgment of its last line comes twelve ticks after that line failed,
  // while the second move's last line waits, normally in the same slot. It must not complete
  // that line, which ends on its own error acknowledgment.
  task automatic late_ack_case();
    int n;
    int first_id;
    wait_quiet(400000, "moves before the late acknowledgment");
    clear_counts();
    tick_cycles = 32;
    hold_line = 15;
    issue(BLK_BANK_TO_REMOTE, 0);
    expect_mesh_failure();
    wait_done(40000, "the move whose last line is not acknowledged");
    first_id = tx_id;
    repeat (12 * tick_cycles) @(negedge clk);

    issue(BLK_BANK_TO_REMOTE, 0);
    expect_mesh_failure();
    n = 0;
    while (held_acks() < 2 && n < 40000) begin
      @(negedge clk);
      n++;
    end
    check(held_acks() == 2, "the second move never sent its last line");
    $display("late acknowledgment: last lines sent in slots %0d and %0d", first_id, tx_id);
    hold_line = -1;
    release_held(1'b0);
    exp_mesh++;
    // every other line has its acknowledgment by now, and the waiting one is short of its timeout
    repeat (40) @(negedge clk);
    check(cmds.size() == 1, "the second move completed on the first move's acknowledgment");
    release_held(1'b1);
    wait_done(40000, "the second move");
    wait_quiet(40000, "the late acknowledgment");
    check_counts("late acknowledgment");
    tick_cycles = TICK_CYCLES;
  endtask

  // Moves whose acknowledgments are all lost leave every generation of every slot stale. The
  // next move must end at once in error without a line write. With one generation back, a move
  // whose first line is lost again must drop the lines it cannot send, and one that is
  // acknowledged must pass through that one slot.
  task automatic dead_slots_case();
    int moves;
    int sent;
    wait_quiet(400000, "moves before the dead slots");
    clear_counts();
    tick_cycles = 32;
    hold_line = HOLD_ALL;
    moves = 0;
    while (!all_slots_waiting() && moves < 2 * GENS) begin
      issue(BLK_BANK_TO_REMOTE, 0);
      expect_mesh_failure();
      exp_mesh += 15;
      wait_done(40000, $sformatf("move %0d with every acknowledgment lost", moves));
      moves++;
    end
    check(moves == GENS, $sformatf("%0d moves to put every slot out of use", moves));

    sent = lines_sent;
    issue(BLK_BANK_TO_REMOTE, 0);
    expect_mesh_failure();
    wait_done(8, "a move with every slot out of use");
    check(lines_sent == sent, "a move with every slot out of use sent line writes");

    release_held(1'b0);
    exp_mesh++;
    hold_line = 0;
    repeat (4) @(negedge clk);
    issue(BLK_BANK_TO_REMOTE, 0);
    expect_mesh_failure();
    exp_mesh += 15;
    wait_done(40000, "a move that runs out of slots");
    check(lines_sent == sent + 1, $sformatf("%0d line writes sent with one slot in use",
                                            lines_sent - sent));

    release_held(1'b0);
    exp_mesh++;
    hold_line = -1;
    repeat (4) @(negedge clk);
    issue(BLK_BANK_TO_REMOTE, 0);
    wait_done(40000, "a move through one slot");
    while (held_acks() != 0) begin
      release_held(1'b0);
      exp_mesh++;
      @(negedge clk);
    end
    wait_quiet(40000, "the dead slots");
    check_counts("dead slots");
    tick_cycles = TICK_CYCLES;
  endtask

  // a reset while bursts are open: cluster reset of the engine, or fabric reset alone
  task automatic reset_during(blk_kind_e kind, bit cluster, int when);
    int n;
    issue(kind, 0);
    n = 0;
    while (n < 2000) begin
      @(negedge clk);
      n++;
      if (kind == BLK_AXI_TO_BANK && axi_bursts_read != 0 && rvalid && n >= when) break;
      if (kind == BLK_BANK_TO_AXI && wvalid && n >= when) break;
    end
    if (cluster) begin
      rst_n = 1'b0;
      cmds.delete();
      counts_exact = 1'b0;
      repeat (4) @(negedge clk);
      rst_n = 1'b1;
      // a command in the first cycle after the reset
      issue(kind == BLK_AXI_TO_BANK ? BLK_BANK_TO_AXI : BLK_AXI_TO_BANK, 0, 1'b1);
    end else begin
      axi_rst_n = 1'b0;
      cmds[0].exp_err = 1'b1;
      cmds[0].data_unknown = 1'b1;
      counts_exact = 1'b0;
      repeat (4) @(negedge clk);
      axi_rst_n = 1'b1;
      issue(kind, 0, 1'b1);
    end
    wait_quiet(40000, cluster ? "cluster reset" : "fabric reset");
    check(iso_idle, "isolation stage still holds bursts after the reset");
  endtask

  initial begin
    cmd_valid = 1'b0;
    cmd = '0;
    acks.delete();
    repeat (4) @(negedge clk);
    axi_rst_n = 1'b1;
    @(negedge clk);
    rst_n = 1'b1;

    // clean moves of every kind with backpressure everywhere
    random_mix(24, 0);
    wait_quiet(200000, "clean moves");
    check_counts("clean");

    // ECC faults in the source, AXI error responses, mesh error acknowledgments
    b_err_pct = 15;
    r_err_pct = 15;
    ack_err_pct = 5;
    random_mix(60, 3);
    queue_rx(20);
    wait_quiet(400000, "faulty moves");
    check_counts("faults");

    // a late acknowledgment of a slot in use again, and slots with every generation lost
    b_err_pct = 0;
    r_err_pct = 0;
    ack_err_pct = 0;
    late_ack_case();
    dead_slots_case();

    // lost and late acknowledgments time out, and a late one frees its generation
    ack_drop_pct = 8;
    ack_late_pct = 8;
    for (int i = 0; i < 6; i++) begin
      issue(BLK_BANK_TO_REMOTE, 0);
    end
    wait_quiet(400000, "timeouts");
    check_counts("timeouts");
    ack_drop_pct = 0;
    ack_late_pct = 0;

    // a mesh interface that takes no head: every line of the move fails
    wait_quiet(40000, "moves before the stalled mesh");
    tx_ready_pct = 0;
    issue(BLK_BANK_TO_REMOTE, 0);
    cmds[0].exp_err = 1'b1;
    exp_mesh += 16;
    wait_quiet(40000, "a move into a stalled mesh");
    tx_ready_pct = 70;
    check_counts("stalled mesh");

    // heavy backpressure, out-of-order answers and a full queue
    mreq_ready_pct = 30;
    tx_ready_pct = 25;
    axi_ready_pct = 30;
    axi_delay_max = 60;
    random_mix(12, 1);
    queue_full();
    wait_quiet(400000, "backpressure");
    check_counts("backpressure");
    mreq_ready_pct = 75;
    tx_ready_pct = 70;
    axi_ready_pct = 70;
    axi_delay_max = 24;

    // each channel held part-way through a burst, then a fabric that never answers
    timeout_case(HOLD_AW, 2);
    timeout_case(HOLD_W, 21);
    timeout_case(HOLD_B, 1);
    timeout_case(HOLD_AR, 2);
    timeout_case(HOLD_R, 20);
    // one timed-out command owes its answers when the fabric resets: the next command on the
    // same IDs must take its own answers
    never_answers(HOLD_B, 1);
    never_answers(HOLD_R, 1);
    never_answers(HOLD_B, 6);
    never_answers(HOLD_R, 6);
    never_answers(HOLD_AW, 3);
    never_answers(HOLD_W, 3);
    $display("timeouts of the fabric: %0d commands", timeouts_seen);

    // resets in the middle of read and write bursts
    reset_during(BLK_AXI_TO_BANK, 1'b1, 5);
    reset_during(BLK_BANK_TO_AXI, 1'b1, 9);
    reset_during(BLK_AXI_TO_BANK, 1'b0, 7);
    reset_during(BLK_BANK_TO_AXI, 1'b0, 3);
    clear_counts();
    random_mix(16, 2);
    wait_quiet(200000, "after the resets");
    check_counts("after resets");

    $display("block: %0d checks, %0d commands, %0d line writes sent, %0d received", checks,
             completed, lines_sent, rx_done_count);
    if (errors == 0) begin
      $display("PASS block");
    end else begin
      $display("FAIL block");
      $fatal(1);
    end
    $finish;
  end

  initial begin
    #50000000;
    $display("FAIL block: watchdog");
    $fatal(1);
  end

endmodule
