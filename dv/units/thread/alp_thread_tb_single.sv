module alp_thread_tb_single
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

    output logic  o_fpu_req_valid,
    output freq_t o_fpu_req,
    input  logic  i_fpu_req_ready,
    input  logic  i_fpu_rsp_valid,
    input  frsp_t i_fpu_rsp,
    output logic  o_fpu_rsp_ready,

    output logic [MBAR_W-1:0] o_mbar,
    input  logic [MBAR_W-1:0] i_mbar_view,

    output logic o_rsp_stale,

    output trc_evt_t o_trace_evt,
    input  logic     i_trace_hold,

    // pipeline state that the testbench checks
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

  alp_thread u_thread (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_cluster_id       (i_cluster_id),
      .i_thread_id        (i_thread_id),
      .i_mem_size         (i_mem_size),
      .i_slice_subst      (i_slice_subst),
      .i_start            (i_start),
      .i_stop             (i_stop),
      .i_boot_pc          (i_boot_pc),
      .o_running          (o_running),
      .o_stopped          (o_stopped),
      .i_msip             (i_msip),
      .i_tick             (i_tick),
      .i_mbar_preset_valid(i_mbar_preset_valid),
      .i_mbar_preset      (i_mbar_preset),
      .o_fetch_valid      (o_fetch_valid),
      .o_fetch_addr       (o_fetch_addr),
      .i_fetch_ready      (i_fetch_ready),
      .i_fetch_rsp_valid  (i_fetch_rsp_valid),
      .i_fetch_rsp_data   (i_fetch_rsp_data),
      .i_fetch_rsp_err    (i_fetch_rsp_err),
      .o_icache_inval     (o_icache_inval),
      .o_req_valid        (o_req_valid),
      .o_req              (o_req),
      .o_req_tgt          (o_req_tgt),
      .i_req_ready        (i_req_ready),
      .o_req_kill         (o_req_kill),
      .i_lrsp_valid       (i_lrsp_valid),
      .i_lrsp             (i_lrsp),
      .i_rsp_valid        (i_rsp_valid),
      .i_rsp              (i_rsp),
      .o_fpu_req_valid    (o_fpu_req_valid),
      .o_fpu_req          (o_fpu_req),
      .i_fpu_req_ready    (i_fpu_req_ready),
      .i_fpu_rsp_valid    (i_fpu_rsp_valid),
      .i_fpu_rsp          (i_fpu_rsp),
      .o_fpu_rsp_ready    (o_fpu_rsp_ready),
      .o_mbar             (o_mbar),
      .i_mbar_view        (i_mbar_view),
      .o_rsp_stale        (o_rsp_stale),
      .o_trace_evt        (o_trace_evt),
      .i_trace_hold       (i_trace_hold)
  );

  assign o_probe_retire_valid = u_thread.trace_retire_valid;
  assign o_probe_retire_pc = u_thread.trace_retire_pc;
  assign o_probe_retire_insn = u_thread.trace_retire_insn;
  assign o_probe_retire_trap = u_thread.trace_retire_trap;
  assign o_probe_wb_valid = u_thread.trace_wb_valid;
  assign o_probe_wb_rd = u_thread.trace_wb_rd;
  assign o_probe_wb_fp = u_thread.trace_wb_fp;
  assign o_probe_wb_data = u_thread.trace_wb_data;
  assign o_probe_wb_poison = u_thread.trace_wb_poison;
  assign o_probe_launch_valid = u_thread.u_lsu.launch_valid_r;
  assign o_probe_mem_insn = u_thread.mem_insn_r;
  assign o_probe_epoch = u_thread.u_lsu.epoch_r;
  assign o_probe_store_expire = u_thread.u_lsu.store_expire_r;
  assign o_probe_late_state = u_thread.u_late.state_r;

endmodule
