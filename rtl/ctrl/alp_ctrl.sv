module alp_ctrl
  import alp_pkg::*, alp_cfg_pkg::*;
#(
  parameter int unsigned ERR_SOURCES = NUM_SLICES + NUM_ICACHES
) (
  input logic i_clk,
  input logic i_rst_n,

  input logic [CLUSTER_W-1:0] i_cluster_id,

  // AXI4-Lite writes and reads, from the isolation stage
  input  logic                   i_lw_valid,
  output logic                   o_lw_ready,
  input  logic [LITE_ADDR_W-1:0] i_lw_addr,
  input  logic [           31:0] i_lw_data,
  input  logic [            3:0] i_lw_strb,
  output logic                   o_lw_rsp_valid,
  output logic                   o_lw_rsp_err,
  input  logic                   i_lw_rsp_ready,
  input  logic                   i_lr_valid,
  output logic                   o_lr_ready,
  input  logic [LITE_ADDR_W-1:0] i_lr_addr,
  output logic                   o_lr_rsp_valid,
  output logic [           31:0] o_lr_rsp_data,
  output logic                   o_lr_rsp_err,
  input  logic                   i_lr_rsp_ready,

  // threads, from the cache switch
  input  logic  i_req_valid,
  output logic  o_req_ready,
  input  creq_t i_req,
  output logic  o_rsp_valid,
  output crsp_t o_rsp,
  input  logic  i_rsp_ready,

  // memory window
  output logic  o_mreq_valid,
  output mreq_t o_mreq,
  input  logic  i_mreq_ready,
  input  logic  i_mrsp_valid,
  input  mrsp_t i_mrsp,
  input  logic  i_mem_ready,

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
  input  logic                      i_block_idle,

  // events
  input  logic [ERR_SOURCES-1:0] i_err_corrected,
  input  logic [ERR_SOURCES-1:0] i_err_uncorrected,
  input  logic [ERR_SOURCES-1:0] i_err_tag,
  input  logic [MESH_ERR_W-1:0] i_err_mesh,
  input  logic                   i_err_axi,
  input  logic [ NUM_SLICES-1:0] i_err_stale,
  output logic                   o_irq,

  // block engine
  output logic                  o_block_cmd_valid,
  output logic [          63:0] o_block_cmd,
  input  logic                  i_block_done,
  input  logic                  i_block_err,
  input  logic [BEAT_WORDS-1:0] i_block_err_corrected,
  input  logic [BEAT_WORDS-1:0] i_block_err_uncorrected,

  // trace unit
  output logic                   o_trace_enable,
  output logic                   o_trace_stall,
  output logic                   o_trace_stop_mode,
  output logic [NUM_THREADS-1:0] o_trace_mask,
  output logic [TRACE_PTR_W-1:0] o_trace_rptr,
  output logic                   o_trace_lost_clear,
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

  localparam int unsigned NUM_PORTS = 3;
  localparam int unsigned PORT_WRITE = 0;
  localparam int unsigned PORT_READ = 1;
  localparam int unsigned PORT_THREAD = 2;
  localparam int unsigned PORT_IDX_W = 2;

  // request holding registers
  logic lw_busy_r;
  logic [LITE_ADDR_W-1:0] lw_addr_r;
  logic [31:0] lw_data_r;
  logic [3:0] lw_strb_r;
  logic lr_busy_r;
  logic [LITE_ADDR_W-1:0] lr_addr_r;
  logic th_busy_r;
  // the upper write data, the AMO kind and the store poison do not apply to registers
  // verilator lint_off UNUSEDSIGNAL
  creq_t th_req_r;
  // verilator lint_on UNUSEDSIGNAL

  // response registers
  logic lw_rsp_valid_r;
  logic lw_rsp_err_r;
  logic lr_rsp_valid_r;
  logic [31:0] lr_rsp_data_r;
  logic lr_rsp_err_r;
  logic th_rsp_valid_r;
  crsp_t th_rsp_r;

  mem_size_t mem_size;

  assign o_lw_ready  = !lw_busy_r && !lw_rsp_valid_r;
  assign o_lr_ready  = !lr_busy_r && !lr_rsp_valid_r;
  assign o_req_ready = !th_busy_r && !th_rsp_valid_r;

  // request classification
  logic lw_window;
  logic lr_window;
  logic lw_bad;
  logic lr_bad;
  logic th_bad;

  assign lw_window = lw_addr_r[LITE_WINDOW_BIT];
  assign lr_window = lr_addr_r[LITE_WINDOW_BIT];

  assign lw_bad = (lw_addr_r[1:0] != 2'b00)
                  || (!lw_window && lw_strb_r != 4'hF)
                  || (lw_window && mem_size_t'(lw_addr_r[OFFSET_W-1:0]) >= mem_size);
  assign lr_bad = (lr_addr_r[1:0] != 2'b00)
                  || (lr_window && mem_size_t'(lr_addr_r[OFFSET_W-1:0]) >= mem_size);
  assign th_bad = !(th_req_r.op inside {MOP_LOAD, MOP_STORE}) || th_req_r.size != SIZE_W
                  || th_req_r.space != SPACE_CTRL || th_req_r.addr[1:0] != 2'b00;

  // register access, one a cycle among the three ports
  logic [NUM_PORTS-1:0] acc_req;
  logic [NUM_PORTS-1:0] acc_gnt;
  logic [PORT_IDX_W-1:0] acc_gnt_idx;
  logic acc_valid;
  logic acc_write;
  logic [11:0] acc_addr;
  logic [31:0] acc_wdata;
  logic [31:0] acc_rdata;
  logic acc_err;

  // a read of TRACE_DATA waits until the record at the read pointer has been fetched
  logic trace_data_wait;
  logic lr_trace_wait;
  logic th_trace_wait;

  assign lr_trace_wait = trace_data_wait
                         && (lr_addr_r[11:0] inside {REG_TRACE_DATA_LO, REG_TRACE_DATA_HI});
  assign th_trace_wait = trace_data_wait && (th_req_r.op == MOP_LOAD)
                         && (th_req_r.addr[11:0] inside {REG_TRACE_DATA_LO, REG_TRACE_DATA_HI});

  assign acc_req[PORT_WRITE]  = lw_busy_r && !lw_window && !lw_bad;
  assign acc_req[PORT_READ]   = lr_busy_r && !lr_window && !lr_bad && !lr_trace_wait;
  assign acc_req[PORT_THREAD] = th_busy_r && !th_bad && !th_trace_wait;

  alp_rr_arb #(
    .N(NUM_PORTS)
  ) u_acc_arb (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_req(acc_req),
    .i_advance(1'b1),
    .o_gnt(acc_gnt),
    .o_gnt_idx(acc_gnt_idx),
    .o_valid(acc_valid)
  );

  always_comb begin
    acc_write = 1'b0;
    acc_addr  = '0;
    acc_wdata = '0;
    case (acc_gnt_idx)
      PORT_IDX_W'(PORT_WRITE): begin
        acc_write = 1'b1;
        acc_addr  = lw_addr_r[11:0];
        acc_wdata = lw_data_r;
      end
      PORT_IDX_W'(PORT_READ): begin
        acc_addr = lr_addr_r[11:0];
      end
      default: begin
        acc_write = (th_req_r.op == MOP_STORE);
        acc_addr  = th_req_r.addr[11:0];
        acc_wdata = th_req_r.wdata[31:0];
      end
    endcase
  end

  // memory window, shared by both AXI4-Lite channels
  logic win_ready;
  logic win_start;
  logic win_pick_read;
  logic win_busy_r;
  logic win_owner_read_r;
  logic win_last_read_r;
  logic win_done;
  logic win_err;
  logic [31:0] win_rdata;
  logic win_err_corrected;
  logic win_err_uncorrected;
  logic lw_win_want;
  logic lr_win_want;

  assign lw_win_want = lw_busy_r && lw_window && !lw_bad && !(win_busy_r && !win_owner_read_r);
  assign lr_win_want = lr_busy_r && lr_window && !lr_bad && !(win_busy_r && win_owner_read_r);
  assign win_pick_read = lr_win_want && (!lw_win_want || !win_last_read_r);
  assign win_start = win_ready && !win_busy_r && (lw_win_want || lr_win_want);

  alp_ctrl_window u_window (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_valid(win_start),
    .o_ready(win_ready),
    .i_write(!win_pick_read),
    .i_offset(win_pick_read ? lr_addr_r[OFFSET_W-1:0] : lw_addr_r[OFFSET_W-1:0]),
    .i_wdata(lw_data_r),
    .i_wstrb(lw_strb_r),
    .o_done(win_done),
    .o_err(win_err),
    .o_rdata(win_rdata),
    .o_mreq_valid(o_mreq_valid),
    .o_mreq(o_mreq),
    .i_mreq_ready(i_mreq_ready),
    .i_mrsp_valid(i_mrsp_valid),
    .i_mrsp(i_mrsp),
    .o_err_corrected(win_err_corrected),
    .o_err_uncorrected(win_err_uncorrected)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      win_busy_r <= 1'b0;
      win_owner_read_r <= 1'b0;
      win_last_read_r <= 1'b0;
    end else if (win_start) begin
      win_busy_r <= 1'b1;
      win_owner_read_r <= win_pick_read;
      win_last_read_r <= win_pick_read;
    end else if (win_done) begin
      win_busy_r <= 1'b0;
    end
  end

  // completions
  logic lw_done;
  logic lw_done_err;
  logic lr_done;
  logic lr_done_err;
  logic [31:0] lr_done_data;
  logic th_done;
  logic th_done_err;
  logic [2:0] access_err;

  always_comb begin
    lw_done = 1'b0;
    lw_done_err = 1'b0;
    if (lw_busy_r && lw_bad) begin
      lw_done = 1'b1;
      lw_done_err = 1'b1;
    end else if (acc_gnt[PORT_WRITE]) begin
      lw_done = 1'b1;
      lw_done_err = acc_err;
    end else if (win_done && win_busy_r && !win_owner_read_r) begin
      lw_done = 1'b1;
      lw_done_err = win_err;
    end
  end

  always_comb begin
    lr_done = 1'b0;
    lr_done_err = 1'b0;
    lr_done_data = '0;
    if (lr_busy_r && lr_bad) begin
      lr_done = 1'b1;
      lr_done_err = 1'b1;
    end else if (acc_gnt[PORT_READ]) begin
      lr_done = 1'b1;
      lr_done_data = acc_rdata;
    end else if (win_done && win_busy_r && win_owner_read_r) begin
      lr_done = 1'b1;
      lr_done_err = win_err;
      lr_done_data = win_err ? '0 : win_rdata;
    end
  end

  always_comb begin
    th_done = 1'b0;
    th_done_err = 1'b0;
    if (th_busy_r && th_bad) begin
      th_done = 1'b1;
      th_done_err = 1'b1;
    end else if (acc_gnt[PORT_THREAD]) begin
      th_done = 1'b1;
      th_done_err = acc_err;
    end
  end

  assign access_err[PORT_WRITE]  = lw_busy_r && lw_bad;
  assign access_err[PORT_READ]   = lr_busy_r && lr_bad;
  assign access_err[PORT_THREAD] = th_busy_r && th_bad;

  // AXI4-Lite write port
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lw_busy_r <= 1'b0;
      lw_rsp_valid_r <= 1'b0;
      lw_rsp_err_r <= 1'b0;
    end else begin
      if (i_lw_valid && o_lw_ready) begin
        lw_busy_r <= 1'b1;
      end else if (lw_done) begin
        lw_busy_r <= 1'b0;
      end
      if (lw_done) begin
        lw_rsp_valid_r <= 1'b1;
        lw_rsp_err_r   <= lw_done_err;
      end else if (i_lw_rsp_ready) begin
        lw_rsp_valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_lw_valid && o_lw_ready) begin
      lw_addr_r <= i_lw_addr;
      lw_data_r <= i_lw_data;
      lw_strb_r <= i_lw_strb;
    end
  end

  assign o_lw_rsp_valid = lw_rsp_valid_r;
  assign o_lw_rsp_err   = lw_rsp_err_r;

  // AXI4-Lite read port
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lr_busy_r <= 1'b0;
      lr_rsp_valid_r <= 1'b0;
      lr_rsp_err_r <= 1'b0;
      lr_rsp_data_r <= '0;
    end else begin
      if (i_lr_valid && o_lr_ready) begin
        lr_busy_r <= 1'b1;
      end else if (lr_done) begin
        lr_busy_r <= 1'b0;
      end
      if (lr_done) begin
        lr_rsp_valid_r <= 1'b1;
        lr_rsp_err_r   <= lr_done_err;
        lr_rsp_data_r  <= lr_done_data;
      end else if (i_lr_rsp_ready) begin
        lr_rsp_valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_lr_valid && o_lr_ready) begin
      lr_addr_r <= i_lr_addr;
    end
  end

  assign o_lr_rsp_valid = lr_rsp_valid_r;
  assign o_lr_rsp_data  = lr_rsp_data_r;
  assign o_lr_rsp_err   = lr_rsp_err_r;

  // thread port
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      th_busy_r <= 1'b0;
      th_rsp_valid_r <= 1'b0;
    end else begin
      if (i_req_valid && o_req_ready) begin
        th_busy_r <= 1'b1;
      end else if (th_done) begin
        th_busy_r <= 1'b0;
      end
      if (th_done) begin
        th_rsp_valid_r <= 1'b1;
      end else if (i_rsp_ready) begin
        th_rsp_valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_req_valid && o_req_ready) begin
      th_req_r <= i_req;
    end
    if (th_done) begin
      th_rsp_r.dst <= th_req_r.src;
      th_rsp_r.ack <= (th_req_r.op != MOP_LOAD);
      th_rsp_r.slot <= th_req_r.slot;
      th_rsp_r.gen <= th_req_r.gen;
      th_rsp_r.epoch <= th_req_r.epoch;
      th_rsp_r.data <= (th_done_err || th_req_r.op != MOP_LOAD) ? '0 : XLEN'(acc_rdata);
      th_rsp_r.poison <= th_done_err && (th_req_r.op != MOP_STORE);
      th_rsp_r.err <= th_done_err;
      th_rsp_r.missed <= 1'b0;
    end
  end

  assign o_rsp_valid = th_rsp_valid_r;
  assign o_rsp = th_rsp_r;

  // register file
  alp_ctrl_regs #(
    .ERR_SOURCES(ERR_SOURCES + 1 + BEAT_WORDS)
  ) u_regs (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_cluster_id(i_cluster_id),
    .i_acc_valid(acc_valid),
    .i_acc_write(acc_write),
    .i_acc_addr(acc_addr),
    .i_acc_wdata(acc_wdata),
    .o_acc_rdata(acc_rdata),
    .o_acc_err(acc_err),
    .o_boot_pc(o_boot_pc),
    .o_start(o_start),
    .o_stop(o_stop),
    .i_running(i_running),
    .i_stopped(i_stopped),
    .o_msip(o_msip),
    .o_tick(o_tick),
    .o_thread_enable(o_thread_enable),
    .o_bar_scope(o_bar_scope),
    .o_mbar_preset_valid(o_mbar_preset_valid),
    .o_mbar_preset(o_mbar_preset),
    .o_bar_join(o_bar_join),
    .o_bank_defect(o_bank_defect),
    .o_mem_size(mem_size),
    .o_slice_subst(o_slice_subst),
    .i_mem_ready(i_mem_ready),
    .i_block_idle(i_block_idle),
    .i_err_corrected({i_block_err_corrected, win_err_corrected, i_err_corrected}),
    .i_err_uncorrected({i_block_err_uncorrected, win_err_uncorrected, i_err_uncorrected}),
    .i_err_tag({(BEAT_WORDS + 1)'(0), i_err_tag}),
    .i_err_mesh(i_err_mesh),
    .i_err_axi(i_err_axi),
    .i_err_access(access_err),
    .i_err_stale(i_err_stale),
    .o_irq(o_irq),
    .o_block_cmd_valid(o_block_cmd_valid),
    .o_block_cmd(o_block_cmd),
    .i_block_done(i_block_done),
    .i_block_err(i_block_err),
    .o_trace_enable(o_trace_enable),
    .o_trace_stall(o_trace_stall),
    .o_trace_stop_mode(o_trace_stop_mode),
    .o_trace_mask(o_trace_mask),
    .o_trace_rptr(o_trace_rptr),
    .o_trace_lost_clear(o_trace_lost_clear),
    .o_trace_data_wait(trace_data_wait),
    .i_trace_active(i_trace_active),
    .i_trace_full(i_trace_full),
    .i_trace_stopped(i_trace_stopped),
    .i_trace_wrapped(i_trace_wrapped),
    .i_trace_wptr(i_trace_wptr),
    .i_trace_lost(i_trace_lost),
    .i_trace_full_set(i_trace_full_set),
    .i_trace_stopped_set(i_trace_stopped_set),
    .i_trace_data(i_trace_data),
    .i_trace_data_valid(i_trace_data_valid),
    .i_trace_data_ptr(i_trace_data_ptr)
  );

  assign o_mem_size = mem_size;

  a_lw_rsp_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_lw_rsp_valid && !i_lw_rsp_ready |=> o_lw_rsp_valid && $stable(
      o_lw_rsp_err
  ));
  a_lr_rsp_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_lr_rsp_valid && !i_lr_rsp_ready |=> o_lr_rsp_valid && $stable(
      o_lr_rsp_data
  ));
  a_th_rsp_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_rsp_valid && !i_rsp_ready |=> o_rsp_valid && $stable(
      o_rsp
  ));
  a_done_only_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (!lw_done || lw_busy_r) && (!lr_done || lr_busy_r) && (!th_done || th_busy_r));
  a_window_done_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) win_done |-> win_busy_r);
  a_no_response_overrun :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(lw_done && lw_rsp_valid_r) && !(lr_done && lr_rsp_valid_r) && !(th_done && th_rsp_valid_r));

endmodule
