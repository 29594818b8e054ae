// directed cases of the control block testbench

task automatic case_memory_ready();
  longint start;
  $display("memory ready and boot registers");
  start = cycle;
  rd(22'(REG_MEM_STATUS), 32'h0);
  rd(WINDOW | 22'h40, 32'h0);
  check(cycle - start >= SWEEP_CYCLES, "window read finished before the sweep");
  rd(22'(REG_MEM_STATUS), 32'h1);
  rd(22'(REG_ID), CLUSTER_MAGIC);
  rd(22'(REG_CONFIG), {16'h0, CLUSTER_ID, 4'(NUM_BANKS), 4'(NUM_SLICES), 4'(NUM_QUADS)});
  rd(22'(REG_BOOT_PC), 32'h8000_0000);
  wr(22'(REG_BOOT_PC), 32'h8000_1000);
  rd(22'(REG_BOOT_PC), 32'h8000_1000);
  check(boot_pc == 32'h8000_1000, "boot pc output");
  rd(22'(REG_MEM_SIZE), 32'(NUM_BANKS * BANK_ROWS * 32));
  rd(22'h0F0, 32'h0);
  rd(22'(REG_TICK_PERIOD), 32'd4096);
endtask

task automatic case_mailboxes();
  logic [31:0] value[32];
  $display("mailboxes");
  for (int i = 0; i < 32; i++) begin
    value[i] = $urandom;
    wr(22'h100 + 22'(4 * i), value[i]);
  end
  for (int i = 0; i < 32; i++) begin
    rd(22'h100 + 22'(4 * i), value[i]);
  end
  thread_access(MOP_STORE, SIZE_W, 12'h114, 32'h600D);
  check(th_last.ack && !th_last.err && th_last.dst.id == 5'd17 && th_last.epoch == 2'd3,
        "thread store acknowledgment");
  thread_access(MOP_LOAD, SIZE_W, 12'h114, 32'h0);
  check(
      !th_last.ack && !th_last.err && !th_last.poison && th_last.data == 64'h600D
        && th_last.slot == 2'd2 && th_last.gen == 2'd1,
      "thread load of a mailbox");
  rd(22'h114, 32'h600D);
  thread_access(MOP_LOAD, SIZE_D, 12'h114, 32'h0);
  check(th_last.err && th_last.poison && !th_last.ack, "thread doubleword load refused");
  thread_access(MOP_STORE, SIZE_B, 12'h114, 32'h1);
  check(th_last.err && th_last.ack, "thread byte store refused");
  thread_access(MOP_AMO, SIZE_W, 12'h114, 32'h1);
  check(th_last.err && th_last.poison, "thread AMO refused");
  rd(22'h114, 32'h600D);
endtask

task automatic case_slverr();
  logic [ 1:0] resp;
  logic [31:0] data;
  $display("error responses");
  wr(22'(REG_ERR_ACCESS), 32'h0);
  lite_write(22'h104, 32'h1234_5678, 4'h3, resp);
  check(resp == SLVERR, "partial register write accepted");
  lite_write(22'h106, 32'h1234_5678, 4'hF, resp);
  check(resp == SLVERR, "unaligned register write accepted");
  lite_read(22'h101, data, resp);
  check(resp == SLVERR, "unaligned read accepted");
  lite_read(WINDOW | 22'h42, data, resp);
  check(resp == SLVERR, "unaligned window read accepted");
  rd(22'(REG_ERR_ACCESS), 32'd4);
endtask

task automatic case_window();
  logic [1:0] resp;
  int row;
  beat_t row_data;
  logic [63:0] word;
  $display("memory window");
  // full words, then byte merges
  for (int i = 0; i < 32; i++) begin
    wr(WINDOW | 22'(4 * i + 22'h1000), 32'hA000_0000 + 32'(i));
  end
  for (int i = 0; i < 32; i++) begin
    rd(WINDOW | 22'(4 * i + 22'h1000), 32'hA000_0000 + 32'(i));
  end
  lite_write(WINDOW | 22'h1004, 32'h1122_3344, 4'b0101, resp);
  check(resp == OKAY, "byte merge response");
  rd(WINDOW | 22'h1004, 32'hA022_0044);
  row = 32'h1000 >> 5;
  raw_access(1'b0, row, '0);
  row_data = raw_data;
  for (int w = 0; w < 4; w++) begin
    word = {32'hA000_0000 + 32'(2 * w + 1), 32'hA000_0000 + 32'(2 * w)};
    if (w == 0) begin
      word[63:32] = 32'hA022_0044;
    end
    check(row_data[w*CW_W+:CW_W] == encode(word), $sformatf("window word %0d code word", w));
  end
  // the last offset below the top of memory
  wr(WINDOW | 22'h1F_FFFC, 32'h5A5A_0001);
  rd(WINDOW | 22'h1F_FFFC, 32'h5A5A_0001);
endtask

task automatic case_ecc();
  logic [1:0] resp;
  logic [31:0] data;
  beat_t row_data;
  logic [63:0] merged;
  int row;
  $display("window ECC");
  row = 32'h2000 >> 5;
  row_data[0*CW_W+:CW_W] = encode(64'h0123_4567_89AB_CDEF) ^ (72'h1 << 17);
  row_data[1*CW_W+:CW_W] = encode(64'h1111_2222_3333_4444) ^ (72'h3 << 40);
  row_data[2*CW_W+:CW_W] = encode(64'h5555_6666_7777_8888) ^ {8'hFF, 64'h0};
  row_data[3*CW_W+:CW_W] = encode(64'h9999_AAAA_BBBB_CCCC) ^ (72'h1 << 68);
  raw_access(1'b1, row, row_data);
  wr(22'(REG_ERR_CORRECTED), 0);
  wr(22'(REG_ERR_UNCORRECTED), 0);
  wr(22'(REG_IRQ_STATUS), 32'hF);
  rd(WINDOW | 22'h2000, 32'h89AB_CDEF);
  rd(WINDOW | 22'h2004, 32'h0123_4567);
  rd(WINDOW | 22'h2018, 32'hBBBB_CCCC);
  rd(22'(REG_ERR_CORRECTED), 32'd3);
  lite_read(WINDOW | 22'h2008, data, resp);
  check(resp == SLVERR, "double error read without SLVERR");
  rd(22'(REG_ERR_UNCORRECTED), 32'd1);
  rd(22'(REG_IRQ_STATUS), 32'h1);
  lite_read(WINDOW | 22'h2010, data, resp);
  check(resp == SLVERR, "poison read without SLVERR");
  rd(22'(REG_ERR_UNCORRECTED), 32'd1);
  // a merge corrects the old word; into an uncorrectable word it stays poisoned
  wr(WINDOW | 22'h2000, 32'h0000_00AA);
  raw_access(1'b0, row, '0);
  check(raw_data[0*CW_W+:CW_W] == encode(64'h0123_4567_0000_00AA), "corrected merge");
  lite_write(WINDOW | 22'h2008, 32'h0000_0055, 4'h1, resp);
  check(resp == SLVERR, "write into an uncorrectable word without SLVERR");
  raw_access(1'b0, row, '0);
  merged = row_data[1*CW_W+:64];
  merged[7:0] = 8'h55;
  check(raw_data[1*CW_W+:CW_W] == {check_bits(merged) ^ 8'hFF, merged}, "merge kept poison");
  check(raw_data[3*CW_W+:CW_W] == row_data[3*CW_W+:CW_W], "neighbour word changed");
  wr(22'(REG_IRQ_STATUS), 32'h1);
  rd(22'(REG_IRQ_STATUS), 32'h0);
endtask

task automatic case_run_control();
  $display("run control");
  wr(22'(REG_RUN_START), 32'h0000_0013);
  repeat (2) @(negedge clk);
  rd(22'(REG_RUNNING), 32'h0000_0013);
  rd(22'(REG_STOPPED), ~32'h0000_0013);
  wr(22'(REG_RUN_START), 32'h0000_0001);
  check(
      start_pulses[0] == 1 && start_pulses[1] == 1 && start_pulses[4] == 1 && start_pulses[2] == 0,
      "start pulses");
  // defect maps are refused while a thread runs or the block engine is busy
  wr(22'(REG_BANK_DEFECT), 32'h10, SLVERR);
  wr(22'(REG_QUAD_DEFECT), 32'h04, SLVERR);
  rd(22'(REG_BANK_DEFECT), 32'h0);
  wr(22'(REG_RUN_STOP), 32'h0000_0013);
  repeat (2) @(negedge clk);
  rd(22'(REG_RUNNING), 32'h0);
  rd(22'(REG_STOPPED), 32'hFFFF_FFFF);
  block_idle = 1'b0;
  wr(22'(REG_BANK_DEFECT), 32'h10, SLVERR);
  block_idle = 1'b1;
  wr(22'(REG_BANK_DEFECT), 32'h10);
  rd(22'(REG_BANK_DEFECT), 32'h10);
  rd(22'(REG_MEM_SIZE), 32'(7 * BANK_ROWS * 32));
  rd(WINDOW | 22'h1C_0000, 32'h0, SLVERR);
  // the last line sits in the last row of bank 7 under both maps
  rd(WINDOW | 22'h1B_FFFC, 32'h5A5A_0001);
  wr(22'(REG_QUAD_DEFECT), 32'h84);
  rd(22'(REG_QUAD_DEFECT), 32'h84);
  rd(22'(REG_SLICE_SUBST), 32'(expect_subst(8'h84)));
  check(thread_enable == ~32'hF000_0F00, "thread enable follows quad defects");
  // a disabled quad's threads never start
  for (int t = 0; t < NUM_THREADS; t++) begin
    start_pulses[t] = 0;
  end
  wr(22'(REG_RUN_START), 32'hFFFF_FFFF);
  for (int t = 0; t < NUM_THREADS; t++) begin
    check(start_pulses[t] == int'(thread_enable[t]), $sformatf("start of thread %0d", t));
  end
  wr(22'(REG_RUN_STOP), 32'hFFFF_FFFF);
  repeat (2) @(negedge clk);
  for (int m = 0; m < 256; m += 37) begin
    wr(22'(REG_QUAD_DEFECT), 32'(m));
    rd(22'(REG_SLICE_SUBST), 32'(expect_subst(8'(m))));
  end
  wr(22'(REG_QUAD_DEFECT), 32'h0);
  wr(22'(REG_BANK_DEFECT), 32'h0);
  rd(22'(REG_MEM_SIZE), 32'(8 * BANK_ROWS * 32));
  // barrier preset reaches stopped, enabled threads only
  wr(22'(REG_QUAD_DEFECT), 32'h02);
  wr(22'(REG_RUN_START), 32'h0000_0001);
  for (int t = 0; t < NUM_THREADS; t++) begin
    preset_pulses[t] = 0;
  end
  wr(22'(REG_BAR_PRESET), 32'h0000_00A5);
  check(preset == 8'hA5, "preset value");
  for (int t = 0; t < NUM_THREADS; t++) begin
    check(preset_pulses[t] == int'(t != 0 && (t / 4) != 1), $sformatf("preset of thread %0d", t));
  end
  wr(22'(REG_RUN_STOP), 32'h0000_0001);
  repeat (2) @(negedge clk);
  wr(22'(REG_QUAD_DEFECT), 32'h0);
  wr(22'(REG_BAR_SCOPE), 32'hF);
  rd(22'(REG_BAR_SCOPE), 32'hF);
  check(bar_scope == 4'hF, "barrier scope output");
  wr(22'(REG_BAR_SCOPE), 32'h0);
  // software interrupts
  wr(22'(REG_MSIP_SET), 32'h8000_0005);
  rd(22'(REG_MSIP), 32'h8000_0005);
  wr(22'(REG_MSIP_CLEAR), 32'h0000_0004);
  rd(22'(REG_MSIP), 32'h8000_0001);
  check(msip == 32'h8000_0001, "msip output");
endtask

task automatic case_counters();
  int ticks_before;
  logic [1:0] resp;
  logic clear_seen;
  $display("counters, tick and interrupts");
  wr(22'(REG_ERR_CORRECTED), 0);
  wr(22'(REG_ERR_UNCORRECTED), 0);
  wr(22'(REG_ERR_TAG), 0);
  pulse_errors(3, 2, 4);
  pulse_errors(ERR_SOURCES, 0, 1);
  rd(22'(REG_ERR_CORRECTED), 32'(3 + ERR_SOURCES));
  rd(22'(REG_ERR_UNCORRECTED), 32'd2);
  rd(22'(REG_ERR_TAG), 32'd5);
  wr(22'(REG_ERR_TAG), 0);
  rd(22'(REG_ERR_TAG), 32'd0);
  // saturation, from a count placed just below the top
  @(negedge clk);
  u_ctrl.u_regs.counter_r[0] = 32'hFFFF_FFFD;
  pulse_errors(ERR_SOURCES, 0, 0);
  rd(22'(REG_ERR_CORRECTED), 32'hFFFF_FFFF);
  pulse_errors(1, 0, 0);
  rd(22'(REG_ERR_CORRECTED), 32'hFFFF_FFFF);
  wr(22'(REG_ERR_CORRECTED), 0);
  rd(22'(REG_ERR_CORRECTED), 32'd0);
  // counts that carry from the low bits into the high bits, and a full high part
  @(negedge clk);
  u_ctrl.u_regs.counter_r[0] = 32'h0000_003E;
  pulse_errors(3, 0, 0);
  rd(22'(REG_ERR_CORRECTED), 32'h0000_0041);
  @(negedge clk);
  u_ctrl.u_regs.counter_r[0] = 32'h1234_FFFF;
  pulse_errors(ERR_SOURCES, 0, 0);
  rd(22'(REG_ERR_CORRECTED), 32'h1235_0000 + 32'(ERR_SOURCES - 1));
  @(negedge clk);
  u_ctrl.u_regs.counter_r[0] = 32'hFFFF_FFC0;
  pulse_errors(ERR_SOURCES, 0, 0);
  rd(22'(REG_ERR_CORRECTED), 32'hFFFF_FFC0 + 32'(ERR_SOURCES));
  @(negedge clk);
  u_ctrl.u_regs.counter_r[0] = 32'hFFFF_FFFF - 32'(ERR_SOURCES);
  pulse_errors(ERR_SOURCES, 0, 0);
  rd(22'(REG_ERR_CORRECTED), 32'hFFFF_FFFF);
  // a clear keeps the events of its own cycle
  @(negedge clk);
  u_ctrl.u_regs.counter_r[0] = 32'hFFFF_FFF0;
  err_corrected = '0;
  err_corrected[0] = 1'b1;
  clear_seen = 1'b0;
  fork
    wr(22'(REG_ERR_CORRECTED), 0);
    begin
      do @(negedge clk); while (!u_ctrl.u_regs.counter_clear[0]);
      @(negedge clk);
      check(u_ctrl.u_regs.counter_r[0] == 32'd1, $sformatf(
            "clear with an event in its cycle left %0h", u_ctrl.u_regs.counter_r[0]));
      clear_seen = 1'b1;
    end
  join
  err_corrected = '0;
  check(clear_seen, "clear of ERR_CORRECTED seen");
  wr(22'(REG_ERR_CORRECTED), 0);
  rd(22'(REG_ERR_CORRECTED), 32'd0);
  // interrupt status, enables and the output
  wr(22'(REG_IRQ_STATUS), 32'hF);
  @(negedge clk);
  // stale answers of every thread, a dropped packet and a failed line write in one cycle
  err_mesh = MESH_ERR_W'(NUM_THREADS + 2);
  err_axi  = 1'b1;
  @(negedge clk);
  err_mesh = '0;
  err_axi  = 1'b0;
  rd(22'(REG_ERR_MESH), 32'(NUM_THREADS + 2));
  rd(22'(REG_ERR_AXI), 32'd1);
  // a write clears its own counter and no other
  wr(22'(REG_ERR_MESH), 32'h0);
  wr(22'(REG_IRQ_STATUS), 32'h0);
  rd(22'(REG_ERR_MESH), 32'd0);
  rd(22'(REG_ERR_AXI), 32'd1);
  wr(22'(REG_ERR_AXI), 32'h0);
  rd(22'(REG_ERR_AXI), 32'd0);
  wr(22'(REG_IRQ_ENABLE), 32'h4);
  check(!irq, "irq without status");
  wr(22'(REG_BLK_CMD_LO), 32'h0);
  wr(22'(REG_BLK_CMD_HI), 32'h4000_0000);
  @(negedge clk);
  block_done = 1'b1;
  @(negedge clk);
  block_done = 1'b0;
  repeat (2) @(negedge clk);
  check(irq, "irq on block done");
  rd(22'(REG_IRQ_STATUS), 32'h6);
  wr(22'(REG_IRQ_STATUS), 32'h4);
  repeat (2) @(negedge clk);
  check(!irq, "irq after clear");
  rd(22'(REG_IRQ_STATUS), 32'h2);
  wr(22'(REG_IRQ_ENABLE), 32'h0);
  // tick period
  wr(22'(REG_TICK_PERIOD), 32'd10);
  repeat (5) @(negedge clk);
  ticks_before = ticks;
  repeat (200) @(negedge clk);
  check(ticks - ticks_before == 20, $sformatf(
        "%0d ticks in 200 cycles, expected 20", ticks - ticks_before));
  wr(22'(REG_ERR_ACCESS), 32'h0);
  lite_write(22'(REG_TICK_PERIOD), 32'd0, 4'hF, resp);
  check(resp == SLVERR, "TICK_PERIOD 0 accepted");
  rd(22'(REG_TICK_PERIOD), 32'd10);
  rd(22'(REG_ERR_ACCESS), 32'd1);
  ticks_before = ticks;
  repeat (100) @(negedge clk);
  check(ticks - ticks_before == 10, "tick stopped by a refused period of 0");
  wr(22'(REG_TICK_PERIOD), 32'd4096);
endtask

// block command queue: accepted commands reach the engine, refused ones change nothing
task automatic case_block();
  logic [1:0] resp;
  logic [31:0] status;
  logic [3:0] tag;
  logic [31:0] done_before;
  int pulses;
  $display("block engine registers");
  wr(22'(REG_ERR_ACCESS), 32'h0);
  wr(22'(REG_IRQ_STATUS), 32'hF);
  lite_read(22'(REG_BLK_STATUS), status, resp);
  check(status[6:4] == 3'd0 && status[8] == 1'b0, $sformatf("BLK_STATUS %h while idle", status));
  tag = status[3:0];
  pulses = cmd_pulses;
  lite_read(22'(REG_BLK_DONE), done_before, resp);

  // four commands fill the queue
  for (int i = 0; i < 4; i++) begin
    wr(22'(REG_BLK_CMD_LO), 32'h0001_0000 + 32'(i << 10));
    wr(22'(REG_BLK_CMD_HI), 32'h4000_0000 | 32'(i << 16));
    repeat (2) @(negedge clk);
    check(cmd_pulses == pulses + i + 1, "accepted command not passed to the engine");
    check(last_cmd == {32'h4000_0000 | 32'(i << 16), 32'h0001_0000 + 32'(i << 10)},
          $sformatf("engine got command %h", last_cmd));
  end
  rd(22'(REG_BLK_STATUS), {23'd0, 1'b0, 1'b0, 3'd4, 4'(tag + 4'd4)});
  rd(22'(REG_BLK_DONE), done_before & ~(32'hF << tag));
  rd(22'(REG_BLK_CMD_HI), 32'h4003_0000);

  // a fifth command, a reserved kind and a block beyond MEM_SIZE are refused
  wr(22'(REG_BLK_CMD_LO), 32'h0);
  lite_write(22'(REG_BLK_CMD_HI), 32'h4000_0000, 4'hF, resp);
  check(resp == SLVERR, "fifth command accepted");
  rd(22'(REG_BLK_CMD_HI), 32'h4003_0000);
  thread_access(MOP_STORE, SIZE_W, 12'(REG_BLK_CMD_HI), 32'h4000_0000);
  check(th_last.err && th_last.ack, "thread command into a full queue accepted");
  repeat (2) @(negedge clk);
  check(cmd_pulses == pulses + 4, "refused command passed to the engine");
  @(negedge clk);
  block_done = 1'b1;
  block_err = 1'b0;
  @(negedge clk);
  block_done = 1'b1;
  block_err = 1'b1;
  @(negedge clk);
  block_done = 1'b0;
  block_err = 1'b0;
  lite_write(22'(REG_BLK_CMD_HI), 32'hC000_0000, 4'hF, resp);
  check(resp == SLVERR, "reserved kind accepted");
  // with the top bank defective the last blocks lie beyond MEM_SIZE
  wr(22'(REG_BANK_DEFECT), 32'h80);
  lite_write(22'(REG_BLK_CMD_HI),
             32'h4000_0000 | 32'(((NUM_BANKS - 1) * BANK_ROWS * 32) >> 10 << 16), 4'hF, resp);
  check(resp == SLVERR, "block beyond MEM_SIZE accepted");
  wr(22'(REG_BANK_DEFECT), 32'h0);
  rd(22'(REG_ERR_ACCESS), 32'd4);
  rd(22'(REG_BLK_STATUS), {23'd0, 1'b0, 1'b0, 3'd2, 4'(tag + 4'd4)});
  rd(22'(REG_BLK_DONE), (done_before & ~(32'hF << tag)) | (32'(3) << tag));
  rd(22'(REG_BLK_ERROR), 32'(2) << tag);
  rd(22'(REG_IRQ_STATUS), 32'hC);

  // completions of the last two, one more command reuses no tag early
  @(negedge clk);
  block_done = 1'b1;
  repeat (2) @(negedge clk);
  block_done = 1'b0;
  rd(22'(REG_BLK_DONE), done_before | (32'(15) << tag));
  rd(22'(REG_BLK_ERROR), 32'(2) << tag);
  wr(22'(REG_BLK_CMD_HI), 32'h0000_0000);
  rd(22'(REG_BLK_STATUS), {23'd0, 1'b0, 1'b0, 3'd1, 4'(tag + 4'd5)});
  @(negedge clk);
  block_done = 1'b1;
  @(negedge clk);
  block_done = 1'b0;
  block_idle = 1'b0;
  rd(22'(REG_BLK_STATUS), {23'd0, 1'b1, 1'b0, 3'd0, 4'(tag + 4'd5)});
  block_idle = 1'b1;

  // stale scratchpad accesses and the engine's ECC events reach their counters
  wr(22'(REG_ERR_ACCESS), 32'h0);
  wr(22'(REG_ERR_CORRECTED), 32'h0);
  wr(22'(REG_ERR_UNCORRECTED), 32'h0);
  @(negedge clk);
  err_stale = '1;
  block_corrected = 4'b1011;
  block_uncorrected = 4'b0100;
  @(negedge clk);
  err_stale = '0;
  block_corrected = '0;
  block_uncorrected = '0;
  rd(22'(REG_ERR_ACCESS), 32'(NUM_SLICES));
  rd(22'(REG_ERR_CORRECTED), 32'd3);
  rd(22'(REG_ERR_UNCORRECTED), 32'd1);
  wr(22'(REG_IRQ_STATUS), 32'hF);
endtask

// the cluster resets under transfers in flight; the fabric side stays up
task automatic case_cluster_reset();
  logic [31:0] data;
  logic [1:0] resp;
  logic got_b;
  logic got_r;
  $display("cluster reset in mid-traffic");
  @(negedge clk);
  awvalid = 1'b1;
  awaddr  = WINDOW | 22'h3000;
  wvalid  = 1'b1;
  wdata   = 32'h1234_5678;
  wstrb   = 4'hF;
  arvalid = 1'b1;
  araddr  = WINDOW | 22'h3004;
  got_b   = 1'b0;
  got_r   = 1'b0;
  fork
    begin
      do @(posedge clk); while (!(awready && wready));
      @(negedge clk);
      awvalid = 1'b0;
      wvalid  = 1'b0;
    end
    begin
      do @(posedge clk); while (!arready);
      @(negedge clk);
      arvalid = 1'b0;
    end
  join
  repeat (2) @(negedge clk);
  rst_n   = 1'b0;
  // nothing is accepted while the cluster is in reset
  awvalid = 1'b1;
  wvalid  = 1'b1;
  arvalid = 1'b1;
  awaddr  = 22'h100;
  araddr  = 22'(REG_ID);
  bready  = 1'b1;
  rready  = 1'b1;
  for (int c = 0; c < 6; c++) begin
    @(posedge clk);
    check(!awready && !wready && !arready, "transfer accepted during cluster reset");
    if (bvalid) begin
      got_b = 1'b1;
      check(bresp == SLVERR, "write in flight not answered with SLVERR");
    end
    if (rvalid) begin
      got_r = 1'b1;
      check(rresp == SLVERR, "read in flight not answered with SLVERR");
    end
  end
  check(got_b && got_r, "transfers in flight not answered during cluster reset");
  // the first cycle after reset takes the waiting transfers
  @(negedge clk);
  rst_n = 1'b1;
  @(posedge clk);
  check(arready && awready && wready, "transfer not taken in the first cycle after reset");
  @(negedge clk);
  awvalid = 1'b0;
  wvalid  = 1'b0;
  arvalid = 1'b0;
  got_b   = 1'b0;
  got_r   = 1'b0;
  for (int c = 0; c < 20 && !(got_b && got_r); c++) begin
    @(posedge clk);
    if (bvalid) begin
      got_b = 1'b1;
      check(bresp == OKAY, "write after cluster reset");
    end
    if (rvalid) begin
      got_r = 1'b1;
      check(rresp == OKAY && rdata == CLUSTER_MAGIC, "read after cluster reset");
    end
  end
  check(got_b && got_r, "no answer after cluster reset");
  @(negedge clk);
  bready = 1'b0;
  rready = 1'b0;
  rd(22'h100, 32'h1234_5678);
  rd(22'(REG_BOOT_PC), 32'h8000_0000);
  rd(WINDOW | 22'h3000, 32'h0);
endtask

// the fabric resets under transfers in flight; the cluster stays up
task automatic case_fabric_reset();
  logic got;
  int waited;
  $display("fabric reset in mid-traffic");
  wr(22'(REG_BOOT_PC), 32'h8000_4000);
  @(negedge clk);
  arvalid = 1'b1;
  araddr  = WINDOW | 22'h40;
  awvalid = 1'b1;
  awaddr  = WINDOW | 22'h80;
  wvalid  = 1'b1;
  wdata   = 32'hCAFE_F00D;
  wstrb   = 4'hF;
  fork
    begin
      do @(posedge clk); while (!arready);
      @(negedge clk);
      arvalid = 1'b0;
    end
    begin
      do @(posedge clk); while (!(awready && wready));
      @(negedge clk);
      awvalid = 1'b0;
      wvalid  = 1'b0;
    end
  join
  @(negedge clk);
  axi_rst_n = 1'b0;
  repeat (3) @(negedge clk);
  // a register read offered in the first cycle after the fabric reset waits until the window
  // answers still owed have been absorbed, and then gets its own answer
  axi_rst_n = 1'b1;
  arvalid = 1'b1;
  araddr = 22'(REG_BOOT_PC);
  @(posedge clk);
  check(!arready && !awready && !wready, "transfer taken while the window still owes answers");
  waited = 0;
  while (!arready && waited < 40) begin
    @(posedge clk);
    waited++;
  end
  check(arready, "read not taken after the owed answers");
  @(negedge clk);
  arvalid = 1'b0;
  rready = 1'b1;
  bready = 1'b1;
  got = 1'b0;
  for (int c = 0; c < 40; c++) begin
    @(posedge clk);
    check(!bvalid, "dropped write answered after fabric reset");
    if (rvalid) begin
      check(!got, "two read answers");
      got = 1'b1;
      check(rresp == OKAY && rdata == 32'h8000_4000, $sformatf(
            "read after fabric reset returned %08x", rdata));
    end
  end
  check(got, "no answer after fabric reset");
  @(negedge clk);
  rready = 1'b0;
  bready = 1'b0;
  // the write in flight was done by the cluster
  rd(WINDOW | 22'h80, 32'hCAFE_F00D);
  wr(22'h108, 32'h7);
  rd(22'h108, 32'h7);
endtask

// a one-cycle cluster reset under a window write: the write is answered with SLVERR, and a
// register write offered in the first cycle after the pulse is taken and answered
task automatic case_reset_pulse();
  logic got_b;
  int waited;
  $display("one-cycle cluster reset under a write");
  wr(22'h10C, 32'h0);
  @(negedge clk);
  awvalid = 1'b1;
  awaddr  = WINDOW | 22'h3040;
  wvalid  = 1'b1;
  wdata   = 32'h0BAD_0BAD;
  wstrb   = 4'hF;
  do @(posedge clk); while (!(awready && wready));
  @(negedge clk);
  awvalid = 1'b0;
  wvalid  = 1'b0;
  bready  = 1'b1;
  repeat (2) @(negedge clk);
  rst_n   = 1'b0;
  awvalid = 1'b1;
  wvalid  = 1'b1;
  awaddr  = 22'h10C;
  wdata   = 32'h600D_0001;
  got_b   = 1'b0;
  @(posedge clk);
  check(!awready && !wready && !arready, "transfer accepted during a one-cycle reset");
  @(negedge clk);
  rst_n = 1'b1;
  waited = 0;
  while (waited < 40) begin
    @(posedge clk);
    if (bvalid) begin
      check(bresp == SLVERR && !got_b, "write under the pulse not answered once with SLVERR");
      got_b = 1'b1;
    end
    if (awready && wready) break;
    waited++;
  end
  check(got_b && awready && wready, "write after the pulse not taken");
  @(negedge clk);
  awvalid = 1'b0;
  wvalid  = 1'b0;
  got_b   = 1'b0;
  for (int c = 0; c < 20 && !got_b; c++) begin
    @(posedge clk);
    if (bvalid) begin
      got_b = 1'b1;
      check(bresp == OKAY, "write after the pulse not answered with OKAY");
    end
  end
  check(got_b, "write after the pulse never answered");
  @(negedge clk);
  bready = 1'b0;
  rd(22'h10C, 32'h600D_0001);
  while (!mem_ready) begin
    @(negedge clk);
  end
endtask

// resets at every point of a window access: exactly one answer before a cluster reset ends,
// none after a fabric reset, and the port works afterwards
task automatic case_reset_sweep();
  int answers;
  int late;
  logic [1:0] last_resp;
  $display("resets at every point of an access");
  for (int d = 0; d < 16; d++) begin
    logic fabric;
    fabric = d[0];
    @(negedge clk);
    if (d[1]) begin
      arvalid = 1'b1;
      araddr  = WINDOW | 22'h40;
    end else begin
      awvalid = 1'b1;
      wvalid  = 1'b1;
      awaddr  = WINDOW | 22'h60;
      wdata   = 32'(d);
      wstrb   = 4'hF;
    end
    rready = 1'b1;
    bready = 1'b1;
    do @(posedge clk); while (!(arready || (awready && wready)));
    @(negedge clk);
    arvalid = 1'b0;
    awvalid = 1'b0;
    wvalid = 1'b0;
    answers = 0;
    last_resp = OKAY;
    for (int c = 0; c < d / 2; c++) begin
      @(posedge clk);
      if (rvalid || bvalid) begin
        answers++;
        last_resp = rvalid ? rresp : bresp;
      end
      @(negedge clk);
    end
    if (fabric) begin
      axi_rst_n = 1'b0;
    end else begin
      rst_n = 1'b0;
    end
    for (int c = 0; c < 3; c++) begin
      @(posedge clk);
      if (!fabric && (rvalid || bvalid)) begin
        answers++;
        last_resp = rvalid ? rresp : bresp;
      end
      @(negedge clk);
    end
    axi_rst_n = 1'b1;
    rst_n = 1'b1;
    late = 0;
    for (int c = 0; c < 40; c++) begin
      @(posedge clk);
      if (rvalid || bvalid) begin
        answers++;
        late++;
        last_resp = rvalid ? rresp : bresp;
      end
    end
    @(negedge clk);
    rready = 1'b0;
    bready = 1'b0;
    if (fabric) begin
      check(answers <= 1 && late == 0, $sformatf(
            "fabric reset after %0d cycles: %0d answers", d / 2, answers));
    end else begin
      check(answers == 1, $sformatf("cluster reset after %0d cycles: %0d answers", d / 2, answers));
    end
    rd(22'(REG_ID), CLUSTER_MAGIC);
    while (!mem_ready) begin
      @(negedge clk);
    end
    rd(WINDOW | 22'h40, 32'h0);
  end
endtask

task automatic run_cases();
  case_memory_ready();
  case_mailboxes();
  case_slverr();
  case_window();
  case_ecc();
  case_run_control();
  case_counters();
  case_block();
  case_fabric_reset();
  case_cluster_reset();
  case_reset_pulse();
  case_reset_sweep();
endtask
