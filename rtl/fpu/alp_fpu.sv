module alp_fpu
  import alp_pkg::*;
  import alp_fpu_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,

  input  logic  [THREADS_PER_QUAD-1:0] i_req_valid,
  input  freq_t [THREADS_PER_QUAD-1:0] i_req,
  output logic  [THREADS_PER_QUAD-1:0] o_req_ready,

  output logic  [THREADS_PER_QUAD-1:0] o_rsp_valid,
  output frsp_t [THREADS_PER_QUAD-1:0] o_rsp,
  input  logic  [THREADS_PER_QUAD-1:0] i_rsp_ready
);

  localparam int unsigned NT = THREADS_PER_QUAD;
  localparam int unsigned RSP_DEPTH = 9;
  localparam int unsigned RSP_W = $bits(frsp_t);
  localparam int unsigned COUNT_W = $clog2(RSP_DEPTH + 1);

  logic pipe_issue;
  logic [THREAD_W-1:0] pipe_thread;
  freq_t pipe_req;
  logic fdiv_issue;
  logic [THREAD_W-1:0] fdiv_thread;
  logic fdiv_ready;
  logic idiv_issue;
  logic [THREAD_W-1:0] idiv_thread;
  logic idiv_ready;
  // the iterative units read two operands and a few control fields
  // verilator lint_off UNUSEDSIGNAL
  freq_t fdiv_req;
  freq_t idiv_req;
  // verilator lint_on UNUSEDSIGNAL
  logic [NT-1:0] rsp_pop;
  logic [NT-1:0] hold_pending;
  logic [NT-1:0] pipe_filled;
  logic [NT-1:0] hold_issue;

  alp_fpu_issue #(
    .RSP_DEPTH(RSP_DEPTH)
  ) u_issue (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_req_valid  (i_req_valid),
    .i_req        (i_req),
    .o_req_ready  (o_req_ready),
    .i_rsp_pop    (rsp_pop),
    .i_hold_issue (hold_issue),
    .o_pipe_valid (pipe_issue),
    .o_pipe_thread(pipe_thread),
    .o_pipe_req   (pipe_req),
    .o_fdiv_valid (fdiv_issue),
    .o_fdiv_thread(fdiv_thread),
    .o_fdiv_req   (fdiv_req),
    .i_fdiv_ready (fdiv_ready),
    .o_idiv_valid (idiv_issue),
    .o_idiv_thread(idiv_thread),
    .o_idiv_req   (idiv_req),
    .i_idiv_ready (idiv_ready)
  );

  // execution units
  logic pipe_done;
  logic [THREAD_W-1:0] pipe_done_thread;
  frsp_t pipe_rsp;
  logic fdiv_done;
  logic [63:0] fdiv_data;
  logic [FLAGS_W-1:0] fdiv_flags;
  ftag_t fdiv_tag;
  logic fdiv_taken;
  logic idiv_done;
  logic [63:0] idiv_data;
  ftag_t idiv_tag;
  logic idiv_taken;

  alp_fpu_pipe u_pipe (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_valid(pipe_issue),
    .i_thread(pipe_thread),
    .i_req(pipe_req),
    .o_valid(pipe_done),
    .o_thread(pipe_done_thread),
    .o_filled(pipe_filled),
    .o_rsp(pipe_rsp)
  );

  alp_fpu_divsqrt u_divsqrt (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_valid(fdiv_issue),
    .o_ready(fdiv_ready),
    .i_sqrt (fdiv_req.op == FOP_SQRT),
    .i_dbl  (fdiv_req.dbl),
    .i_rm   (fdiv_req.rm),
    .i_a    (fdiv_req.a),
    .i_b    (fdiv_req.b),
    .i_tag  ('{thread: fdiv_thread, rd: fdiv_req.rd, rd_fp: fdiv_req.rd_fp}),
    .o_valid(fdiv_done),
    .o_data (fdiv_data),
    .o_flags(fdiv_flags),
    .o_tag  (fdiv_tag),
    .i_taken(fdiv_taken)
  );

  alp_fpu_idiv u_idiv (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_valid(idiv_issue),
    .o_ready(idiv_ready),
    .i_op   (idiv_req.op),
    .i_ifmt (idiv_req.ifmt),
    .i_a    (idiv_req.a),
    .i_b    (idiv_req.b),
    .i_tag  ('{thread: idiv_thread, rd: idiv_req.rd, rd_fp: idiv_req.rd_fp}),
    .o_valid(idiv_done),
    .o_data (idiv_data),
    .o_tag  (idiv_tag),
    .i_taken(idiv_taken)
  );

  // result write, pipe first, then the held divide and integer results
  logic [NT-1:0] write_pipe;
  logic [NT-1:0] write_fdiv;
  logic [NT-1:0] write_idiv;
  logic [NT-1:0] buf_push;
  frsp_t [NT-1:0] buf_data;
  logic [NT-1:0] stage_valid_r;
  frsp_t [NT-1:0] stage_rsp_r;
  frsp_t fdiv_rsp;
  frsp_t idiv_rsp;

  assign fdiv_rsp = '{data: fdiv_data, flags: fdiv_flags, rd: fdiv_tag.rd, rd_fp: fdiv_tag.rd_fp};
  assign idiv_rsp = '{data: idiv_data, flags: '0, rd: idiv_tag.rd, rd_fp: idiv_tag.rd_fp};

  always_comb begin
    for (int t = 0; t < NT; t++) begin
      write_pipe[t] = pipe_done && (pipe_done_thread == THREAD_W'(t));
      write_fdiv[t] = !write_pipe[t] && fdiv_done && (fdiv_tag.thread == THREAD_W'(t));
      write_idiv[t] = !write_pipe[t] && !write_fdiv[t] && idiv_done &&
          (idiv_tag.thread == THREAD_W'(t));
      buf_push[t] = write_pipe[t] || write_fdiv[t] || write_idiv[t];
      if (write_pipe[t]) begin
        buf_data[t] = pipe_rsp;
      end else if (write_fdiv[t]) begin
        buf_data[t] = fdiv_rsp;
      end else begin
        buf_data[t] = idiv_rsp;
      end
      hold_pending[t] = (fdiv_done && (fdiv_tag.thread == THREAD_W'(t))) ||
          (idiv_done && (idiv_tag.thread == THREAD_W'(t)));
    end
  end

  assign hold_issue = hold_pending & pipe_filled;
  assign fdiv_taken = |write_fdiv;
  assign idiv_taken = |write_idiv;

  // Each result waits one cycle in a register of its thread before it enters the buffer, so
  // that the rounding logic drives four loads instead of every buffer entry. A thread with an
  // empty buffer is offered the result straight from that register, which keeps the latency.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage_valid_r <= '0;
    end else begin
      stage_valid_r <= buf_push;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int t = 0; t < NT; t++) begin
      if (buf_push[t]) begin
        stage_rsp_r[t] <= buf_data[t];
      end
    end
  end

  // response buffers, sized by the issue credits so that a push always finds room
  for (genvar t = 0; t < NT; t++) begin : g_rsp
    // occupancy is tracked by the issue credits instead
    // verilator lint_off UNUSEDSIGNAL
    logic [COUNT_W-1:0] count;
    // verilator lint_on UNUSEDSIGNAL
    logic fifo_push;
    logic fifo_ready;
    logic fifo_valid;
    frsp_t fifo_head;

    assign fifo_push = stage_valid_r[t] && (fifo_valid || !i_rsp_ready[t]);

    alp_fifo #(
      .WIDTH(RSP_W),
      .DEPTH(RSP_DEPTH)
    ) u_buf (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(fifo_push),
      .o_ready(fifo_ready),
      .i_data (stage_rsp_r[t]),
      .o_valid(fifo_valid),
      .i_ready(i_rsp_ready[t]),
      .o_data (fifo_head),
      .o_count(count)
    );

    assign o_rsp_valid[t] = fifo_valid || stage_valid_r[t];
    assign o_rsp[t] = fifo_valid ? fifo_head : stage_rsp_r[t];
    assign rsp_pop[t] = o_rsp_valid[t] && i_rsp_ready[t];

    a_room :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) fifo_push |-> fifo_ready);
    a_rsp_stable :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rsp_valid[t] && !i_rsp_ready[t] |=> o_rsp_valid[t] && $stable(
        o_rsp[t]
    ));
    a_idle_in_reset :
    assert property (@(posedge i_clk) !i_rst_n |=> !o_rsp_valid[t] && !o_req_ready[t]);
  end

  // the divide result goes first, so an integer result can wait through both gaps
  a_fdiv_progress :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fdiv_done |-> ##[0:7] fdiv_taken);
  a_idiv_progress :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) idiv_done |-> ##[0:15] idiv_taken);

endmodule
