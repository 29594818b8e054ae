module alp_slice_tb_top
  import alp_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic [SLICE_W-1:0] i_slice_id,

    input  logic               i_req_valid,
    input  logic [        3:0] i_req_op,
    input  logic [        3:0] i_req_amo,
    input  logic [        1:0] i_req_size,
    input  logic [        2:0] i_req_space,
    input  logic [       31:0] i_req_addr,
    input  logic [   XLEN-1:0] i_req_wdata,
    input  logic               i_req_wpoison,
    input  logic               i_req_src_mesh,
    input  logic [  TID_W-1:0] i_req_src_id,
    input  logic [ SLOT_W-1:0] i_req_slot,
    input  logic [  GEN_W-1:0] i_req_gen,
    input  logic [EPOCH_W-1:0] i_req_epoch,
    output logic               o_req_ready,
    input  logic               i_req_kill,

    output logic               o_rsp_valid,
    output logic               o_rsp_dst_mesh,
    output logic [  TID_W-1:0] o_rsp_dst_id,
    output logic               o_rsp_ack,
    output logic [ SLOT_W-1:0] o_rsp_slot,
    output logic [  GEN_W-1:0] o_rsp_gen,
    output logic [EPOCH_W-1:0] o_rsp_epoch,
    output logic [   XLEN-1:0] o_rsp_data,
    output logic               o_rsp_poison,
    output logic               o_rsp_err,
    output logic               o_rsp_missed,
    input  logic               i_rsp_ready,

    output logic                 o_mreq_valid,
    output logic                 o_mreq_we,
    output logic [    ROW_W-1:0] o_mreq_row,
    output logic [MREQ_ID_W-1:0] o_mreq_id,
    output logic [   BEAT_W-1:0] o_mreq_wdata,
    input  logic                 i_mreq_ready,
    input  logic                 i_mrsp_valid,
    input  logic                 i_mrsp_ack,
    input  logic [MREQ_ID_W-1:0] i_mrsp_id,
    input  logic [   BEAT_W-1:0] i_mrsp_rdata,

    output logic o_err_corrected,
    output logic o_err_uncorrected,
    output logic o_err_tag
);

  creq_t req;
  crsp_t rsp;
  mreq_t mreq;
  mrsp_t mrsp;

  // request fields
  always_comb begin
    req         = '0;
    req.op      = mop_e'(i_req_op);
    req.amo     = amo_e'(i_req_amo);
    req.size    = size_e'(i_req_size);
    req.space   = space_e'(i_req_space);
    req.addr    = i_req_addr;
    req.wdata   = i_req_wdata;
    req.wpoison = i_req_wpoison;
    req.src     = '{mesh: i_req_src_mesh, cluster: '0, id: i_req_src_id};
    req.slot    = i_req_slot;
    req.gen     = i_req_gen;
    req.epoch   = i_req_epoch;
  end

  assign mrsp = '{ack: i_mrsp_ack, id: i_mrsp_id, rdata: i_mrsp_rdata};

  alp_slice u_slice (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_slice_id       (i_slice_id),
      .i_req_valid      (i_req_valid),
      .i_req            (req),
      .o_req_ready      (o_req_ready),
      .i_req_kill       (i_req_kill),
      .o_rsp_valid      (o_rsp_valid),
      .o_rsp            (rsp),
      .i_rsp_ready      (i_rsp_ready),
      .o_mreq_valid     (o_mreq_valid),
      .o_mreq           (mreq),
      .i_mreq_ready     (i_mreq_ready),
      .i_mrsp_valid     (i_mrsp_valid),
      .i_mrsp           (mrsp),
      .o_err_corrected  (o_err_corrected),
      .o_err_uncorrected(o_err_uncorrected),
      .o_err_tag        (o_err_tag)
  );

  // response fields
  assign o_rsp_dst_mesh = rsp.dst.mesh;
  assign o_rsp_dst_id   = rsp.dst.id;
  assign o_rsp_ack      = rsp.ack;
  assign o_rsp_slot     = rsp.slot;
  assign o_rsp_gen      = rsp.gen;
  assign o_rsp_epoch    = rsp.epoch;
  assign o_rsp_data     = rsp.data;
  assign o_rsp_poison   = rsp.poison;
  assign o_rsp_err      = rsp.err;
  assign o_rsp_missed   = rsp.missed;

  // memory request fields
  assign o_mreq_we      = mreq.we;
  assign o_mreq_row     = mreq.row;
  assign o_mreq_id      = mreq.id;
  assign o_mreq_wdata   = mreq.wdata;

  // the own quad takes its responses at once
  logic own_quad;
  assign own_quad = !rsp.dst.mesh && (rsp.dst.id[TID_W-1:2] == i_slice_id);

  // port rules of the contract
  logic rsp_stall;
  logic mreq_stall;
  assign rsp_stall  = o_rsp_valid && !i_rsp_ready;
  assign mreq_stall = o_mreq_valid && !i_mreq_ready;

  a_own_quad_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rsp_valid && own_quad |-> i_rsp_ready);

  a_rsp_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rsp_stall |=> $stable(rsp));

  a_rsp_valid_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rsp_stall |=> o_rsp_valid);

  a_mreq_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) mreq_stall |=> $stable(mreq));

  a_mreq_valid_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) mreq_stall |=> o_mreq_valid);

  a_no_accept_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_req_ready);

endmodule
