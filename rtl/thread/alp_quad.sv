module alp_quad
  import alp_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,

  input logic      [CLUSTER_W-1:0] i_cluster_id,
  input logic      [    QID_W-1:0] i_quad_id,
  input mem_size_t                 i_mem_size,
  input subst_t                    i_slice_subst,

  input  logic [THREADS_PER_QUAD-1:0] i_start,
  input  logic [THREADS_PER_QUAD-1:0] i_stop,
  input  logic [                31:0] i_boot_pc,
  output logic [THREADS_PER_QUAD-1:0] o_running,
  output logic [THREADS_PER_QUAD-1:0] o_stopped,
  input  logic [THREADS_PER_QUAD-1:0] i_msip,
  input  logic                        i_tick,
  input  logic [THREADS_PER_QUAD-1:0] i_mbar_preset_valid,
  input  logic [          MBAR_W-1:0] i_mbar_preset,

  output logic [THREADS_PER_QUAD-1:0]              o_fetch_valid,
  output row_t [THREADS_PER_QUAD-1:0]              o_fetch_addr,
  input  logic [THREADS_PER_QUAD-1:0]              i_fetch_ready,
  input  logic [THREADS_PER_QUAD-1:0]              i_fetch_rsp_valid,
  input  logic [THREADS_PER_QUAD-1:0][FETCH_W-1:0] i_fetch_rsp_data,
  input  logic [THREADS_PER_QUAD-1:0]              i_fetch_rsp_err,
  output logic [THREADS_PER_QUAD-1:0]              o_icache_inval,

  output logic  [THREADS_PER_QUAD-1:0] o_req_valid,
  output creq_t [THREADS_PER_QUAD-1:0] o_req,
  output tgt_t  [THREADS_PER_QUAD-1:0] o_req_tgt,
  input  logic  [THREADS_PER_QUAD-1:0] i_req_ready,
  output logic  [THREADS_PER_QUAD-1:0] o_req_kill,
  input  logic  [THREADS_PER_QUAD-1:0] i_lrsp_valid,
  input  crsp_t [THREADS_PER_QUAD-1:0] i_lrsp,
  input  logic  [THREADS_PER_QUAD-1:0] i_rsp_valid,
  input  crsp_t [THREADS_PER_QUAD-1:0] i_rsp,

  output logic [THREADS_PER_QUAD-1:0][MBAR_W-1:0] o_mbar,
  input  logic [THREADS_PER_QUAD-1:0][MBAR_W-1:0] i_mbar_view,

  output logic [THREADS_PER_QUAD-1:0] o_rsp_stale,

  // trace events and the trace unit's issue hold
  output trc_evt_t [THREADS_PER_QUAD-1:0] o_trace_evt,
  input  logic     [THREADS_PER_QUAD-1:0] i_trace_hold
);

  logic  [THREADS_PER_QUAD-1:0] fpu_req_valid;
  freq_t [THREADS_PER_QUAD-1:0] fpu_req;
  logic  [THREADS_PER_QUAD-1:0] fpu_req_ready;
  logic  [THREADS_PER_QUAD-1:0] fpu_rsp_valid;
  frsp_t [THREADS_PER_QUAD-1:0] fpu_rsp;
  logic  [THREADS_PER_QUAD-1:0] fpu_rsp_ready;
  logic  [THREADS_PER_QUAD-1:0] msip_r;

  // The software interrupt lines are registered at the port. A thread decides on the
  // interrupt in MEM within the cycle, which leaves no time for the wire from the control
  // block, and the interrupt only comes a cycle later.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      msip_r <= '0;
    end else begin
      msip_r <= i_msip;
    end
  end

  for (genvar t = 0; t < THREADS_PER_QUAD; t++) begin : g_thread
    alp_thread u_thread (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_cluster_id       (i_cluster_id),
      .i_thread_id        ({i_quad_id, 2'(t)}),
      .i_mem_size         (i_mem_size),
      .i_slice_subst      (i_slice_subst),
      .i_start            (i_start[t]),
      .i_stop             (i_stop[t]),
      .i_boot_pc          (i_boot_pc),
      .o_running          (o_running[t]),
      .o_stopped          (o_stopped[t]),
      .i_msip             (msip_r[t]),
      .i_tick             (i_tick),
      .i_mbar_preset_valid(i_mbar_preset_valid[t]),
      .i_mbar_preset      (i_mbar_preset),
      .o_fetch_valid      (o_fetch_valid[t]),
      .o_fetch_addr       (o_fetch_addr[t]),
      .i_fetch_ready      (i_fetch_ready[t]),
      .i_fetch_rsp_valid  (i_fetch_rsp_valid[t]),
      .i_fetch_rsp_data   (i_fetch_rsp_data[t]),
      .i_fetch_rsp_err    (i_fetch_rsp_err[t]),
      .o_icache_inval     (o_icache_inval[t]),
      .o_req_valid        (o_req_valid[t]),
      .o_req              (o_req[t]),
      .o_req_tgt          (o_req_tgt[t]),
      .i_req_ready        (i_req_ready[t]),
      .o_req_kill         (o_req_kill[t]),
      .i_lrsp_valid       (i_lrsp_valid[t]),
      .i_lrsp             (i_lrsp[t]),
      .i_rsp_valid        (i_rsp_valid[t]),
      .i_rsp              (i_rsp[t]),
      .o_fpu_req_valid    (fpu_req_valid[t]),
      .o_fpu_req          (fpu_req[t]),
      .i_fpu_req_ready    (fpu_req_ready[t]),
      .i_fpu_rsp_valid    (fpu_rsp_valid[t]),
      .i_fpu_rsp          (fpu_rsp[t]),
      .o_fpu_rsp_ready    (fpu_rsp_ready[t]),
      .o_mbar             (o_mbar[t]),
      .i_mbar_view        (i_mbar_view[t]),
      .o_rsp_stale        (o_rsp_stale[t]),
      .o_trace_evt        (o_trace_evt[t]),
      .i_trace_hold       (i_trace_hold[t])
    );
  end

  alp_fpu u_fpu (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_req_valid(fpu_req_valid),
    .i_req      (fpu_req),
    .o_req_ready(fpu_req_ready),
    .o_rsp_valid(fpu_rsp_valid),
    .o_rsp      (fpu_rsp),
    .i_rsp_ready(fpu_rsp_ready)
  );

  // an FPU result offered to a full result register stays until it is taken
  for (genvar t = 0; t < THREADS_PER_QUAD; t++) begin : g_check
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     fpu_rsp_valid[t] && !fpu_rsp_ready[t] |=> fpu_rsp_valid[t]
                     && $stable(
        fpu_rsp[t]
    ));
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     fpu_req_valid[t] && !fpu_req_ready[t] |=> fpu_req_valid[t]
                     && $stable(
        fpu_req[t]
    ));
  end

endmodule
