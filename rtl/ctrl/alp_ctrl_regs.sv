module alp_ctrl_regs
  import alp_pkg::*, alp_cfg_pkg::*;
#(
  parameter int unsigned ERR_SOURCES = 1
) (
  input logic i_clk,
  input logic i_rst_n,

  input logic [CLUSTER_W-1:0] i_cluster_id,

  // one register access a cycle
  input  logic        i_acc_valid,
  input  logic        i_acc_write,
  input  logic [11:0] i_acc_addr,
  input  logic [31:0] i_acc_wdata,
  output logic [31:0] o_acc_rdata,
  output logic        o_acc_err,

  // run control
  output logic [           31:0] o_boot_pc,
  output logic [NUM_THREADS-1:0] o_start,
  output logic [NUM_THREADS-1:0] o_stop,
  input  logic [NUM_THREADS-1:0] i_running,
  input  logic [NUM_THREADS-1:0] i_stopped,
  output logic [NUM_THREADS-1:0] o_msip,
  output logic                   o_tick,

  // barrier
  output logic [ NUM_THREADS-1:0] o_thread_enable,
  output logic [NUM_BARRIERS-1:0] o_bar_scope,
  output logic [ NUM_THREADS-1:0] o_mbar_preset_valid,
  output logic [      MBAR_W-1:0] o_mbar_preset,
  output logic                    o_bar_join,

  // defect maps
  output logic      [MAX_BANKS-1:0] o_bank_defect,
  output mem_size_t                 o_mem_size,
  output subst_t                    o_slice_subst,
  input  logic                      i_mem_ready,
  input  logic                      i_block_idle,

  // events
  input  logic [ERR_SOURCES-1:0] i_err_corrected,
  input  logic [ERR_SOURCES-1:0] i_err_uncorrected,
  input  logic [ERR_SOURCES-1:0] i_err_tag,
  input  logic [MESH_ERR_W-1:0] i_err_mesh,
  input  logic                   i_err_axi,
  input  logic [            2:0] i_err_access,
  input  logic [ NUM_SLICES-1:0] i_err_stale,
  output logic                   o_irq,

  // block engine commands and completions
  output logic        o_block_cmd_valid,
  output logic [63:0] o_block_cmd,
  input  logic        i_block_done,
  input  logic        i_block_err,

  // trace unit
  output logic                   o_trace_enable,
  output logic                   o_trace_stall,
  output logic                   o_trace_stop_mode,
  output logic [NUM_THREADS-1:0] o_trace_mask,
  output logic [TRACE_PTR_W-1:0] o_trace_rptr,
  output logic                   o_trace_lost_clear,
  output logic                   o_trace_data_wait,
  input  logic                   i_trace_active,
  input  logic                   i_trace_full,
  input  logic                   i_trace_stopped,
  input  logic                   i_trace_wrapped,
  input  logic [TRACE_PTR_W-1:0] i_trace_wptr,
  input  logic [           31:0] i_trace_lost,
  input  logic                   i_trace_full_set,
  input  logic                   i_trace_stopped_set,
  input  logic [           63:0] i_trace_data,
  input  logic                   i_trace_data_valid,
  input  logic [TRACE_PTR_W-1:0] i_trace_data_ptr
);

  localparam int unsigned NUM_COUNTERS = 6;
  localparam int unsigned CNT_CORRECTED = 0;
  localparam int unsigned CNT_UNCORRECTED = 1;
  localparam int unsigned CNT_TAG = 2;
  localparam int unsigned CNT_MESH = 3;
  localparam int unsigned CNT_AXI = 4;
  localparam int unsigned CNT_ACCESS = 5;
  localparam int unsigned INC_W = $clog2(ERR_SOURCES + NUM_SLICES + NUM_THREADS + 6);
  localparam int unsigned NUM_MAILBOXES = 32;
  localparam int unsigned IRQ_BITS = 6;
  localparam int unsigned IRQ_UNCORRECTED = 0;
  localparam int unsigned IRQ_MESH = 1;
  localparam int unsigned IRQ_BLOCK_DONE = 2;
  localparam int unsigned IRQ_BLOCK_ERR = 3;
  localparam int unsigned IRQ_TRACE_FULL = 4;
  localparam int unsigned IRQ_TRACE_STOPPED = 5;
  localparam int unsigned TRACE_CTRL_BITS = 3;
  localparam int unsigned TRACE_ENABLE = 0;
  localparam int unsigned TRACE_STALL = 1;
  localparam int unsigned TRACE_STOP_MODE = 2;
  localparam logic [31:0] BOOT_PC_RESET = 32'h8000_0000;
  localparam logic [31:0] TICK_PERIOD_RESET = 32'd4096;
  localparam logic [11:0] MAILBOX_BASE = 12'h100;
  localparam int unsigned BANK_BYTES_LOG2 = $clog2(BANK_BYTES);
  localparam logic [MAX_BANKS-1:0] BANKS_ABSENT = ~MAX_BANKS'((1 << NUM_BANKS) - 1);
  localparam logic [MAX_QUADS-1:0] QUADS_ABSENT = ~MAX_QUADS'((1 << NUM_QUADS) - 1);
  localparam int unsigned BLK_TAGS = 1 << BLK_TAG_W;
  localparam int unsigned BLK_COUNT_W = $clog2(BLK_QUEUE_DEPTH + 1);

  logic [31:0] boot_pc_r;
  logic [NUM_THREADS-1:0] msip_r;
  logic [MAX_BANKS-1:0] bank_defect_r;
  logic [MAX_QUADS-1:0] quad_defect_r;
  logic [NUM_BARRIERS-1:0] bar_scope_r;
  logic [31:0] tick_period_r;
  logic [31:0] tick_count_r;
  logic tick_r;
  logic [IRQ_BITS-1:0] irq_enable_r;
  logic [IRQ_BITS-1:0] irq_status_r;
  logic irq_r;
  // public so that a testbench can start a counter just below the top
  logic [NUM_COUNTERS-1:0][31:0] counter_r  /* verilator public_flat_rw */;
  logic [NUM_MAILBOXES-1:0][31:0] mailbox_r;
  logic [NUM_THREADS-1:0] start_r;
  logic [NUM_THREADS-1:0] stop_r;
  logic [NUM_THREADS-1:0] preset_valid_r;
  logic join_r;
  logic [MBAR_W-1:0] preset_r;
  mem_size_t mem_size_r;
  subst_t subst_r;
  logic [31:0] blk_cmd_lo_r;
  logic [31:0] blk_cmd_hi_r;
  logic [BLK_COUNT_W-1:0] blk_count_r;
  logic [BLK_TAG_W-1:0] blk_tag_r;
  logic [BLK_TAG_W-1:0] blk_done_tag_r;
  logic [BLK_TAGS-1:0] blk_done_r;
  logic [BLK_TAGS-1:0] blk_error_r;
  logic [TRACE_CTRL_BITS-1:0] trace_ctrl_r;
  logic [NUM_THREADS-1:0] trace_mask_r;
  logic [TRACE_PTR_W-1:0] trace_rptr_r;
  logic trace_lost_clear_r;
  logic trace_lost_clear_late_r;
  logic trace_data_ready_r;

  logic wr;
  logic all_stopped;
  logic defect_refused;
  logic tick_refused;
  logic blk_write;
  logic blk_refused;
  logic blk_accept;
  blk_cmd_t blk_cmd;
  logic is_mailbox;
  logic [4:0] mailbox_idx;
  logic [NUM_THREADS-1:0] thread_enable;
  logic [31:0] stopped_view;
  logic [31:0] running_view;

  assign wr = i_acc_valid && i_acc_write;

  // a TRACE_DATA_HI read moves the read pointer on, but not while tracing is active
  logic trace_advance;
  logic trace_rptr_moves;

  assign trace_advance = i_acc_valid && !i_acc_write && (i_acc_addr == REG_TRACE_DATA_HI)
                         && !i_trace_active;
  assign trace_rptr_moves = trace_advance || (wr && i_acc_addr == REG_TRACE_RPTR);
  assign is_mailbox = (i_acc_addr[11:7] == MAILBOX_BASE[11:7]);
  assign mailbox_idx = i_acc_addr[6:2];
  assign all_stopped = (&i_stopped) && i_block_idle;
  assign defect_refused = wr && !all_stopped
                          && (i_acc_addr == REG_BANK_DEFECT || i_acc_addr == REG_QUAD_DEFECT);

  // a period of zero would stop every remote and line-write timeout, so it is refused
  assign tick_refused = wr && (i_acc_addr == REG_TICK_PERIOD) && (i_acc_wdata == '0);

  // a command is refused when the queue is full, its kind is reserved or its local block
  // lies at or above MEM_SIZE
  assign blk_cmd = blk_cmd_t'({i_acc_wdata, blk_cmd_lo_r});
  assign blk_write = wr && (i_acc_addr == REG_BLK_CMD_HI);
  assign blk_refused = blk_write && ((blk_count_r == BLK_COUNT_W'(BLK_QUEUE_DEPTH))
                                     || (blk_cmd.kind == BLK_KIND_RESERVED)
                                     || ({1'b0, blk_cmd.local_block, BLK_BYTES_LOG2'(0)} >= mem_size_r));
  assign blk_accept = blk_write && !blk_refused;

  for (genvar t = 0; t < NUM_THREADS; t++) begin : g_enable
    assign thread_enable[t] = !quad_defect_r[t/THREADS_PER_QUAD];
  end

  // absent threads read as stopped and never running
  always_comb begin
    stopped_view = '1;
    stopped_view[NUM_THREADS-1:0] = i_stopped;
    running_view = '0;
    running_view[NUM_THREADS-1:0] = i_running;
  end

  // register writes
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      boot_pc_r <= BOOT_PC_RESET;
      msip_r <= '0;
      bank_defect_r <= BANKS_ABSENT;
      quad_defect_r <= QUADS_ABSENT;
      bar_scope_r <= '0;
      tick_period_r <= TICK_PERIOD_RESET;
      irq_enable_r <= '0;
      blk_cmd_lo_r <= '0;
      blk_cmd_hi_r <= '0;
      mailbox_r <= '0;
      start_r <= '0;
      stop_r <= '0;
      preset_valid_r <= '0;
      join_r <= 1'b0;
      preset_r <= '0;
      trace_ctrl_r <= '0;
      trace_mask_r <= '0;
      trace_rptr_r <= '0;
      trace_lost_clear_r <= 1'b0;
      trace_lost_clear_late_r <= 1'b0;
    end else begin
      start_r <= '0;
      stop_r <= '0;
      preset_valid_r <= '0;
      join_r <= 1'b0;
      trace_lost_clear_r <= 1'b0;
      trace_lost_clear_late_r <= trace_lost_clear_r;

      // a full buffer in stop mode clears the enable, unless a write sets it in that cycle
      if (i_trace_full_set) begin
        trace_ctrl_r[TRACE_ENABLE] <= 1'b0;
      end
      if (trace_advance) begin
        trace_rptr_r <= trace_rptr_r + 1'b1;
      end
      if (wr) begin
        case (i_acc_addr)
          REG_BOOT_PC: boot_pc_r <= i_acc_wdata;
          REG_RUN_START: start_r <= i_acc_wdata[NUM_THREADS-1:0] & i_stopped & thread_enable;
          REG_RUN_STOP: stop_r <= i_acc_wdata[NUM_THREADS-1:0];
          REG_MSIP_SET: msip_r <= msip_r | i_acc_wdata[NUM_THREADS-1:0];
          REG_MSIP_CLEAR: msip_r <= msip_r & ~i_acc_wdata[NUM_THREADS-1:0];
          REG_BANK_DEFECT: begin
            if (all_stopped) begin
              bank_defect_r <= i_acc_wdata[MAX_BANKS-1:0] | BANKS_ABSENT;
            end
          end
          REG_QUAD_DEFECT: begin
            if (all_stopped) begin
              quad_defect_r <= i_acc_wdata[MAX_QUADS-1:0] | QUADS_ABSENT;
            end
          end
          REG_BAR_SCOPE: bar_scope_r <= i_acc_wdata[NUM_BARRIERS-1:0];
          REG_BAR_PRESET: begin
            preset_valid_r <= i_stopped & thread_enable;
            join_r <= 1'b1;
            preset_r <= i_acc_wdata[MBAR_W-1:0];
          end
          REG_TICK_PERIOD: begin
            if (!tick_refused) begin
              tick_period_r <= i_acc_wdata;
            end
          end
          REG_BLK_CMD_LO: blk_cmd_lo_r <= i_acc_wdata;
          REG_BLK_CMD_HI: begin
            if (!blk_refused) begin
              blk_cmd_hi_r <= i_acc_wdata;
            end
          end
          REG_IRQ_ENABLE: irq_enable_r <= i_acc_wdata[IRQ_BITS-1:0];
          REG_TRACE_CTRL: trace_ctrl_r <= i_acc_wdata[TRACE_CTRL_BITS-1:0];
          REG_TRACE_MASK: trace_mask_r <= i_acc_wdata[NUM_THREADS-1:0];
          REG_TRACE_RPTR: trace_rptr_r <= i_acc_wdata[TRACE_PTR_W-1:0];
          REG_TRACE_LOST: trace_lost_clear_r <= 1'b1;
          default: begin
            if (is_mailbox) begin
              mailbox_r[mailbox_idx] <= i_acc_wdata;
            end
          end
        endcase
      end
    end
  end

  assign o_acc_err = defect_refused || tick_refused || blk_refused;

  // block command queue, per-command status by tag
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      blk_count_r <= '0;
      blk_tag_r <= '0;
      blk_done_tag_r <= '0;
      blk_done_r <= '0;
      blk_error_r <= '0;
    end else begin
      blk_count_r <= blk_count_r + BLK_COUNT_W'(blk_accept) - BLK_COUNT_W'(i_block_done);
      if (blk_accept) begin
        blk_tag_r <= blk_tag_r + 1'b1;
        blk_done_r[blk_tag_r] <= 1'b0;
        blk_error_r[blk_tag_r] <= 1'b0;
      end
      if (i_block_done) begin
        blk_done_tag_r <= blk_done_tag_r + 1'b1;
        blk_done_r[blk_done_tag_r] <= 1'b1;
        blk_error_r[blk_done_tag_r] <= i_block_err;
      end
    end
  end

  assign o_block_cmd_valid = blk_accept;
  assign o_block_cmd = blk_cmd;

  // register reads
  always_comb begin
    o_acc_rdata = '0;
    case (i_acc_addr)
      REG_ID: o_acc_rdata = CLUSTER_MAGIC;
      REG_CONFIG: begin
        o_acc_rdata[3:0]   = 4'(NUM_QUADS);
        o_acc_rdata[7:4]   = 4'(NUM_SLICES);
        o_acc_rdata[11:8]  = 4'(NUM_BANKS);
        o_acc_rdata[15:12] = i_cluster_id;
      end
      REG_BOOT_PC: o_acc_rdata = boot_pc_r;
      REG_MEM_STATUS: o_acc_rdata[0] = i_mem_ready;
      REG_RUNNING: o_acc_rdata = running_view;
      REG_STOPPED: o_acc_rdata = stopped_view;
      REG_MSIP: o_acc_rdata[NUM_THREADS-1:0] = msip_r;
      REG_BANK_DEFECT: o_acc_rdata[MAX_BANKS-1:0] = bank_defect_r;
      REG_QUAD_DEFECT: o_acc_rdata[MAX_QUADS-1:0] = quad_defect_r;
      REG_MEM_SIZE: o_acc_rdata = 32'(mem_size_r);
      REG_SLICE_SUBST: o_acc_rdata[MAX_SLICES*SLICE_W-1:0] = subst_r;
      REG_BAR_SCOPE: o_acc_rdata[NUM_BARRIERS-1:0] = bar_scope_r;
      REG_TICK_PERIOD: o_acc_rdata = tick_period_r;
      REG_IRQ_ENABLE: o_acc_rdata[IRQ_BITS-1:0] = irq_enable_r;
      REG_IRQ_STATUS: o_acc_rdata[IRQ_BITS-1:0] = irq_status_r;
      REG_ERR_CORRECTED: o_acc_rdata = counter_r[CNT_CORRECTED];
      REG_ERR_UNCORRECTED: o_acc_rdata = counter_r[CNT_UNCORRECTED];
      REG_ERR_TAG: o_acc_rdata = counter_r[CNT_TAG];
      REG_ERR_MESH: o_acc_rdata = counter_r[CNT_MESH];
      REG_ERR_AXI: o_acc_rdata = counter_r[CNT_AXI];
      REG_ERR_ACCESS: o_acc_rdata = counter_r[CNT_ACCESS];
      REG_BLK_CMD_LO: o_acc_rdata = blk_cmd_lo_r;
      REG_BLK_CMD_HI: o_acc_rdata = blk_cmd_hi_r;
      REG_BLK_STATUS: begin
        o_acc_rdata[BLK_TAG_W-1:0] = blk_tag_r;
        o_acc_rdata[BLK_TAG_W+:BLK_COUNT_W] = blk_count_r;
        o_acc_rdata[8] = !i_block_idle;
      end
      REG_BLK_DONE: o_acc_rdata[BLK_TAGS-1:0] = blk_done_r;
      REG_BLK_ERROR: o_acc_rdata[BLK_TAGS-1:0] = blk_error_r;
      REG_TRACE_CTRL: o_acc_rdata[TRACE_CTRL_BITS-1:0] = trace_ctrl_r;
      REG_TRACE_MASK: o_acc_rdata[NUM_THREADS-1:0] = trace_mask_r;
      REG_TRACE_STATUS: begin
        o_acc_rdata[0] = i_trace_active;
        o_acc_rdata[1] = i_trace_full;
        o_acc_rdata[2] = i_trace_stopped;
        o_acc_rdata[3] = i_trace_wrapped;
      end
      REG_TRACE_WPTR: o_acc_rdata[TRACE_PTR_W-1:0] = i_trace_wptr;
      // The trace unit registers the clear pulse before it reloads the count, so the count
      // reads 0 in the two cycles after the write in place of the old value.
      REG_TRACE_LOST: begin
        if (!trace_lost_clear_r && !trace_lost_clear_late_r) begin
          o_acc_rdata = i_trace_lost;
        end
      end
      REG_TRACE_RPTR: o_acc_rdata[TRACE_PTR_W-1:0] = trace_rptr_r;
      REG_TRACE_DATA_LO: o_acc_rdata = i_trace_active ? '0 : i_trace_data[31:0];
      REG_TRACE_DATA_HI: o_acc_rdata = i_trace_active ? '0 : i_trace_data[63:32];
      default: begin
        if (is_mailbox) begin
          o_acc_rdata = mailbox_r[mailbox_idx];
        end
      end
    endcase
  end

  // error counters
  logic [NUM_COUNTERS-1:0][INC_W-1:0] increment;
  logic [NUM_COUNTERS-1:0] counter_clear;

  assign increment[CNT_CORRECTED] = INC_W'($countones(i_err_corrected));
  assign increment[CNT_UNCORRECTED] = INC_W'($countones(i_err_uncorrected));
  assign increment[CNT_TAG] = INC_W'($countones(i_err_tag));
  assign increment[CNT_MESH] = INC_W'(i_err_mesh);
  assign increment[CNT_AXI] = INC_W'(i_err_axi);
  assign increment[CNT_ACCESS] = INC_W'($countones({i_err_stale, i_err_access, defect_refused,
                                                     tick_refused, blk_refused}));

  assign counter_clear[CNT_CORRECTED] = wr && (i_acc_addr == REG_ERR_CORRECTED);
  assign counter_clear[CNT_UNCORRECTED] = wr && (i_acc_addr == REG_ERR_UNCORRECTED);
  assign counter_clear[CNT_TAG] = wr && (i_acc_addr == REG_ERR_TAG);
  assign counter_clear[CNT_MESH] = wr && (i_acc_addr == REG_ERR_MESH);
  assign counter_clear[CNT_AXI] = wr && (i_acc_addr == REG_ERR_AXI);
  assign counter_clear[CNT_ACCESS] = wr && (i_acc_addr == REG_ERR_ACCESS);

  // The increment and the clear arrive late, so the low bits take the add and the high bits
  // choose between their value and its increment, both formed from the register. A clear
  // keeps the events of its cycle.
  for (genvar c = 0; c < NUM_COUNTERS; c++) begin : g_counter
    logic [INC_W:0] low_sum;
    logic [31-INC_W:0] high;
    logic [31-INC_W:0] high_one;
    logic high_full;
    logic [31:0] counted;

    assign low_sum = {1'b0, counter_r[c][INC_W-1:0]} + (INC_W + 1)'(increment[c]);
    assign high = counter_r[c][31:INC_W];
    assign high_one = high + 1'b1;
    assign high_full = &high;

    always_comb begin
      if (!low_sum[INC_W]) begin
        counted = {high, low_sum[INC_W-1:0]};
      end else if (high_full) begin
        counted = '1;
      end else begin
        counted = {high_one, low_sum[INC_W-1:0]};
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        counter_r[c] <= '0;
      end else if (counter_clear[c]) begin
        counter_r[c] <= 32'(increment[c]);
      end else begin
        counter_r[c] <= counted;
      end
    end
  end

  // interrupts
  logic [IRQ_BITS-1:0] irq_set;

  assign irq_set[IRQ_UNCORRECTED] = (increment[CNT_UNCORRECTED] != '0);
  assign irq_set[IRQ_MESH] = (i_err_mesh != '0);
  assign irq_set[IRQ_BLOCK_DONE] = i_block_done;
  assign irq_set[IRQ_BLOCK_ERR] = i_block_err;
  assign irq_set[IRQ_TRACE_FULL] = i_trace_full_set;
  assign irq_set[IRQ_TRACE_STOPPED] = i_trace_stopped_set;

  // The record at the read pointer is ready once the trace unit reports it for the pointer
  // held here. The report lags the pointer by two cycles, so a pointer that moved in either
  // of the last two cycles is not ready, even if the report names the same index.
  logic trace_moved_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      trace_moved_r <= 1'b0;
      trace_data_ready_r <= 1'b0;
    end else begin
      trace_moved_r <= trace_rptr_moves;
      trace_data_ready_r <= !trace_rptr_moves && !trace_moved_r && i_trace_data_valid
                            && (i_trace_data_ptr == trace_rptr_r);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      irq_status_r <= '0;
      irq_r <= 1'b0;
    end else begin
      if (wr && i_acc_addr == REG_IRQ_STATUS) begin
        irq_status_r <= (irq_status_r & ~i_acc_wdata[IRQ_BITS-1:0]) | irq_set;
      end else begin
        irq_status_r <= irq_status_r | irq_set;
      end
      irq_r <= |(irq_status_r & irq_enable_r);
    end
  end

  // remote-timeout tick
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tick_count_r <= '0;
      tick_r <= 1'b0;
    end else if ((tick_count_r + 1'b1) >= tick_period_r) begin
      tick_count_r <= '0;
      tick_r <= 1'b1;
    end else begin
      tick_count_r <= tick_count_r + 1'b1;
      tick_r <= 1'b0;
    end
  end

  // memory size and slice substitution follow the defect maps
  logic [BANK_W:0] good_banks;
  logic [MAX_SLICES-1:0] slice_enable;
  subst_t subst;

  always_comb begin
    good_banks = '0;
    for (int b = 0; b < MAX_BANKS; b++) begin
      good_banks = good_banks + (BANK_W + 1)'(!bank_defect_r[b]);
    end
  end

  always_comb begin
    for (int s = 0; s < MAX_SLICES; s++) begin
      slice_enable[s] = (s < NUM_SLICES) && !quad_defect_r[s];
    end
    for (int s = 0; s < MAX_SLICES; s++) begin
      subst[s] = SLICE_W'(s);
      for (int k = MAX_SLICES - 1; k >= 1; k--) begin
        if (slice_enable[(s+k)%MAX_SLICES]) begin
          subst[s] = SLICE_W'((s + k) % MAX_SLICES);
        end
      end
      if (slice_enable[s]) begin
        subst[s] = SLICE_W'(s);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mem_size_r <= '0;
      subst_r <= '0;
    end else begin
      mem_size_r <= mem_size_t'(good_banks) << BANK_BYTES_LOG2;
      subst_r <= subst;
    end
  end

  // outputs
  assign o_boot_pc = boot_pc_r;
  assign o_start = start_r;
  assign o_stop = stop_r;
  assign o_msip = msip_r;
  assign o_tick = tick_r;
  assign o_thread_enable = thread_enable;
  assign o_bar_scope = bar_scope_r;
  assign o_mbar_preset_valid = preset_valid_r;
  assign o_mbar_preset = preset_r;
  assign o_bar_join = join_r;
  assign o_bank_defect = bank_defect_r;
  assign o_mem_size = mem_size_r;
  assign o_slice_subst = subst_r;
  assign o_irq = irq_r;
  assign o_trace_enable = trace_ctrl_r[TRACE_ENABLE];
  assign o_trace_stall = trace_ctrl_r[TRACE_STALL];
  assign o_trace_stop_mode = trace_ctrl_r[TRACE_STOP_MODE];
  assign o_trace_mask = trace_mask_r;
  assign o_trace_rptr = trace_rptr_r;
  assign o_trace_lost_clear = trace_lost_clear_r;
  assign o_trace_data_wait = !i_trace_active && !trace_data_ready_r;

  a_start_only_stopped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_start & ~thread_enable) == '0);
  a_absent_banks_defective :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (bank_defect_r & BANKS_ABSENT) == BANKS_ABSENT);
  a_defect_stable_while_running :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !all_stopped |=> $stable(
      bank_defect_r
  ) && $stable(
      quad_defect_r
  ));
  a_blk_queue_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    blk_count_r <= BLK_COUNT_W'(BLK_QUEUE_DEPTH));
  a_blk_done_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_block_done |-> (blk_count_r != '0));
  a_trace_read_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_acc_valid && !i_acc_write && !i_trace_active
    && (i_acc_addr inside {REG_TRACE_DATA_LO, REG_TRACE_DATA_HI}) |-> trace_data_ready_r);
  a_tick_period_nonzero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tick_period_r != '0);
  a_subst_enabled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (slice_enable != '0) |-> slice_enable[subst[0]]);

endmodule
