module alp_axi_iso_tb
  import alp_pkg::*;
;

  localparam logic [1:0] OKAY = 2'b00;
  localparam logic [1:0] SLVERR = 2'b10;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic axi_rst_n = 1'b0;

  always #5 clk = ~clk;

  // block engine side
  logic be_awvalid;
  logic be_awready;
  logic [AXI_ID_W-1:0] be_awid;
  logic [AXI_ADDR_W-1:0] be_awaddr;
  logic [7:0] be_awlen;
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
  logic be_rvalid;
  logic be_rready;
  logic [AXI_ID_W-1:0] be_rid;
  logic [AXI_DATA_W-1:0] be_rdata;
  logic [1:0] be_rresp;
  logic be_rlast;

  // fabric side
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
  logic idle;

  alp_axi_iso_master u_iso (
    .i_clk(clk),
    .i_axi_rst_n(axi_rst_n),
    .i_rst_n(rst_n),
    .i_be_awvalid(be_awvalid),
    .o_be_awready(be_awready),
    .i_be_awid(be_awid),
    .i_be_awaddr(be_awaddr),
    .i_be_awlen(be_awlen),
    .i_be_awsize(3'd4),
    .i_be_awburst(2'b01),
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
    .i_be_arsize(3'd4),
    .i_be_arburst(2'b01),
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
    .o_idle(idle)
  );

  int errors = 0;
  int checks = 0;

  task automatic check(input logic ok, input string msg);
    checks++;
    if (!ok) begin
      errors++;
      if (errors <= 20) begin
        $display("FAIL t=%0t %s", $time, msg);
      end
    end
  endtask

  // fabric memory model: checks burst framing and answers after random delays
  int aw_len_q[$];
  int aw_id_q[$];
  int w_beat;
  int b_id_q[$];
  int ar_id_q[$];
  int ar_len_q[$];
  longint ar_addr_q[$];
  int r_beat;
  int fabric_w_beats;
  int fabric_w_strobed;
  int fabric_bursts_closed;

  always @(posedge clk) begin
    if (!axi_rst_n) begin
      aw_len_q.delete();
      aw_id_q.delete();
      b_id_q.delete();
      ar_id_q.delete();
      ar_len_q.delete();
      ar_addr_q.delete();
      w_beat = 0;
      r_beat = 0;
    end else begin
      if (awvalid && awready) begin
        aw_len_q.push_back(int'(awlen));
        aw_id_q.push_back(int'(awid));
      end
      if (wvalid && wready) begin
        check(aw_len_q.size() > 0, "write data before its address");
        if (aw_len_q.size() > 0) begin
          fabric_w_beats++;
          if (wstrb != '0) begin
            fabric_w_strobed++;
          end
          check(wlast == (w_beat == aw_len_q[0]), "WLAST on the wrong beat");
          if (w_beat == aw_len_q[0]) begin
            void'(aw_len_q.pop_front());
            b_id_q.push_back(aw_id_q.pop_front());
            w_beat = 0;
            fabric_bursts_closed++;
          end else begin
            w_beat++;
          end
        end
      end
      if (bvalid && bready) begin
        void'(b_id_q.pop_front());
      end
      if (arvalid && arready) begin
        ar_id_q.push_back(int'(arid));
        ar_len_q.push_back(int'(arlen));
        ar_addr_q.push_back(longint'(araddr));
      end
      if (rvalid && rready) begin
        if (rlast) begin
          void'(ar_id_q.pop_front());
          void'(ar_len_q.pop_front());
          void'(ar_addr_q.pop_front());
          r_beat = 0;
        end else begin
          r_beat++;
        end
      end
    end
  end

  always @(negedge clk) begin
    // a slave may wait for write data before it takes the address
    awready <= axi_rst_n && ($urandom % 4 != 0) && (!aw_waits_w || wvalid) && !hold_aw;
    wready <= axi_rst_n && ($urandom % 4 != 0) && (aw_len_q.size() > 0);
    arready <= axi_rst_n && ($urandom % 4 != 0);
    bvalid <= axi_rst_n && b_id_q.size() > 0 && ($urandom % 2 == 0 || bvalid);
    bid <= (b_id_q.size() > 0) ? AXI_ID_W'(b_id_q[0]) : '0;
    bresp <= OKAY;
    rvalid <= axi_rst_n && ar_id_q.size() > 0 && ($urandom % 2 == 0 || rvalid);
    rid <= (ar_id_q.size() > 0) ? AXI_ID_W'(ar_id_q[0]) : '0;
    rdata <= (ar_id_q.size() > 0) ? AXI_DATA_W'(ar_addr_q[0] + r_beat) : '0;
    rresp <= OKAY;
    rlast <= (ar_id_q.size() > 0) && (r_beat == ar_len_q[0]);
  end

  // block engine model
  int b_count[16];
  int b_err[16];
  int r_count[16];
  int r_err[16];
  int r_last[16];
  int r_bad_data;

  always @(posedge clk) begin
    if (rst_n) begin
      if (be_bvalid && be_bready) begin
        b_count[be_bid]++;
        if (be_bresp != OKAY) b_err[be_bid]++;
      end
      if (be_rvalid && be_rready) begin
        r_count[be_rid]++;
        if (be_rresp != OKAY) r_err[be_rid]++;
        if (be_rlast) r_last[be_rid]++;
        if (be_rresp == OKAY && be_rdata[15:8] != 8'(be_rid)) r_bad_data++;
      end
    end
  end

  task automatic be_aw(input int id, input int len);
    @(negedge clk);
    be_awvalid = 1'b1;
    be_awid = AXI_ID_W'(id);
    be_awaddr = AXI_ADDR_W'(id << 8);
    be_awlen = 8'(len);
    do @(posedge clk); while (!be_awready);
    @(negedge clk);
    be_awvalid = 1'b0;
  endtask

  task automatic be_w(input int beats, input logic last_at_end, input int len);
    for (int i = 0; i < beats; i++) begin
      @(negedge clk);
      be_wvalid = 1'b1;
      be_wdata  = AXI_DATA_W'(i);
      be_wstrb  = '1;
      be_wlast  = last_at_end && (i == len);
      do @(posedge clk); while (!be_wready);
    end
    @(negedge clk);
    be_wvalid = 1'b0;
  endtask

  task automatic be_ar(input int id, input int len);
    @(negedge clk);
    be_arvalid = 1'b1;
    be_arid = AXI_ID_W'(id);
    be_araddr = AXI_ADDR_W'(id << 8);
    be_arlen = 8'(len);
    do @(posedge clk); while (!be_arready);
    @(negedge clk);
    be_arvalid = 1'b0;
  endtask

  task automatic clear_counts();
    for (int i = 0; i < 16; i++) begin
      b_count[i] = 0;
      b_err[i]   = 0;
      r_count[i] = 0;
      r_err[i]   = 0;
      r_last[i]  = 0;
    end
    r_bad_data = 0;
    fabric_w_beats = 0;
    fabric_w_strobed = 0;
    fabric_bursts_closed = 0;
  endtask

  task automatic wait_cycles(input int n);
    repeat (n) @(negedge clk);
  endtask

  int   old_reads;
  logic aw_waits_w = 1'b0;
  logic hold_aw = 1'b0;

  initial begin
    be_awvalid = 0;
    be_wvalid = 0;
    be_arvalid = 0;
    be_bready = 1;
    be_rready = 1;
    be_awid = '0;
    be_awaddr = '0;
    be_awlen = '0;
    be_wdata = '0;
    be_wstrb = '0;
    be_wlast = 0;
    be_arid = '0;
    be_araddr = '0;
    be_arlen = '0;
    fabric_w_beats = 0;
    clear_counts();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    axi_rst_n = 1'b1;

    // normal traffic
    $display("normal bursts");
    for (int n = 0; n < 3; n++) begin
      aw_waits_w = (n == 1);
      for (int id = 1; id <= 4; id++) begin
        be_aw(id, 3);
        be_w(4, 1'b1, 3);
        be_ar(id + 4, 7);
      end
      wait_cycles(60);
    end
    aw_waits_w = 1'b0;
    for (int id = 1; id <= 4; id++) begin
      check(b_count[id] == 3 && b_err[id] == 0, $sformatf("write id %0d answers", id));
      check(r_count[id+4] == 24 && r_last[id+4] == 3 && r_err[id+4] == 0, $sformatf(
            "read id %0d answers", id + 4));
    end
    check(r_bad_data == 0, "read data");
    check(idle, "not idle after normal traffic");

    // cluster reset with a write burst half sent and reads open
    $display("cluster reset in mid-burst");
    clear_counts();
    be_aw(2, 7);
    be_ar(9, 15);
    be_w(3, 1'b1, 7);
    @(negedge clk);
    rst_n = 1'b0;
    old_reads = r_count[9];
    wait_cycles(4);
    check(!awvalid && !arvalid, "address issued while the cluster is in reset");
    rst_n = 1'b1;
    // a new burst offered in the first cycle after reset waits until the old ones drain
    be_awvalid = 1'b1;
    be_awid = 4'd2;
    be_awaddr = '0;
    be_awlen = 8'd0;
    do @(posedge clk); while (!be_awready);
    @(negedge clk);
    be_awvalid = 1'b0;
    check(fabric_w_beats == 8 && fabric_bursts_closed == 1, $sformatf(
          "open burst not completed: %0d beats", fabric_w_beats));
    check(fabric_w_strobed <= 3, "beats after the reset carried strobes");
    check(b_count[2] == 0 && r_count[9] == old_reads, "old answers reached the new block engine");
    be_w(1, 1'b1, 0);
    wait_cycles(40);
    check(b_count[2] == 1 && b_err[2] == 0, "burst after cluster reset");
    check(fabric_bursts_closed == 2, "burst after cluster reset did not close");

    // a cluster reset while the fabric has not yet taken an address: the address stays valid
    $display("cluster reset with an address not yet taken");
    clear_counts();
    hold_aw = 1'b1;
    be_aw(6, 3);
    @(negedge clk);
    rst_n = 1'b0;
    for (int c = 0; c < 6; c++) begin
      @(posedge clk);
      check(awvalid && awid == 4'd6, "held address dropped during cluster reset");
    end
    @(negedge clk);
    rst_n   = 1'b1;
    hold_aw = 1'b0;
    wait_cycles(40);
    check(fabric_bursts_closed == 1 && fabric_w_beats == 4 && fabric_w_strobed == 0, $sformatf(
          "held burst: %0d beats, %0d with strobes", fabric_w_beats, fabric_w_strobed));
    check(b_count[6] == 0, "old write answered to the new block engine");
    check(idle, "not idle after the held burst");
    be_aw(6, 0);
    be_w(1, 1'b1, 0);
    wait_cycles(30);
    check(b_count[6] == 1 && b_err[6] == 0, "burst after the held one");

    // fabric reset with a write burst half sent and a read half returned
    $display("fabric reset in mid-burst");
    clear_counts();
    be_ar(11, 31);
    be_aw(3, 7);
    be_w(2, 1'b1, 7);
    wait_cycles(6);
    @(negedge clk);
    axi_rst_n = 1'b0;
    wait_cycles(3);
    axi_rst_n = 1'b1;
    // the rest of the open write burst is taken and answered with an error
    be_w(6, 1'b0, 7);
    wait_cycles(60);
    check(b_count[3] == 1 && b_err[3] == 1, "open write not answered with an error");
    check(r_last[11] == 1 && r_count[11] == 32, $sformatf("read ended with %0d beats", r_count[11]
          ));
    check(r_err[11] > 0, "read beats after the fabric reset without error");
    check(idle, "not idle after error answers");
    // and the port works again
    clear_counts();
    be_aw(5, 1);
    be_w(2, 1'b1, 1);
    be_ar(6, 1);
    wait_cycles(40);
    check(b_count[5] == 1 && b_err[5] == 0 && r_count[6] == 2 && r_err[6] == 0,
          "traffic after fabric reset");

    $display("axi iso: %0d checks, %0d errors", checks, errors);
    if (errors == 0) begin
      $display("PASS axi_iso");
    end else begin
      $display("FAIL axi_iso");
      $fatal(1);
    end
    $finish;
  end

  initial begin
    #2000000;
    $display("FAIL axi_iso: watchdog");
    $fatal(1);
  end

endmodule
