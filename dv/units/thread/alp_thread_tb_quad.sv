module alp_thread_tb_quad
  import alp_pkg::*;
  import alp_thread_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic      [CLUSTER_W-1:0] i_cluster_id,
    input tid_t                      i_thread_id,
    input mem_size_t                 i_mem_size,
    input subst_t                    i_slice_subst,

    input  logic              i_start,
    input  logic              i_stop,
    input  logic [      31:0] i_boot_pc,
    output logic              o_running,
    output logic              o_stopped,
    input  logic              i_msip,
    input  logic              i_tick,
    input  logic              i_mbar_preset_valid,
    input  logic [MBAR_W-1:0] i_mbar_preset,

    output logic               o_fetch_valid,
    output row_t               o_fetch_addr,
    input  logic               i_fetch_ready,
    input  logic               i_fetch_rsp_valid,
    input  logic [FETCH_W-1:0] i_fetch_rsp_data,
    input  logic               i_fetch_rsp_err,
    output logic               o_icache_inval,

    output logic  o_req_valid,
    output creq_t o_req,
    output tgt_t  o_req_tgt,
    input  logic  i_req_ready,
    output logic  o_req_kill,

    input logic  i_lrsp_valid,
    input crsp_t i_lrsp,
    input logic  i_rsp_valid,
    input crsp_t i_rsp,

    // verilator lint_off UNUSEDSIGNAL
    output logic  o_fpu_req_valid,
    output freq_t o_fpu_req,
    input  logic  i_fpu_req_ready,
    input  logic  i_fpu_rsp_valid,
    input  frsp_t i_fpu_rsp,
    output logic  o_fpu_rsp_ready,
    // verilator lint_on UNUSEDSIGNAL

    output logic [MBAR_W-1:0] o_mbar,
    input  logic [MBAR_W-1:0] i_mbar_view,

    output logic o_rsp_stale,

    output trc_evt_t o_trace_evt,
    input  logic     i_trace_hold,

    // pipeline state that the testbench checks, taken from the selected thread
    output logic                        o_probe_retire_valid,
    output logic [          63:0]       o_probe_retire_pc,
    output logic [          31:0]       o_probe_retire_insn,
    output logic                        o_probe_retire_trap,
    output logic [           1:0]       o_probe_wb_valid,
    output logic [           1:0][ 4:0] o_probe_wb_rd,
    output logic [           1:0]       o_probe_wb_fp,
    output logic [           1:0][63:0] o_probe_wb_data,
    output logic [           1:0]       o_probe_wb_poison,
    output logic                        o_probe_launch_valid,
    output logic [          31:0]       o_probe_mem_insn,
    output logic [STORE_EPOCH_W-1:0]       o_probe_epoch,
    output logic                        o_probe_store_expire,
    output logic [LOAD_SLOTS-1:0][ 1:0] o_probe_late_state
);

  localparam int unsigned T = THREADS_PER_QUAD;

  logic [1:0] sel;
  logic [T-1:0] running;
  logic [T-1:0] stopped;
  logic [T-1:0] fetch_valid;
  row_t [T-1:0] fetch_addr;
  logic [T-1:0] icache_inval;
  logic [T-1:0] req_valid;
  creq_t [T-1:0] req;
  tgt_t [T-1:0] req_tgt;
  logic [T-1:0] req_kill;
  logic [T-1:0][MBAR_W-1:0] mbar;
  logic [T-1:0] rsp_stale;
  trc_evt_t [T-1:0] trace_evt;
  logic [T-1:0] one;

  assign sel = i_thread_id[1:0];
  assign one = T'(1) << sel;

  // the thread named by i_thread_id runs, with the quad's own FPU
  alp_quad u_quad (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_cluster_id       (i_cluster_id),
      .i_quad_id          (i_thread_id[TID_W-1:2]),
      .i_mem_size         (i_mem_size),
      .i_slice_subst      (i_slice_subst),
      .i_start            (one & {T{i_start}}),
      .i_stop             (one & {T{i_stop}}),
      .i_boot_pc          (i_boot_pc),
      .o_running          (running),
      .o_stopped          (stopped),
      .i_msip             (one & {T{i_msip}}),
      .i_tick             (i_tick),
      .i_mbar_preset_valid(one & {T{i_mbar_preset_valid}}),
      .i_mbar_preset      (i_mbar_preset),
      .o_fetch_valid      (fetch_valid),
      .o_fetch_addr       (fetch_addr),
      .i_fetch_ready      (one & {T{i_fetch_ready}}),
      .i_fetch_rsp_valid  (one & {T{i_fetch_rsp_valid}}),
      .i_fetch_rsp_data   ({T{i_fetch_rsp_data}}),
      .i_fetch_rsp_err    ({T{i_fetch_rsp_err}}),
      .o_icache_inval     (icache_inval),
      .o_req_valid        (req_valid),
      .o_req              (req),
      .o_req_tgt          (req_tgt),
      .i_req_ready        (one & {T{i_req_ready}}),
      .o_req_kill         (req_kill),
      .i_lrsp_valid       (one & {T{i_lrsp_valid}}),
      .i_lrsp             ({T{i_lrsp}}),
      .i_rsp_valid        (one & {T{i_rsp_valid}}),
      .i_rsp              ({T{i_rsp}}),
      .o_mbar             (mbar),
      .i_mbar_view        ({T{i_mbar_view}}),
      .o_rsp_stale        (rsp_stale),
      .o_trace_evt        (trace_evt),
      .i_trace_hold       (one & {T{i_trace_hold}})
  );

  assign o_running = running[sel];
  assign o_stopped = stopped[sel];
  assign o_fetch_valid = fetch_valid[sel];
  assign o_fetch_addr = fetch_addr[sel];
  assign o_icache_inval = icache_inval[sel];
  assign o_req_valid = req_valid[sel];
  assign o_req = req[sel];
  assign o_req_tgt = req_tgt[sel];
  assign o_req_kill = req_kill[sel];
  assign o_mbar = mbar[sel];
  assign o_rsp_stale = rsp_stale[sel];
  assign o_trace_evt = trace_evt[sel];

  assign o_fpu_req_valid = 1'b0;
  assign o_fpu_req = '0;
  assign o_fpu_rsp_ready = 1'b0;

  // probes
  logic [T-1:0] retire_valid;
  logic [T-1:0][63:0] retire_pc;
  logic [T-1:0][31:0] retire_insn;
  logic [T-1:0] retire_trap;
  logic [T-1:0][1:0] wb_valid;
  logic [T-1:0][1:0][4:0] wb_rd;
  logic [T-1:0][1:0] wb_fp;
  logic [T-1:0][1:0][63:0] wb_data;
  logic [T-1:0][1:0] wb_poison;
  logic [T-1:0] launch_valid;
  logic [T-1:0][31:0] mem_insn;
  logic [T-1:0][STORE_EPOCH_W-1:0] epoch;
  logic [T-1:0] store_expire;
  logic [T-1:0][LOAD_SLOTS-1:0][1:0] late_state;

  for (genvar t = 0; t < T; t++) begin : g_probe
    assign retire_valid[t] = u_quad.g_thread[t].u_thread.trace_retire_valid;
    assign retire_pc[t] = u_quad.g_thread[t].u_thread.trace_retire_pc;
    assign retire_insn[t] = u_quad.g_thread[t].u_thread.trace_retire_insn;
    assign retire_trap[t] = u_quad.g_thread[t].u_thread.trace_retire_trap;
    assign wb_valid[t] = u_quad.g_thread[t].u_thread.trace_wb_valid;
    assign wb_rd[t] = u_quad.g_thread[t].u_thread.trace_wb_rd;
    assign wb_fp[t] = u_quad.g_thread[t].u_thread.trace_wb_fp;
    assign wb_data[t] = u_quad.g_thread[t].u_thread.trace_wb_data;
    assign wb_poison[t] = u_quad.g_thread[t].u_thread.trace_wb_poison;
    assign launch_valid[t] = u_quad.g_thread[t].u_thread.u_lsu.launch_valid_r;
    assign mem_insn[t] = u_quad.g_thread[t].u_thread.mem_insn_r;
    assign epoch[t] = u_quad.g_thread[t].u_thread.u_lsu.epoch_r;
    assign store_expire[t] = u_quad.g_thread[t].u_thread.u_lsu.store_expire_r;
    assign late_state[t] = u_quad.g_thread[t].u_thread.u_late.state_r;
  end

  assign o_probe_retire_valid = retire_valid[sel];
  assign o_probe_retire_pc = retire_pc[sel];
  assign o_probe_retire_insn = retire_insn[sel];
  assign o_probe_retire_trap = retire_trap[sel];
  assign o_probe_wb_valid = wb_valid[sel];
  assign o_probe_wb_rd = wb_rd[sel];
  assign o_probe_wb_fp = wb_fp[sel];
  assign o_probe_wb_data = wb_data[sel];
  assign o_probe_wb_poison = wb_poison[sel];
  assign o_probe_launch_valid = launch_valid[sel];
  assign o_probe_mem_insn = mem_insn[sel];
  assign o_probe_epoch = epoch[sel];
  assign o_probe_store_expire = store_expire[sel];
  assign o_probe_late_state = late_state[sel];

  // the other threads stay stopped
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (stopped | one) == '1);

endmodule
