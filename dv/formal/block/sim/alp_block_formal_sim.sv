module alp_block_formal_sim
  import alp_pkg::*, alp_cfg_pkg::*;
#(
  parameter int unsigned CYCLES = 20000,
  parameter bit TICKS = 1'b1
);

  logic                       clk;
  logic                       rst_n;
  logic                       cmd_valid;
  logic [63:0]                cmd;
  logic                       tick;
  logic                       mreq_ready;
  logic                       mrsp_valid;
  logic [MREQ_ID_W-1:0]       mrsp_id;
  beat_t                      mrsp_data;
  logic                       awready;
  logic                       wready;
  logic                       bvalid;
  logic [AXI_ID_W-1:0]        bid;
  logic [1:0]                 bresp;
  logic                       arready;
  logic                       rvalid;
  logic [AXI_ID_W-1:0]        rid;
  logic [AXI_DATA_W-1:0]      rdata;
  logic [1:0]                 rresp;
  logic                       tx_ready;
  logic                       ack_valid;
  logic [TID_W-1:0]           ack_id;
  logic                       ack_err;

  alp_block_formal #(
    .TICKS(TICKS)
  ) u_harness (
    .i_clk(clk),
    .i_rst_n(rst_n),
    .i_cmd_valid(cmd_valid),
    .i_cmd(cmd),
    .i_tick(tick),
    .i_mreq_ready(mreq_ready),
    .i_mrsp_valid(mrsp_valid),
    .i_mrsp_id(mrsp_id),
    .i_mrsp_data(mrsp_data),
    .i_awready(awready),
    .i_wready(wready),
    .i_bvalid(bvalid),
    .i_bid(bid),
    .i_bresp(bresp),
    .i_arready(arready),
    .i_rvalid(rvalid),
    .i_rid(rid),
    .i_rdata(rdata),
    .i_rresp(rresp),
    .i_tx_ready(tx_ready),
    .i_ack_valid(ack_valid),
    .i_ack_id(ack_id),
    .i_ack_err(ack_err)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  int axi_pct;
  int cmd_pct;
  int tick_pct;

  // the harness state below is from the last edge, as the assumptions read it
  task automatic drive();
    blk_cmd_t c;
    int oldest;
    int ids[$];

    c = '0;
    c.kind = TICKS ? blk_kind_e'($urandom_range(0, 3)) : BLK_BANK_TO_AXI;
    c.local_block = BLK_LOCAL_W'($urandom_range(0, 15));
    c.far_addr = {16'h0, $urandom, 10'h0};
    cmd = c;
    cmd_valid = u_harness.cmd_ready && ($urandom_range(0, 99) < cmd_pct);
    tick = ($urandom_range(0, 99) < tick_pct);

    mreq_ready = ($urandom_range(0, 1) == 0)
                 || (u_harness.stall_r >= (u_harness.AGE_W)'(u_harness.READY_MAX - 1));
    oldest = -1;
    for (int m = 0; m < u_harness.MIDS; m++) begin
      if (u_harness.mem_open_r[m] && (oldest < 0 || u_harness.mem_age_r[m] > u_harness.mem_age_r[oldest])) begin
        oldest = m;
      end
    end
    mrsp_valid = (oldest >= 0) && (($urandom_range(0, 1) == 0)
                                   || u_harness.mem_age_r[oldest] >= (u_harness.AGE_W)'(u_harness.RSP_MAX - 1));
    mrsp_id = MREQ_ID_W'((oldest < 0) ? 0 : oldest);
    mrsp_data = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom};

    awready = ($urandom_range(0, 99) < axi_pct);
    wready = ($urandom_range(0, 99) < axi_pct)
             && (u_harness.aw_count_r != '0 || (u_harness.awvalid && awready));
    arready = ($urandom_range(0, 99) < axi_pct);
    ids.delete();
    for (int k = 0; k < u_harness.IDS; k++) if (u_harness.b_owed_r[k] != '0) ids.push_back(k);
    bvalid = (ids.size() != 0) && ($urandom_range(0, 99) < axi_pct);
    bid = AXI_ID_W'((ids.size() != 0) ? ids[$urandom_range(0, ids.size() - 1)] : 0);
    bresp = ($urandom_range(0, 19) == 0) ? 2'b10 : 2'b00;
    ids.delete();
    for (int k = 0; k < u_harness.IDS; k++) if (u_harness.r_open_r[k] != '0) ids.push_back(k);
    rvalid = (ids.size() != 0) && u_harness.rready && ($urandom_range(0, 99) < axi_pct);
    rid = AXI_ID_W'((ids.size() != 0) ? ids[$urandom_range(0, ids.size() - 1)] : 0);
    rdata = {$urandom, $urandom, $urandom, $urandom};
    rresp = ($urandom_range(0, 19) == 0) ? 2'b10 : 2'b00;

    tx_ready = ($urandom_range(0, 99) < axi_pct);
    ack_valid = ($urandom_range(0, 3) == 0);
    ack_id = TID_W'($urandom_range(0, 15));
    ack_err = ($urandom_range(0, 9) == 0);
  endtask

  initial begin
    rst_n = 1'b0;
    cmd_valid = 1'b0;
    cmd = '0;
    tick = 1'b0;
    mreq_ready = 1'b0;
    mrsp_valid = 1'b0;
    mrsp_id = '0;
    mrsp_data = '0;
    awready = 1'b0;
    wready = 1'b0;
    bvalid = 1'b0;
    bid = '0;
    bresp = '0;
    arready = 1'b0;
    rvalid = 1'b0;
    rid = '0;
    rdata = '0;
    rresp = '0;
    tx_ready = 1'b0;
    ack_valid = 1'b0;
    ack_id = '0;
    ack_err = 1'b0;
    repeat (3) @(negedge clk);
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      // a fabric that stops now and then, so that commands time out
      if (cycle % 250 == 0) begin
        axi_pct = ($urandom_range(0, 3) == 0) ? 0 : $urandom_range(30, 100);
        cmd_pct = $urandom_range(5, 60);
        tick_pct = $urandom_range(2, 30);
      end
      rst_n = ($urandom_range(0, 2999) != 0);
      drive();
      @(negedge clk);
    end
    finish_run();
  end

  // exercise counts
  int unsigned n_done;
  int unsigned n_open;
  int unsigned n_aw_wait;
  int unsigned n_w_wait;
  int unsigned n_ar_wait;
  int unsigned n_reads;
  int unsigned n_quiet;
  int unsigned n_reset;

  always @(posedge clk) begin
    if (u_harness.checking) begin
      if (u_harness.done_valid) n_done++;
      if (u_harness.open_r != '0) n_open++;
      if (u_harness.aw_wait_r) n_aw_wait++;
      if (u_harness.w_wait_r) n_w_wait++;
      if (u_harness.ar_wait_r) n_ar_wait++;
      if (u_harness.mreq_fire && !u_harness.mreq.we) n_reads++;
      if (u_harness.quiet_ticks_r == 2'd3) n_quiet++;
    end
    if (!rst_n) n_reset++;
  end

  task automatic need(string name, int unsigned count);
    if (count == 0) $error("%s was never exercised", name);
    $display("  %s: %0d", name, count);
  endtask

  task automatic finish_run();
    bit ok;
    $display("block engine, ticks %0d, %0d cycles", TICKS, CYCLES);
    need("a_done_once (completions)", n_done);
    need("a_open_bounded (commands open)", n_open);
    need("a_aw_hold (AW waiting)", n_aw_wait);
    need("a_w_hold (W waiting)", n_w_wait);
    need("reset after start", n_reset);
    ok = (n_done != 0) && (n_open != 0) && (n_aw_wait != 0) && (n_w_wait != 0) && (n_reset != 0);
    if (TICKS) begin
      need("a_ar_hold (AR waiting)", n_ar_wait);
      need("a_timeout_ends (three quiet ticks)", n_quiet);
      ok = ok && (n_ar_wait != 0) && (n_quiet != 0);
    end else begin
      need("a_slot_free (bank reads)", n_reads);
      ok = ok && (n_reads != 0);
    end
    if (ok) $display("PASS block_formal");
    else $display("FAIL block_formal");
    $finish;
  endtask

endmodule
