module alp_ctrl_tb
  import alp_pkg::*, alp_cfg_pkg::*;
;

  localparam int ERR_SOURCES = NUM_SLICES + NUM_ICACHES;
  localparam int TAG_W = $clog2(NUM_MREQ) + MREQ_ID_W;
  localparam int RAW_PORT = 0;
  localparam int SWEEP_CYCLES = (BANK_ROWS > 2048) ? 2048 : BANK_ROWS;
  localparam logic [1:0] OKAY = 2'b00;
  localparam logic [1:0] SLVERR = 2'b10;
  localparam logic [21:0] WINDOW = 22'h20_0000;
  localparam logic [CLUSTER_W-1:0] CLUSTER_ID = 4'h9;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic axi_rst_n = 1'b0;

  always #5 clk = ~clk;

  // AXI4-Lite master signals
  logic awvalid;
  logic awready;
  logic [LITE_ADDR_W-1:0] awaddr;
  logic wvalid;
  logic wready;
  logic [31:0] wdata;
  logic [3:0] wstrb;
  logic bvalid;
  logic bready;
  logic [1:0] bresp;
  logic arvalid;
  logic arready;
  logic [LITE_ADDR_W-1:0] araddr;
  logic rvalid;
  logic rready;
  logic [31:0] rdata;
  logic [1:0] rresp;

  // isolation stage to control block
  logic lw_valid;
  logic lw_ready;
  logic [LITE_ADDR_W-1:0] lw_addr;
  logic [31:0] lw_data;
  logic [3:0] lw_strb;
  logic lw_rsp_valid;
  logic lw_rsp_err;
  logic lw_rsp_ready;
  logic lr_valid;
  logic lr_ready;
  logic [LITE_ADDR_W-1:0] lr_addr;
  logic lr_rsp_valid;
  logic [31:0] lr_rsp_data;
  logic lr_rsp_err;
  logic lr_rsp_ready;

  alp_axi_iso_lite u_iso (
    .i_clk(clk),
    .i_axi_rst_n(axi_rst_n),
    .i_rst_n(rst_n),
    .i_awvalid(awvalid),
    .o_awready(awready),
    .i_awaddr(awaddr),
    .i_wvalid(wvalid),
    .o_wready(wready),
    .i_wdata(wdata),
    .i_wstrb(wstrb),
    .o_bvalid(bvalid),
    .i_bready(bready),
    .o_bresp(bresp),
    .i_arvalid(arvalid),
    .o_arready(arready),
    .i_araddr(araddr),
    .o_rvalid(rvalid),
    .i_rready(rready),
    .o_rdata(rdata),
    .o_rresp(rresp),
    .o_wr_valid(lw_valid),
    .i_wr_ready(lw_ready),
    .o_wr_addr(lw_addr),
    .o_wr_data(lw_data),
    .o_wr_strb(lw_strb),
    .i_wr_rsp_valid(lw_rsp_valid),
    .i_wr_rsp_err(lw_rsp_err),
    .o_wr_rsp_ready(lw_rsp_ready),
    .o_rd_valid(lr_valid),
    .i_rd_ready(lr_ready),
    .o_rd_addr(lr_addr),
    .i_rd_rsp_valid(lr_rsp_valid),
    .i_rd_rsp_data(lr_rsp_data),
    .i_rd_rsp_err(lr_rsp_err),
    .o_rd_rsp_ready(lr_rsp_ready)
  );

  // thread port
  logic th_req_valid;
  logic th_req_ready;
  creq_t th_req;
  logic th_rsp_valid;
  crsp_t th_rsp;
  logic th_rsp_ready;

  // memory
  logic [NUM_MREQ-1:0] mreq_valid;
  mreq_t [NUM_MREQ-1:0] mreq;
  logic [NUM_MREQ-1:0] mreq_ready;
  logic [NUM_MREQ-1:0] mrsp_valid;
  mrsp_t [NUM_MREQ-1:0] mrsp;
  logic mem_ready;

  // run control
  logic [31:0] boot_pc;
  logic [NUM_THREADS-1:0] start;
  logic [NUM_THREADS-1:0] stop;
  logic [NUM_THREADS-1:0] running;
  logic [NUM_THREADS-1:0] stopped;
  logic [NUM_THREADS-1:0] msip;
  logic tick;
  logic [NUM_THREADS-1:0] thread_enable;
  logic [NUM_BARRIERS-1:0] bar_scope;
  logic [NUM_THREADS-1:0] preset_valid;
  logic [MBAR_W-1:0] preset;
  logic [MAX_BANKS-1:0] bank_defect;
  mem_size_t mem_size;
  subst_t slice_subst;
  logic block_idle;
  logic [ERR_SOURCES-1:0] err_corrected;
  logic [ERR_SOURCES-1:0] err_uncorrected;
  logic [ERR_SOURCES-1:0] err_tag;
  logic [MESH_ERR_W-1:0] err_mesh;
  logic err_axi;
  logic block_done;
  logic block_err;
  logic irq;
  logic [NUM_SLICES-1:0] err_stale;
  logic block_cmd_valid;
  logic [63:0] block_cmd;
  logic [BEAT_WORDS-1:0] block_corrected;
  logic [BEAT_WORDS-1:0] block_uncorrected;
  logic [TRACE_PTR_W-1:0] trace_rptr;

  alp_ctrl #(
    .ERR_SOURCES(ERR_SOURCES)
  ) u_ctrl (
    .i_clk(clk),
    .i_rst_n(rst_n),
    .i_cluster_id(CLUSTER_ID),
    .i_lw_valid(lw_valid),
    .o_lw_ready(lw_ready),
    .i_lw_addr(lw_addr),
    .i_lw_data(lw_data),
    .i_lw_strb(lw_strb),
    .o_lw_rsp_valid(lw_rsp_valid),
    .o_lw_rsp_err(lw_rsp_err),
    .i_lw_rsp_ready(lw_rsp_ready),
    .i_lr_valid(lr_valid),
    .o_lr_ready(lr_ready),
    .i_lr_addr(lr_addr),
    .o_lr_rsp_valid(lr_rsp_valid),
    .o_lr_rsp_data(lr_rsp_data),
    .o_lr_rsp_err(lr_rsp_err),
    .i_lr_rsp_ready(lr_rsp_ready),
    .i_req_valid(th_req_valid),
    .o_req_ready(th_req_ready),
    .i_req(th_req),
    .o_rsp_valid(th_rsp_valid),
    .o_rsp(th_rsp),
    .i_rsp_ready(th_rsp_ready),
    .o_mreq_valid(mreq_valid[MREQ_CTRL]),
    .o_mreq(mreq[MREQ_CTRL]),
    .i_mreq_ready(mreq_ready[MREQ_CTRL]),
    .i_mrsp_valid(mrsp_valid[MREQ_CTRL]),
    .i_mrsp(mrsp[MREQ_CTRL]),
    .i_mem_ready(mem_ready),
    .o_boot_pc(boot_pc),
    .o_start(start),
    .o_stop(stop),
    .i_running(running),
    .i_stopped(stopped),
    .o_msip(msip),
    .o_tick(tick),
    .o_thread_enable(thread_enable),
    .o_bar_scope(bar_scope),
    .o_mbar_preset_valid(preset_valid),
    .o_mbar_preset(preset),
    .o_bank_defect(bank_defect),
    .o_mem_size(mem_size),
    .o_slice_subst(slice_subst),
    .i_block_idle(block_idle),
    .i_err_corrected(err_corrected),
    .i_err_uncorrected(err_uncorrected),
    .i_err_tag(err_tag),
    .i_err_mesh(err_mesh),
    .i_err_axi(err_axi),
    .i_err_stale(err_stale),
    .o_irq(irq),
    .o_block_cmd_valid(block_cmd_valid),
    .o_block_cmd(block_cmd),
    .i_block_done(block_done),
    .i_block_err(block_err),
    .i_block_err_corrected(block_corrected),
    .i_block_err_uncorrected(block_uncorrected),
    // an idle trace unit whose record is always ready
    .o_trace_rptr(trace_rptr),
    .i_trace_active(1'b0),
    .i_trace_full(1'b0),
    .i_trace_stopped(1'b0),
    .i_trace_wrapped(1'b0),
    .i_trace_wptr('0),
    .i_trace_lost('0),
    .i_trace_full_set(1'b0),
    .i_trace_stopped_set(1'b0),
    .i_trace_data('0),
    .i_trace_data_valid(1'b1),
    .i_trace_data_ptr(trace_rptr)
  );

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

  alp_mem_switch u_mem_switch (
    .i_clk(clk),
    .i_rst_n(rst_n),
    .i_bank_defect(bank_defect),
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

  int errors = 0;
  int checks = 0;
  longint cycle = 0;

  always @(posedge clk) begin
    cycle++;
  end

  task automatic fail(string msg);
    errors++;
    if (errors <= 30) begin
      $display("FAIL cycle %0d: %s", cycle, msg);
    end
  endtask

  task automatic check(input logic ok, input string msg);
    checks++;
    if (!ok) begin
      fail(msg);
    end
  endtask

  // (72,64) code: data bit i takes the i-th byte of weight 3, then of weight 5, in ascending
  // order; check bit j is 1 << j; poison flips every check bit
  logic [7:0] column[64];

  function automatic logic [7:0] check_bits(input logic [63:0] data);
    logic [7:0] c;
    c = '0;
    for (int i = 0; i < 64; i++) begin
      if (data[i]) begin
        c = c ^ column[i];
      end
    end
    return c;
  endfunction

  function automatic cw_t encode(input logic [63:0] data);
    return {check_bits(data), data};
  endfunction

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

  // AXI4-Lite master: inputs change on the falling edge
  task automatic lite_write(input logic [21:0] addr, input logic [31:0] data,
                            input logic [3:0] strb, output logic [1:0] resp);
    @(negedge clk);
    awvalid = 1'b1;
    awaddr  = addr;
    wvalid  = 1'b1;
    wdata   = data;
    wstrb   = strb;
    do begin
      @(posedge clk);
    end while (!(awready && wready));
    @(negedge clk);
    awvalid = 1'b0;
    wvalid  = 1'b0;
    bready  = 1'b1;
    do begin
      @(posedge clk);
    end while (!bvalid);
    resp = bresp;
    @(negedge clk);
    bready = 1'b0;
  endtask

  task automatic lite_read(input logic [21:0] addr, output logic [31:0] data,
                           output logic [1:0] resp);
    @(negedge clk);
    arvalid = 1'b1;
    araddr  = addr;
    do begin
      @(posedge clk);
    end while (!arready);
    @(negedge clk);
    arvalid = 1'b0;
    rready  = 1'b1;
    do begin
      @(posedge clk);
    end while (!rvalid);
    data = rdata;
    resp = rresp;
    @(negedge clk);
    rready = 1'b0;
  endtask

  task automatic wr(input logic [21:0] addr, input logic [31:0] data,
                    input logic [1:0] expect_resp = OKAY);
    logic [1:0] resp;
    lite_write(addr, data, 4'hF, resp);
    check(resp == expect_resp, $sformatf(
          "write %06x: resp %0d, expected %0d", addr, resp, expect_resp));
  endtask

  task automatic rd(input logic [21:0] addr, input logic [31:0] expect_data,
                    input logic [1:0] expect_resp = OKAY);
    logic [31:0] data;
    logic [ 1:0] resp;
    lite_read(addr, data, resp);
    check(resp == expect_resp && (resp != OKAY || data == expect_data), $sformatf(
          "read %06x: %08x resp %0d, expected %08x resp %0d",
          addr,
          data,
          resp,
          expect_data,
          expect_resp
          ));
  endtask

  // raw row access through another memory requester port
  beat_t raw_data;

  task automatic raw_access(input logic we, input int row, input beat_t data);
    @(negedge clk);
    mreq_valid[RAW_PORT] = 1'b1;
    mreq[RAW_PORT].we = we;
    mreq[RAW_PORT].row = row_t'(row);
    mreq[RAW_PORT].id = 4'd3;
    mreq[RAW_PORT].wdata = data;
    do begin
      @(posedge clk);
    end while (!mreq_ready[RAW_PORT]);
    @(negedge clk);
    mreq_valid[RAW_PORT] = 1'b0;
    do begin
      @(posedge clk);
    end while (!mrsp_valid[RAW_PORT]);
    raw_data = mrsp[RAW_PORT].rdata;
  endtask

  // thread port: one request, response taken after a random delay
  crsp_t th_last;

  task automatic thread_access(input mop_e op, input size_e size, input logic [11:0] addr,
                               input logic [31:0] data);
    @(negedge clk);
    th_req_valid = 1'b1;
    th_req = '0;
    th_req.op = op;
    th_req.size = size;
    th_req.space = SPACE_CTRL;
    th_req.addr = CTRL_BASE | 32'(addr);
    th_req.wdata = {32'hDEAD_BEEF, data};
    th_req.src.id = 5'd17;
    th_req.slot = 2'd2;
    th_req.gen = 2'd1;
    th_req.epoch = 2'd3;
    do begin
      @(posedge clk);
    end while (!th_req_ready);
    @(negedge clk);
    th_req_valid = 1'b0;
    repeat ($urandom % 4) @(negedge clk);
    th_rsp_ready = 1'b1;
    do begin
      @(posedge clk);
    end while (!th_rsp_valid);
    th_last = th_rsp;
    @(negedge clk);
    th_rsp_ready = 1'b0;
  endtask

  // threads: start runs them, stop ends them a few cycles later
  always @(posedge clk) begin
    if (!rst_n) begin
      running <= '0;
      stopped <= '1;
    end else begin
      for (int t = 0; t < NUM_THREADS; t++) begin
        if (start[t]) begin
          running[t] <= 1'b1;
          stopped[t] <= 1'b0;
        end else if (stop[t]) begin
          running[t] <= 1'b0;
          stopped[t] <= 1'b1;
        end
      end
    end
  end

  // pulse counts seen at the outputs
  int start_pulses [NUM_THREADS];
  int preset_pulses[NUM_THREADS];
  int ticks;
  int cmd_pulses;
  logic [63:0] last_cmd;

  always @(posedge clk) begin
    if (rst_n && block_cmd_valid) begin
      cmd_pulses <= cmd_pulses + 1;
      last_cmd <= block_cmd;
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      for (int t = 0; t < NUM_THREADS; t++) begin
        start_pulses[t] += int'(start[t]);
        preset_pulses[t] += int'(preset_valid[t]);
      end
      ticks += int'(tick);
    end
  end

  function automatic logic [23:0] expect_subst(input logic [7:0] quad_defect);
    logic [23:0] table_bits;
    for (int s = 0; s < 8; s++) begin
      int target;
      target = s;
      for (int k = 0; k < 8; k++) begin
        int c;
        c = (s + k) % 8;
        if (c < NUM_SLICES && !quad_defect[c]) begin
          target = c;
          break;
        end
      end
      table_bits[3*s+:3] = 3'(target);
    end
    return table_bits;
  endfunction

  task automatic pulse_errors(input int corrected, input int uncorrected, input int tag);
    @(negedge clk);
    err_corrected = '0;
    err_uncorrected = '0;
    err_tag = '0;
    for (int i = 0; i < corrected; i++) err_corrected[i] = 1'b1;
    for (int i = 0; i < uncorrected; i++) err_uncorrected[i] = 1'b1;
    for (int i = 0; i < tag; i++) err_tag[i] = 1'b1;
    @(negedge clk);
    err_corrected = '0;
    err_uncorrected = '0;
    err_tag = '0;
  endtask

  `include "alp_ctrl_tb_cases.svh"

  initial begin
    awvalid = 0;
    wvalid = 0;
    bready = 0;
    arvalid = 0;
    rready = 0;
    awaddr = '0;
    araddr = '0;
    wdata = '0;
    wstrb = '0;
    th_req_valid = 0;
    th_req = '0;
    th_rsp_ready = 0;
    mreq_valid = '0;
    mreq = '0;
    block_idle = 1'b1;
    err_corrected = '0;
    err_uncorrected = '0;
    err_tag = '0;
    err_mesh = 0;
    err_axi = 0;
    block_done = 0;
    block_err = 0;
    err_stale = '0;
    block_corrected = '0;
    block_uncorrected = '0;
    cmd_pulses = 0;
    ticks = 0;
    for (int t = 0; t < NUM_THREADS; t++) begin
      start_pulses[t]  = 0;
      preset_pulses[t] = 0;
    end
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    axi_rst_n = 1'b1;

    run_cases();

    $display("ctrl: %0d checks, %0d errors", checks, errors);
    if (errors == 0) begin
      $display("PASS ctrl");
    end else begin
      $display("FAIL ctrl");
      $fatal(1);
    end
    $finish;
  end

  initial begin
    #20000000;
    $display("FAIL ctrl: watchdog");
    $fatal(1);
  end

endmodule
