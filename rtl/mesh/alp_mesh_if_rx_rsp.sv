module alp_mesh_if_rx_rsp
  import alp_pkg::*;
#(
  parameter logic [CLUSTER_W-1:0] CLUSTER_ID = '0,
  localparam int unsigned RSP_VCS = 2
) (
  input logic i_clk,
  input logic i_rst_n,
  input logic i_cluster_rst_n,

  // answers of another run, or of any run while the cluster has none, are dropped
  input logic             i_run_valid,
  input logic [RUN_W-1:0] i_run,
  // runs that owe no answer: an answer of such a run answers nothing of this cluster
  input logic [(1<<RUN_W)-1:0] i_run_idle,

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

  // requests and line writes of this cluster refused while it has no run
  input  logic             i_refuse_req_valid,
  // only the operation and the return fields are answered
  // verilator lint_off UNUSEDSIGNAL
  input  creq_t            i_refuse_req,
  // verilator lint_on UNUSEDSIGNAL
  output logic             o_refuse_req_ready,
  input  logic             i_refuse_line_valid,
  input  logic [TID_W-1:0] i_refuse_line_id,
  input  logic [GEN_W-1:0] i_refuse_line_gen,

  // answers taken off their run's count
  output logic             o_answered_valid,
  output logic [RUN_W-1:0] o_answered_run,

  output logic o_drop
);

  logic [RSP_VCS-1:0] drop_r;
  logic meg_valid_r;
  crsp_t meg_rsp_r;
  logic ack_valid_r;
  logic [TID_W-1:0] ack_id_r;
  logic [GEN_W-1:0] ack_gen_r;
  logic ack_err_r;
  logic refuse_ack_r;
  logic [TID_W-1:0] refuse_id_r;
  logic [GEN_W-1:0] refuse_gen_r;

  logic in_reset;
  logic out_free;
  logic refuse_take;
  crsp_t refusal;
  logic [RSP_VCS-1:0] go;
  logic [RSP_VCS-1:0] act_rsp;
  logic [RSP_VCS-1:0] act_ack;
  logic [RSP_VCS-1:0] act_drop;
  logic [RSP_VCS-1:0] drop_nxt;
  logic [RSP_VCS-1:0] counted;
  crsp_t [RSP_VCS-1:0] rsp;
  pkt_rsp_t [RSP_VCS-1:0] pkt;

  logic [RSP_VCS-1:0] hdr_bad;
  logic [RSP_VCS-1:0] ret_bad;
  logic [RSP_VCS-1:0] dst_bad;
  logic [RSP_VCS-1:0] kind_bad;
  logic [RSP_VCS-1:0] run_bad;
  logic [RSP_VCS-1:0] idle_bad;
  logic [RSP_VCS-1:0] undeliv;

  logic [RSP_VCS-1:0] gnt;
  logic [$clog2(RSP_VCS)-1:0] gnt_idx;
  logic gnt_valid;

  assign in_reset = !i_cluster_rst_n;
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
    assign run_bad[v] = !i_run_valid || (head.run != i_run);
    assign undeliv[v] = head.undeliv;
    assign counted[v] = flit.head && !ret_bad[v] && (head.src == CLUSTER_ID);
    assign idle_bad[v] = counted[v] && i_run_idle[head.run];
    assign good = flit.head && flit.tail && !hdr_bad[v] && !ret_bad[v] && !dst_bad[v] &&
                  !kind_bad[v] && !run_bad[v] && !idle_bad[v] && !undeliv[v] && !drop_r[v];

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

    // A malformed packet is dropped up to its tail, which counts it. While the cluster is in
    // reset every packet is dropped and none is counted.
    always_comb begin
      act_rsp[v] = good && !in_reset && (head.kind == PKT_RSP);
      act_ack[v] = good && !in_reset && (head.kind == PKT_LINE_ACK);
      act_drop[v] = !good && !in_reset && flit.tail;
      drop_nxt[v] = !(good && !in_reset) && !flit.tail;
      go[v] = (!act_rsp[v] || out_free) && (!act_ack[v] || !refuse_ack_r);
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
  assign o_answered_valid = |(gnt & counted);
  assign o_answered_run = pkt[gnt_idx].head.run;

  // A request refused for want of a run gets its error response on the response port, which
  // carries no delivered response meanwhile, because every answer then fails the run check.
  assign o_refuse_req_ready = !meg_valid_r && !in_reset;
  assign refuse_take = i_refuse_req_valid && o_refuse_req_ready;

  always_comb begin
    logic store;
    store = (i_refuse_req.op == MOP_STORE) || (i_refuse_req.op == MOP_CBO_CLEAN) ||
        (i_refuse_req.op == MOP_CBO_FLUSH) || (i_refuse_req.op == MOP_CBO_INVAL);
    refusal = '{
        dst: '{mesh: 1'b0, cluster: '0, id: i_refuse_req.src.id},
        ack: store,
        slot: i_refuse_req.slot,
        gen: i_refuse_req.gen,
        epoch: i_refuse_req.epoch,
        data: '0,
        poison: !store,
        err: 1'b1,
        missed: 1'b0
    };
  end

  // outputs
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || in_reset) begin
      meg_valid_r <= 1'b0;
      ack_valid_r <= 1'b0;
      refuse_ack_r <= 1'b0;
    end else begin
      if (|(gnt & act_rsp) || refuse_take) begin
        meg_valid_r <= 1'b1;
      end else if (i_meg_rsp_ready) begin
        meg_valid_r <= 1'b0;
      end
      // the refusal of a line write waits one cycle for a network acknowledgment that was
      // granted with it, and holds the next one back
      ack_valid_r <= |(gnt & act_ack) || refuse_ack_r;
      refuse_ack_r <= i_refuse_line_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (|(gnt & act_rsp)) begin
      meg_rsp_r <= rsp[gnt_idx];
    end else if (refuse_take) begin
      meg_rsp_r <= refusal;
    end
    if (i_refuse_line_valid) begin
      refuse_id_r  <= i_refuse_line_id;
      refuse_gen_r <= i_refuse_line_gen;
    end
    if (refuse_ack_r) begin
      ack_id_r <= refuse_id_r;
      ack_gen_r <= refuse_gen_r;
      ack_err_r <= 1'b1;
    end else if (|(gnt & act_ack)) begin
      ack_id_r <= pkt[gnt_idx].head.id;
      ack_gen_r <= pkt[gnt_idx].head.gen;
      ack_err_r <= pkt[gnt_idx].err;
    end
  end

  assign o_meg_rsp_valid = meg_valid_r && !in_reset;
  assign o_meg_rsp = meg_rsp_r;
  assign o_be_ack_valid = ack_valid_r && !in_reset;
  assign o_be_ack_id = ack_id_r;
  assign o_be_ack_gen = ack_gen_r;
  assign o_be_ack_err = ack_err_r;

  a_meg_rsp_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_meg_rsp_valid && !i_meg_rsp_ready |=> in_reset || o_meg_rsp_valid && $stable(
      o_meg_rsp
  ));
  a_meg_rsp_local :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_meg_rsp_valid |-> !o_meg_rsp.dst.mesh && (o_meg_rsp.dst.cluster == '0));
  a_pop_granted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_pop & ~i_valid) == '0);
  a_one_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) gnt_valid |-> $onehot(gnt));
  a_refuse_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) refuse_take |-> !(|(gnt & act_rsp)));
  a_ack_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) refuse_ack_r |-> !(|(gnt & act_ack)));
  a_none_in_reset :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    in_reset |-> !o_drop && !o_meg_rsp_valid && !o_be_ack_valid);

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
    c_idle :
    cover property (@(posedge i_clk) disable iff (!i_rst_n)
      start && idle_bad[v] && !run_bad[v] && !hdr_bad[v]);
    c_long :
    cover property (@(posedge i_clk) disable iff (!i_rst_n) start && !i_flit[v].tail);
    c_stray :
    cover property (@(posedge i_clk) disable iff (!i_rst_n)
      gnt[v] && !drop_r[v] && !i_flit[v].head);
  end

endmodule
