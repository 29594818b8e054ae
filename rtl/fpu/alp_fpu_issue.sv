module alp_fpu_issue
  import alp_pkg::*;
  import alp_fpu_pkg::*;
#(
  parameter  int unsigned RSP_DEPTH = 8,
  localparam int unsigned CREDIT_W  = $clog2(RSP_DEPTH + 1)
) (
  input logic i_clk,
  input logic i_rst_n,

  input  logic  [THREADS_PER_QUAD-1:0] i_req_valid,
  input  freq_t [THREADS_PER_QUAD-1:0] i_req,
  output logic  [THREADS_PER_QUAD-1:0] o_req_ready,

  input logic [THREADS_PER_QUAD-1:0] i_rsp_pop,
  input logic [THREADS_PER_QUAD-1:0] i_hold_issue,

  output logic                 o_pipe_valid,
  output logic  [THREAD_W-1:0] o_pipe_thread,
  output freq_t                o_pipe_req,

  output logic                 o_fdiv_valid,
  output logic  [THREAD_W-1:0] o_fdiv_thread,
  output freq_t                o_fdiv_req,
  input  logic                 i_fdiv_ready,

  output logic                 o_idiv_valid,
  output logic  [THREAD_W-1:0] o_idiv_thread,
  output freq_t                o_idiv_req,
  input  logic                 i_idiv_ready
);

  localparam int unsigned NT = THREADS_PER_QUAD;

  logic enable_r;
  logic [NT-1:0] slot_valid_r;
  freq_t [NT-1:0] slot_r;
  logic [NT-1:0] wait_valid_r;
  freq_t [NT-1:0] wait_r;
  logic [NT-1:0][CREDIT_W-1:0] credit_r;

  logic [NT-1:0] slot_iter;
  logic [NT-1:0] pipe_raw;
  logic [NT-1:0] pipe_mask;
  logic [NT-1:0] pipe_req;
  logic [NT-1:0] pipe_gnt;
  logic [NT-1:0] fdiv_req;
  logic [NT-1:0] fdiv_gnt;
  logic [NT-1:0] idiv_req;
  logic [NT-1:0] idiv_gnt;
  logic [NT-1:0] move;
  logic [NT-1:0] slot_leave;
  logic [NT-1:0] wait_leave;
  logic [NT-1:0] accept;
  logic fdiv_any;
  logic idiv_any;

  // request classes
  always_comb begin
    for (int t = 0; t < NT; t++) begin
      slot_iter[t] = is_iterative(slot_r[t].op);
      pipe_raw[t]  = slot_valid_r[t] && !slot_iter[t];
      fdiv_req[t]  = wait_valid_r[t] && is_fdiv(wait_r[t].op);
      idiv_req[t]  = wait_valid_r[t] && !is_fdiv(wait_r[t].op);
    end
  end

  // An iterative result waits while the pipe writes the same thread's buffer. When every
  // pipe stage holds that thread and no other thread requests, its issue is held for one
  // cycle so that a free write slot follows. Another requester makes the round robin leave
  // one anyway.
  always_comb begin
    for (int t = 0; t < NT; t++) begin
      logic [NT-1:0] others;
      others = pipe_raw;
      others[t] = 1'b0;
      pipe_mask[t] = i_hold_issue[t] && (others == '0);
    end
  end

  assign pipe_req = pipe_raw & ~pipe_mask;

  alp_rr_arb #(
    .N(NT)
  ) u_pipe_arb (
    .i_clk    (i_clk),
    .i_rst_n  (i_rst_n),
    .i_req    (pipe_req),
    .i_advance(1'b1),
    .o_gnt    (pipe_gnt),
    .o_gnt_idx(o_pipe_thread),
    .o_valid  (o_pipe_valid)
  );

  alp_rr_arb #(
    .N(NT)
  ) u_fdiv_arb (
    .i_clk    (i_clk),
    .i_rst_n  (i_rst_n),
    .i_req    (fdiv_req),
    .i_advance(i_fdiv_ready),
    .o_gnt    (fdiv_gnt),
    .o_gnt_idx(o_fdiv_thread),
    .o_valid  (fdiv_any)
  );

  alp_rr_arb #(
    .N(NT)
  ) u_idiv_arb (
    .i_clk    (i_clk),
    .i_rst_n  (i_rst_n),
    .i_req    (idiv_req),
    .i_advance(i_idiv_ready),
    .o_gnt    (idiv_gnt),
    .o_gnt_idx(o_idiv_thread),
    .o_valid  (idiv_any)
  );

  assign o_pipe_req   = slot_r[o_pipe_thread];
  assign o_fdiv_valid = fdiv_any;
  assign o_fdiv_req   = wait_r[o_fdiv_thread];
  assign o_idiv_valid = idiv_any;
  assign o_idiv_req   = wait_r[o_idiv_thread];

  // slot and wait register movement
  always_comb begin
    for (int t = 0; t < NT; t++) begin
      move[t] = slot_valid_r[t] && slot_iter[t] && !wait_valid_r[t];
      slot_leave[t] = pipe_gnt[t] || move[t];
      wait_leave[t] = (fdiv_gnt[t] && i_fdiv_ready) || (idiv_gnt[t] && i_idiv_ready);
      o_req_ready[t] = enable_r && (!slot_valid_r[t] || slot_leave[t]) &&
          (credit_r[t] != CREDIT_W'(RSP_DEPTH));
      accept[t] = i_req_valid[t] && o_req_ready[t];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      enable_r <= 1'b0;
      slot_valid_r <= '0;
      wait_valid_r <= '0;
      credit_r <= '0;
    end else begin
      enable_r <= 1'b1;
      for (int t = 0; t < NT; t++) begin
        if (accept[t]) begin
          slot_valid_r[t] <= 1'b1;
        end else if (slot_leave[t]) begin
          slot_valid_r[t] <= 1'b0;
        end
        if (move[t]) begin
          wait_valid_r[t] <= 1'b1;
        end else if (wait_leave[t]) begin
          wait_valid_r[t] <= 1'b0;
        end
        if (accept[t] && !i_rsp_pop[t]) begin
          credit_r[t] <= credit_r[t] + 1'b1;
        end else if (!accept[t] && i_rsp_pop[t]) begin
          credit_r[t] <= credit_r[t] - 1'b1;
        end
      end
    end
  end

  // payload registers are not reset
  always_ff @(posedge i_clk) begin
    for (int t = 0; t < NT; t++) begin
      if (accept[t]) begin
        slot_r[t] <= i_req[t];
      end
      if (move[t]) begin
        wait_r[t] <= slot_r[t];
      end
    end
  end

`ifndef SYNTHESIS
  // grants to other threads while a request waits, per unit
  logic [NT-1:0][2:0] pipe_wait_r;
  logic [NT-1:0][2:0] fdiv_wait_r;
  logic [NT-1:0][2:0] idiv_wait_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pipe_wait_r <= '0;
      fdiv_wait_r <= '0;
      idiv_wait_r <= '0;
    end else begin
      for (int t = 0; t < NT; t++) begin
        if (!pipe_raw[t] || pipe_gnt[t]) begin
          pipe_wait_r[t] <= '0;
        end else if (o_pipe_valid && pipe_wait_r[t] != 3'd7) begin
          pipe_wait_r[t] <= pipe_wait_r[t] + 1'b1;
        end
        if (!fdiv_req[t] || (fdiv_gnt[t] && i_fdiv_ready)) begin
          fdiv_wait_r[t] <= '0;
        end else if (fdiv_any && i_fdiv_ready && fdiv_wait_r[t] != 3'd7) begin
          fdiv_wait_r[t] <= fdiv_wait_r[t] + 1'b1;
        end
        if (!idiv_req[t] || (idiv_gnt[t] && i_idiv_ready)) begin
          idiv_wait_r[t] <= '0;
        end else if (idiv_any && i_idiv_ready && idiv_wait_r[t] != 3'd7) begin
          idiv_wait_r[t] <= idiv_wait_r[t] + 1'b1;
        end
      end
    end
  end

  for (genvar t = 0; t < NT; t++) begin : g_assert
    a_pipe_fair :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) pipe_wait_r[t] <= 3'd3);
    a_fdiv_fair :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) fdiv_wait_r[t] <= 3'd3);
    a_idiv_fair :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) idiv_wait_r[t] <= 3'd3);
    a_credit_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) credit_r[t] <= CREDIT_W'(RSP_DEPTH));
    a_no_pop_without_credit :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rsp_pop[t] |-> (credit_r[t] != '0));
    a_slot_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      slot_valid_r[t] && !slot_leave[t] |=> slot_valid_r[t] && $stable(
        slot_r[t]
    ));
    a_wait_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      wait_valid_r[t] && !wait_leave[t] |=> wait_valid_r[t] && $stable(
        wait_r[t]
    ));
    a_no_ready_in_reset :
    assert property (@(posedge i_clk) !i_rst_n |=> !o_req_ready[t]);
  end
`endif

endmodule
