module alp_mesh_if_rx_rsp
  import alp_pkg::*;
#(
  parameter logic [CLUSTER_W-1:0] CLUSTER_ID = '0,
  localparam int unsigned RSP_VCS = 2
) (
  input logic i_clk,
  input logic i_rst_n,

  // answers of another run are dropped
  input logic [RUN_W-1:0] i_run,

  // heads of the response VC buffers
  input  logic  [RSP_VCS-1:0] i_valid,
  input  flit_t [RSP_VCS-1:0] i_flit,
  output logic  [RSP_VCS-1:0] o_pop,

  output logic  o_meg_rsp_valid,
  output crsp_t o_meg_rsp,
  input  logic  i_meg_rsp_ready,

  output logic             o_be_ack_valid,
  output logic [TID_W-1:0] o_be_ack_id,
  output logic [GEN_W-1:0] o_be_ack_gen,
  output logic             o_be_ack_err,

  output logic o_drop
);

  logic [RSP_VCS-1:0] drop_r;
  logic meg_valid_r;
  crsp_t meg_rsp_r;
  logic ack_valid_r;
  logic [TID_W-1:0] ack_id_r;
  logic [GEN_W-1:0] ack_gen_r;
  logic ack_err_r;

  logic out_free;
  logic [RSP_VCS-1:0] go;
  logic [RSP_VCS-1:0] act_rsp;
  logic [RSP_VCS-1:0] act_ack;
  logic [RSP_VCS-1:0] act_drop;
  logic [RSP_VCS-1:0] drop_nxt;
  crsp_t [RSP_VCS-1:0] rsp;
  pkt_rsp_t [RSP_VCS-1:0] pkt;

  logic [RSP_VCS-1:0] hdr_bad;
  logic [RSP_VCS-1:0] ret_bad;
  logic [RSP_VCS-1:0] dst_bad;
  logic [RSP_VCS-1:0] kind_bad;
  logic [RSP_VCS-1:0] run_bad;
  logic [RSP_VCS-1:0] undeliv;

  logic [RSP_VCS-1:0] gnt;
  logic [$clog2(RSP_VCS)-1:0] gnt_idx;
  logic gnt_valid;

  assign out_free = !meg_valid_r || i_meg_rsp_ready;

  for (genvar v = 0; v < RSP_VCS; v++) begin : g_vc
    // the VC is known from the buffer, and a single-flit packet has no poison bits
    // verilator lint_off UNUSEDSIGNAL
    flit_t flit;
    // verilator lint_on UNUSEDSIGNAL
    pkt_head_t head;
    logic good;

    assign flit = i_flit[v];
    assign pkt[v] = flit.data;
    assign head = pkt[v].head;

    assign hdr_bad[v] = (head.hdr_par != pkt_hdr_parity(flit.data));
    assign ret_bad[v] = (head.ret_par != pkt_ret_parity(head));
    assign dst_bad[v] = (head.dst != CLUSTER_ID);
    assign kind_bad[v] = (head.kind != PKT_RSP) && (head.kind != PKT_LINE_ACK);
    assign run_bad[v] = (head.run != i_run);
    assign undeliv[v] = head.undeliv;
    assign good = flit.head && flit.tail && !hdr_bad[v] && !ret_bad[v] && !dst_bad[v] &&
                  !kind_bad[v] && !run_bad[v] && !undeliv[v] && !drop_r[v];

    assign rsp[v] = '{
        dst: '{mesh: 1'b0, cluster: '0, id: head.id},
        ack: pkt[v].ack,
        slot: head.slot,
        gen: head.gen,
        epoch: head.epoch,
        data: pkt[v].data,
        poison: pkt[v].poison,
        err: pkt[v].err,
        missed: pkt[v].missed
    };

    // a malformed packet is dropped up to its tail, which counts it
    always_comb begin
      act_rsp[v] = good && (head.kind == PKT_RSP);
      act_ack[v] = good && (head.kind == PKT_LINE_ACK);
      act_drop[v] = !good && flit.tail;
      drop_nxt[v] = !good && !flit.tail;
      go[v] = !act_rsp[v] || out_free;
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        drop_r[v] <= 1'b0;
      end else if (gnt[v]) begin
        drop_r[v] <= drop_nxt[v];
      end
    end
  end

  alp_rr_arb #(
    .N(RSP_VCS)
  ) u_arb (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_req(i_valid & go),
    .i_advance(1'b1),
    .o_gnt(gnt),
    .o_gnt_idx(gnt_idx),
    .o_valid(gnt_valid)
  );

  assign o_pop = gnt;
  assign o_drop = |(gnt & act_drop);

  // outputs
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      meg_valid_r <= 1'b0;
      ack_valid_r <= 1'b0;
    end else begin
      if (|(gnt & act_rsp)) begin
        meg_valid_r <= 1'b1;
      end else if (i_meg_rsp_ready) begin
        meg_valid_r <= 1'b0;
      end
      ack_valid_r <= |(gnt & act_ack);
    end
  end

  always_ff @(posedge i_clk) begin
    if (|(gnt & act_rsp)) begin
      meg_rsp_r <= rsp[gnt_idx];
    end
    if (|(gnt & act_ack)) begin
      ack_id_r <= pkt[gnt_idx].head.id;
      ack_gen_r <= pkt[gnt_idx].head.gen;
      ack_err_r <= pkt[gnt_idx].err;
    end
  end

  assign o_meg_rsp_valid = meg_valid_r;
  assign o_meg_rsp = meg_rsp_r;
  assign o_be_ack_valid = ack_valid_r;
  assign o_be_ack_id = ack_id_r;
  assign o_be_ack_gen = ack_gen_r;
  assign o_be_ack_err = ack_err_r;

  a_meg_rsp_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_meg_rsp_valid && !i_meg_rsp_ready |=> o_meg_rsp_valid && $stable(
      o_meg_rsp
  ));
  a_meg_rsp_local :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_meg_rsp_valid |-> !o_meg_rsp.dst.mesh && (o_meg_rsp.dst.cluster == '0));
  a_pop_granted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_pop & ~i_valid) == '0);
  a_one_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) gnt_valid |-> $onehot(gnt));

  for (genvar v = 0; v < RSP_VCS; v++) begin : g_cover
    logic start;
    assign start = gnt[v] && !drop_r[v] && i_flit[v].head;

    c_hdr_par :
    cover property (@(posedge i_clk) disable iff (!i_rst_n) start && hdr_bad[v]);
    c_ret_par :
    cover property (@(posedge i_clk) disable iff (!i_rst_n) start && ret_bad[v] && !hdr_bad[v]);
    c_dst :
    cover property (@(posedge i_clk) disable iff (!i_rst_n) start && dst_bad[v] && !hdr_bad[v]);
    c_kind :
    cover property (@(posedge i_clk) disable iff (!i_rst_n) start && kind_bad[v] && !hdr_bad[v]);
    c_undeliv :
    cover property (@(posedge i_clk) disable iff (!i_rst_n) start && undeliv[v]);
    c_run :
    cover property (@(posedge i_clk) disable iff (!i_rst_n)
      start && run_bad[v] && !ret_bad[v] && !hdr_bad[v]);
    c_long :
    cover property (@(posedge i_clk) disable iff (!i_rst_n) start && !i_flit[v].tail);
    c_stray :
    cover property (@(posedge i_clk) disable iff (!i_rst_n)
      gnt[v] && !drop_r[v] && !i_flit[v].head);
  end

endmodule
