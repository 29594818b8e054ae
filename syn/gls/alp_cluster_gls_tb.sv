module alp_cluster_gls_tb;
  import alp_pkg::*;

  localparam int unsigned RESET_CYCLES = 16;
  localparam int unsigned REG_TIMEOUT = 4000;
  localparam int unsigned MEM_TIMEOUT = 40000;
  localparam int unsigned RUN_TIMEOUT = 400000;
  localparam int unsigned UNKNOWN_LIMIT = 64;

  localparam logic [31:0] CLUSTER_MAGIC = 32'h414C_0101;
  localparam logic [31:0] WINDOW_BIT = 32'h0020_0000;
  localparam logic [31:0] LOCAL_BASE = 32'h8000_0000;
  localparam logic [31:0] MAILBOX_PASS = 32'h0000_600D;
  localparam logic [31:0] MAILBOX_FAIL = 32'hBAD0_0000;
  localparam logic [7:0] BARRIER_PRESET = 8'h55;

  localparam logic [31:0] REG_ID = 32'h000;
  localparam logic [31:0] REG_CONFIG = 32'h004;
  localparam logic [31:0] REG_BOOT_PC = 32'h008;
  localparam logic [31:0] REG_MEM_STATUS = 32'h00C;
  localparam logic [31:0] REG_RUN_START = 32'h010;
  localparam logic [31:0] REG_RUN_STOP = 32'h014;
  localparam logic [31:0] REG_STOPPED = 32'h01C;
  localparam logic [31:0] REG_MEM_SIZE = 32'h038;
  localparam logic [31:0] REG_BAR_PRESET = 32'h044;
  localparam logic [31:0] REG_MAILBOX = 32'h100;

  // reduced build
  localparam logic [31:0] EXPECTED_CONFIG = 32'h0000_0222;
  localparam logic [31:0] EXPECTED_MEM_SIZE = 32'h0000_8000;
  localparam int unsigned THREADS = 8;

  localparam int unsigned FLITS_W = NUM_DIRS * $bits(flit_t);
  localparam int unsigned CREDITS_W = NUM_DIRS * NUM_VCS;
  localparam int unsigned BARS_W = NUM_DIRS * MBAR_W;

  logic i_clk;
  logic i_rst_n;
  logic i_axi_rst_n;

  // AXI4-Lite slave side, driven by the tasks below
  logic lite_awvalid;
  logic [LITE_ADDR_W-1:0] lite_awaddr;
  logic lite_wvalid;
  logic [31:0] lite_wdata;
  logic lite_bready;
  logic lite_arvalid;
  logic [LITE_ADDR_W-1:0] lite_araddr;
  logic lite_rready;
  logic o_lite_awready;
  logic o_lite_wready;
  logic o_lite_bvalid;
  logic [1:0] o_lite_bresp;
  logic o_lite_arready;
  logic o_lite_rvalid;
  logic [31:0] o_lite_rdata;
  logic [1:0] o_lite_rresp;

  // AXI4 master side, which the test program never uses
  logic o_axi_awvalid;
  logic o_axi_wvalid;
  logic o_axi_bready;
  logic o_axi_arvalid;
  logic o_axi_rready;
  // verilator lint_off UNUSEDSIGNAL
  logic [AXI_ID_W-1:0] o_axi_awid;
  logic [AXI_ADDR_W-1:0] o_axi_awaddr;
  logic [7:0] o_axi_awlen;
  logic [2:0] o_axi_awsize;
  logic [1:0] o_axi_awburst;
  logic [3:0] o_axi_awcache;
  logic [2:0] o_axi_awprot;
  logic [AXI_DATA_W-1:0] o_axi_wdata;
  logic [AXI_DATA_W/8-1:0] o_axi_wstrb;
  logic o_axi_wlast;
  logic [AXI_ID_W-1:0] o_axi_arid;
  logic [AXI_ADDR_W-1:0] o_axi_araddr;
  logic [7:0] o_axi_arlen;
  logic [2:0] o_axi_arsize;
  logic [1:0] o_axi_arburst;
  logic [3:0] o_axi_arcache;
  logic [2:0] o_axi_arprot;
  logic [FLITS_W-1:0] o_mesh_flit;
  logic [BARS_W-1:0] o_bar_up;
  logic [BARS_W-1:0] o_bar_down;
  // verilator lint_on UNUSEDSIGNAL

  // mesh and barrier links, all held down
  logic [NUM_DIRS-1:0] o_mesh_valid;
  logic [CREDITS_W-1:0] o_mesh_credit;
  logic [NUM_DIRS-1:0] o_mesh_link_up;
  logic [NUM_DIRS-1:0] o_bar_link_up;
  logic o_irq;

  alp_cluster u_dut (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_axi_rst_n   (i_axi_rst_n),
      .i_lite_awvalid(lite_awvalid),
      .o_lite_awready(o_lite_awready),
      .i_lite_awaddr (lite_awaddr),
      .i_lite_awprot (3'b000),
      .i_lite_wvalid (lite_wvalid),
      .o_lite_wready (o_lite_wready),
      .i_lite_wdata  (lite_wdata),
      .i_lite_wstrb  (4'hF),
      .o_lite_bvalid (o_lite_bvalid),
      .i_lite_bready (lite_bready),
      .o_lite_bresp  (o_lite_bresp),
      .i_lite_arvalid(lite_arvalid),
      .o_lite_arready(o_lite_arready),
      .i_lite_araddr (lite_araddr),
      .i_lite_arprot (3'b000),
      .o_lite_rvalid (o_lite_rvalid),
      .i_lite_rready (lite_rready),
      .o_lite_rdata  (o_lite_rdata),
      .o_lite_rresp  (o_lite_rresp),
      .o_axi_awvalid (o_axi_awvalid),
      .i_axi_awready (1'b0),
      .o_axi_awid    (o_axi_awid),
      .o_axi_awaddr  (o_axi_awaddr),
      .o_axi_awlen   (o_axi_awlen),
      .o_axi_awsize  (o_axi_awsize),
      .o_axi_awburst (o_axi_awburst),
      .o_axi_awcache (o_axi_awcache),
      .o_axi_awprot  (o_axi_awprot),
      .o_axi_wvalid  (o_axi_wvalid),
      .i_axi_wready  (1'b0),
      .o_axi_wdata   (o_axi_wdata),
      .o_axi_wstrb   (o_axi_wstrb),
      .o_axi_wlast   (o_axi_wlast),
      .i_axi_bvalid  (1'b0),
      .o_axi_bready  (o_axi_bready),
      .i_axi_bid     ('0),
      .i_axi_bresp   (2'b00),
      .o_axi_arvalid (o_axi_arvalid),
      .i_axi_arready (1'b0),
      .o_axi_arid    (o_axi_arid),
      .o_axi_araddr  (o_axi_araddr),
      .o_axi_arlen   (o_axi_arlen),
      .o_axi_arsize  (o_axi_arsize),
      .o_axi_arburst (o_axi_arburst),
      .o_axi_arcache (o_axi_arcache),
      .o_axi_arprot  (o_axi_arprot),
      .i_axi_rvalid  (1'b0),
      .o_axi_rready  (o_axi_rready),
      .i_axi_rid     ('0),
      .i_axi_rdata   ('0),
      .i_axi_rresp   (2'b00),
      .i_axi_rlast   (1'b0),
      .o_mesh_valid  (o_mesh_valid),
      .o_mesh_flit   (o_mesh_flit),
      .i_mesh_credit ('0),
      .i_mesh_link_up('0),
      .i_mesh_valid  ('0),
      .i_mesh_flit   ('0),
      .o_mesh_credit (o_mesh_credit),
      .o_mesh_link_up(o_mesh_link_up),
      .o_bar_up      (o_bar_up),
      .o_bar_down    (o_bar_down),
      .o_bar_link_up (o_bar_link_up),
      .i_bar_up      ('0),
      .i_bar_down    ('0),
      .i_bar_link_up ('0),
      .o_irq         (o_irq)
  );

  initial begin
    i_clk = 1'b0;
    forever #1.25 i_clk = ~i_clk;
  end

  int unsigned errors = 0;
  longint unsigned cycle = 0;

  always @(posedge i_clk) cycle <= cycle + 1;

  task automatic fail(input string text);
    errors++;
    if (errors <= 20) begin
      $display("gls: cycle %0d: %s", cycle, text);
    end
  endtask

  // every control output known from the first cycle after reset
  logic out_of_reset = 1'b0;
  int unsigned unknown_cycles = 0;
  int unsigned checked_cycles = 0;
  logic [11+3*NUM_DIRS+CREDITS_W-1:0] control;

  assign control = {
    o_lite_awready,
    o_lite_wready,
    o_lite_bvalid,
    o_lite_arready,
    o_lite_rvalid,
    o_axi_awvalid,
    o_axi_wvalid,
    o_axi_bready,
    o_axi_arvalid,
    o_axi_rready,
    o_mesh_valid,
    o_mesh_credit,
    o_mesh_link_up,
    o_bar_link_up,
    o_irq
  };

  always @(negedge i_clk) begin
    if (out_of_reset) begin
      checked_cycles++;
      if ($isunknown(control)) begin
        unknown_cycles++;
        if (unknown_cycles <= 8) begin
          $display("gls: cycle %0d: unknown control outputs %b", cycle, control);
        end
      end
      // Such a run can no longer pass, and without reset every register read would wait out
      // its timeout, so it ends here.
      if (unknown_cycles == UNKNOWN_LIMIT) begin
        $error("gls alp_cluster: FAIL, unknown control outputs in %0d of %0d cycles after reset",
               unknown_cycles, checked_cycles);
        $finish;
      end
      if (o_axi_awvalid === 1'b1 || o_axi_arvalid === 1'b1 || o_axi_wvalid === 1'b1) begin
        fail("request on the AXI4 master port, which the program does not use");
      end
    end
  end

  // AXI4-Lite transfers, one at a time; inputs change on the falling edge and the
  // handshake is sampled a quarter period before the rising edge
  task automatic lite_write(input logic [31:0] addr, input logic [31:0] data,
                            output logic [1:0] resp);
    int unsigned waited = 0;
    logic aw_fire;
    logic w_fire;
    logic b_fire;
    @(negedge i_clk);
    lite_awvalid = 1'b1;
    lite_awaddr = addr[LITE_ADDR_W-1:0];
    lite_wvalid = 1'b1;
    lite_wdata = data;
    while (lite_awvalid || lite_wvalid) begin
      #1.0;
      aw_fire = lite_awvalid && o_lite_awready === 1'b1;
      w_fire = lite_wvalid && o_lite_wready === 1'b1;
      @(negedge i_clk);
      if (aw_fire) lite_awvalid = 1'b0;
      if (w_fire) lite_wvalid = 1'b0;
      if (++waited > REG_TIMEOUT) begin
        fail($sformatf("write at %h not accepted", addr));
        lite_awvalid = 1'b0;
        lite_wvalid = 1'b0;
        resp = 2'bxx;
        return;
      end
    end
    lite_bready = 1'b1;
    waited = 0;
    do begin
      #1.0;
      b_fire = o_lite_bvalid === 1'b1;
      resp = o_lite_bresp;
      @(negedge i_clk);
      if (!b_fire && ++waited > REG_TIMEOUT) begin
        fail($sformatf("no write response at %h", addr));
        resp = 2'bxx;
        b_fire = 1'b1;
      end
    end while (!b_fire);
    lite_bready = 1'b0;
  endtask

  task automatic lite_read(input logic [31:0] addr, output logic [31:0] data,
                           output logic [1:0] resp);
    int unsigned waited = 0;
    logic ar_fire;
    logic r_fire;
    @(negedge i_clk);
    lite_arvalid = 1'b1;
    lite_araddr = addr[LITE_ADDR_W-1:0];
    do begin
      #1.0;
      ar_fire = o_lite_arready === 1'b1;
      @(negedge i_clk);
      if (!ar_fire && ++waited > REG_TIMEOUT) begin
        fail($sformatf("read at %h not accepted", addr));
        lite_arvalid = 1'b0;
        data = 'x;
        resp = 2'bxx;
        return;
      end
    end while (!ar_fire);
    lite_arvalid = 1'b0;
    lite_rready = 1'b1;
    waited = 0;
    do begin
      #1.0;
      r_fire = o_lite_rvalid === 1'b1;
      data = o_lite_rdata;
      resp = o_lite_rresp;
      @(negedge i_clk);
      if (!r_fire && ++waited > REG_TIMEOUT) begin
        fail($sformatf("no read data at %h", addr));
        data = 'x;
        resp = 2'bxx;
        r_fire = 1'b1;
      end
    end while (!r_fire);
    lite_rready = 1'b0;
  endtask

  task automatic reg_write(input logic [31:0] addr, input logic [31:0] data);
    logic [1:0] resp;
    lite_write(addr, data, resp);
    if (resp !== 2'b00) fail($sformatf("write %h to %h answered %b", data, addr, resp));
  endtask

  task automatic reg_read(input logic [31:0] addr, output logic [31:0] data);
    logic [1:0] resp;
    lite_read(addr, data, resp);
    if (resp !== 2'b00) fail($sformatf("read of %h answered %b", addr, resp));
    if ($isunknown(data)) fail($sformatf("read of %h gave unknown data %h", addr, data));
  endtask

  // program image and expected words
  logic [31:0] image[$];
  logic [31:0] check_offset[$];
  logic [31:0] check_value[$];

  task automatic read_files();
    string path;
    int file;
    logic [31:0] first;
    logic [31:0] second;
    if (!$value$plusargs("image=%s", path)) $fatal(1, "gls: no +image");
    file = $fopen(path, "r");
    if (file == 0) $fatal(1, "gls: cannot open %s", path);
    while ($fscanf(file, "%h", first) == 1) image.push_back(first);
    $fclose(file);
    if (!$value$plusargs("checks=%s", path)) $fatal(1, "gls: no +checks");
    file = $fopen(path, "r");
    if (file == 0) $fatal(1, "gls: cannot open %s", path);
    while ($fscanf(file, "%h %h", first, second) == 2) begin
      check_offset.push_back(first);
      check_value.push_back(second);
    end
    $fclose(file);
    if (image.size() == 0 || check_offset.size() == 0) begin
      $fatal(1, "gls: empty image or checks");
    end
  endtask

  logic [31:0] value;
  logic [THREADS-1:0] passed;
  logic [THREADS-1:0] failed;
  longint unsigned start_cycle;
  int unsigned waited;

  initial begin
    lite_awvalid = 1'b0;
    lite_awaddr = '0;
    lite_wvalid = 1'b0;
    lite_wdata = '0;
    lite_bready = 1'b0;
    lite_arvalid = 1'b0;
    lite_araddr = '0;
    lite_rready = 1'b0;
    read_files();

    // Both resets from an unknown start. The RTL's assertions wait until the reset pipeline's
    // leaves hold the reset, because before that their disable is unknown.
    $assertoff(0);
    i_rst_n = 1'b0;
    i_axi_rst_n = 1'b0;
    repeat (RESET_CYCLES) @(posedge i_clk);
    $asserton(0);
    @(negedge i_clk);
    i_axi_rst_n = 1'b1;
    @(negedge i_clk);
    i_rst_n = 1'b1;
    out_of_reset = 1'b1;

    // identity and memory
    reg_read(REG_ID, value);
    if (value !== CLUSTER_MAGIC) fail($sformatf("ID reads %h", value));
    reg_read(REG_CONFIG, value);
    if (value !== EXPECTED_CONFIG) fail($sformatf("CONFIG reads %h", value));
    waited = 0;
    do begin
      repeat (32) @(negedge i_clk);
      waited += 32;
      reg_read(REG_MEM_STATUS, value);
    end while (value[0] !== 1'b1 && waited < MEM_TIMEOUT);
    if (value[0] !== 1'b1) fail("MEM_STATUS[0] never set");
    reg_read(REG_MEM_SIZE, value);
    if (value !== EXPECTED_MEM_SIZE) fail($sformatf("MEM_SIZE reads %h", value));
    $display("gls: cycle %0d: memory ready, loading %0d words", cycle, image.size());

    // image through the memory window, both ends read back
    foreach (image[i]) reg_write(WINDOW_BIT | (4 * i), image[i]);
    foreach (image[i]) begin
      if (i < 16 || i + 16 >= image.size()) begin
        reg_read(WINDOW_BIT | (4 * i), value);
        if (value !== image[i]) fail($sformatf("image word %0d reads %h", i, value));
      end
    end

    // every thread from the local base
    reg_write(REG_BOOT_PC, LOCAL_BASE);
    reg_write(REG_BAR_PRESET, 32'(BARRIER_PRESET));
    start_cycle = cycle;
    reg_write(REG_RUN_START, 32'((1 << THREADS) - 1));
    $display("gls: cycle %0d: threads started", cycle);

    passed = '0;
    failed = '0;
    while (passed != '1 && failed == '0 && cycle - start_cycle < RUN_TIMEOUT) begin
      repeat (64) @(negedge i_clk);
      for (int unsigned thread = 0; thread < THREADS; thread++) begin
        if (!passed[thread]) begin
          reg_read(REG_MAILBOX + 4 * thread, value);
          if (value === MAILBOX_PASS) begin
            passed[thread] = 1'b1;
          end else if (value[31:16] === MAILBOX_FAIL[31:16]) begin
            fail($sformatf("thread %0d reported failure %h", thread, value));
            failed[thread] = 1'b1;
          end else if (value !== '0) begin
            fail($sformatf("thread %0d wrote %h to its mailbox", thread, value));
            failed[thread] = 1'b1;
          end
        end
      end
    end
    if (passed != '1) fail($sformatf("threads passed %b of %0d", passed, THREADS));
    $display("gls: cycle %0d: threads passed %b, %0d cycles after start", cycle, passed,
             cycle - start_cycle);

    reg_write(REG_RUN_STOP, 32'((1 << THREADS) - 1));
    waited = 0;
    do begin
      repeat (16) @(negedge i_clk);
      waited += 16;
      reg_read(REG_STOPPED, value);
    end while (value[THREADS-1:0] !== '1 && waited < REG_TIMEOUT);
    if (value[THREADS-1:0] !== '1) fail($sformatf("STOPPED reads %h", value));

    // final memory against the expected words
    foreach (check_offset[i]) begin
      reg_read(WINDOW_BIT | check_offset[i], value);
      if (value !== check_value[i]) begin
        fail($sformatf("word at %h reads %h, expected %h", check_offset[i], value,
                       check_value[i]));
      end
    end

    if (unknown_cycles != 0) begin
      fail($sformatf("unknown control outputs in %0d of %0d cycles after reset",
                     unknown_cycles, checked_cycles));
    end
    if (errors == 0) begin
      $display("gls alp_cluster: PASS, %0d threads, %0d words checked, control outputs known for %0d cycles",
               THREADS, check_offset.size(), checked_cycles);
    end else begin
      $error("gls alp_cluster: FAIL, %0d errors", errors);
    end
    $finish;
  end

endmodule
