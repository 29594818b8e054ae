module alp_switch_rsp_dst
  import alp_pkg::*, alp_cfg_pkg::*;
#(
  parameter  int unsigned SOURCES = NUM_SLICES + 2,
  parameter  int unsigned OUTPUTS = THREADS_PER_QUAD,
  parameter  int unsigned DEPTH   = 2,
  localparam int unsigned SRC_W   = (SOURCES > 1) ? $clog2(SOURCES) : 1,
  localparam int unsigned OUT_W   = (OUTPUTS > 1) ? $clog2(OUTPUTS) : 1
) (
  input logic i_clk,
  input logic i_rst_n,

  // second return stage, one queue per source, loaded on credit
  input  logic  [SOURCES-1:0] i_valid,
  input  crsp_t [SOURCES-1:0] i_rsp,
  output logic  [SOURCES-1:0] o_credit,

  // a quad has one output per thread, the mesh ingress a single one
  output logic  [OUTPUTS-1:0] o_valid,
  output crsp_t [OUTPUTS-1:0] o_rsp,
  input  logic  [OUTPUTS-1:0] i_ready
);

  logic [SOURCES-1:0] buf_valid_r;
  crsp_t [SOURCES-1:0] buf_rsp_r;
  logic [SOURCES-1:0] pop;

  for (genvar s = 0; s < SOURCES; s++) begin : g_queue
    alp_switch_buf #(
      .WIDTH($bits(crsp_t)),
      .DEPTH(DEPTH)
    ) u_queue (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_push(i_valid[s]),
      .i_data(i_rsp[s]),
      .o_valid(buf_valid_r[s]),
      .o_data(buf_rsp_r[s]),
      .i_pop(pop[s]),
      // the credits already bound the fill level
      /* verilator lint_off PINCONNECTEMPTY */
      .o_full(),
      .o_count()
      /* verilator lint_on PINCONNECTEMPTY */
    );
  end
  logic [OUTPUTS-1:0] out_take;
  logic [OUTPUTS-1:0][SRC_W-1:0] out_idx;

  for (genvar k = 0; k < OUTPUTS; k++) begin : g_out
    logic [SOURCES-1:0] req;
    logic [SOURCES-1:0] arb_req;
    logic [SOURCES-1:0] gnt;
    logic [SRC_W-1:0] gnt_idx;
    logic any_req;
    logic handshake;
    logic lock_r;
    logic [SRC_W-1:0] lock_idx_r;

    always_comb begin
      for (int s = 0; s < SOURCES; s++) begin
        req[s] = buf_valid_r[s] && ((OUTPUTS == 1) || (buf_rsp_r[s].dst.id[OUT_W-1:0] == OUT_W'(k)));
      end
    end

    // hold a stalled grant so that the output stays stable
    always_comb begin
      arb_req = req;
      if (lock_r) begin
        arb_req = '0;
        arb_req[lock_idx_r] = 1'b1;
      end
    end

    alp_rr_arb #(
      .N(SOURCES)
    ) u_arb (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_req(arb_req),
      .i_advance(handshake),
      .o_gnt(gnt),
      .o_gnt_idx(gnt_idx),
      .o_valid(any_req)
    );

    assign handshake   = any_req && i_ready[k];
    assign out_take[k] = handshake;
    assign out_idx[k]  = gnt_idx;
    assign o_valid[k]  = any_req;
    always_comb begin
      o_rsp[k] = '0;
      for (int s = 0; s < SOURCES; s++) begin
        if (gnt[s]) begin
          o_rsp[k] = o_rsp[k] | buf_rsp_r[s];
        end
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        lock_r <= 1'b0;
        lock_idx_r <= '0;
      end else begin
        lock_r <= any_req && !i_ready[k];
        lock_idx_r <= gnt_idx;
      end
    end

    a_lock_valid :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) lock_r |-> req[lock_idx_r]);
    a_stable_when_stalled :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid[k] && !i_ready[k] |=> o_valid[k] && $stable(
        o_rsp[k]
    ));
  end

  always_comb begin
    pop = '0;
    for (int k = 0; k < OUTPUTS; k++) begin
      if (out_take[k]) begin
        pop[out_idx[k]] = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_credit <= '0;
    end else begin
      o_credit <= pop;
    end
  end

endmodule
