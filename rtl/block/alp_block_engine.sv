// the mesh interface fills in the source cluster, so the position is not used here
// verilator lint_off UNUSEDPARAM
module alp_block_engine
  import alp_pkg::*, alp_cfg_pkg::*;
#(
  parameter int unsigned MESH_X = 0,
  parameter int unsigned MESH_Y = 0
) (
  input logic i_clk,
  input logic i_rst_n,

  // commands from the control block, and their completions in order
  input  logic        i_cmd_valid,
  input  logic [63:0] i_cmd,
  output logic        o_cmd_ready,
  output logic        o_done_valid,
  output logic        o_done_err,
  output logic        o_idle,

  // control block: timeout tick, memory size and ECC events
  input  logic                  i_tick,
  input  mem_size_t             i_mem_size,
  output logic [BEAT_WORDS-1:0] o_err_corrected,
  output logic [BEAT_WORDS-1:0] o_err_uncorrected,

  // memory switch port
  output logic  o_mreq_valid,
  output mreq_t o_mreq,
  input  logic  i_mreq_ready,
  input  logic  i_mrsp_valid,
  input  mrsp_t i_mrsp,

  // AXI4 master, through the isolation stage
  output logic                    o_awvalid,
  input  logic                    i_awready,
  output logic [    AXI_ID_W-1:0] o_awid,
  output logic [  AXI_ADDR_W-1:0] o_awaddr,
  output logic [             7:0] o_awlen,
  output logic [             2:0] o_awsize,
  output logic [             1:0] o_awburst,
  output logic                    o_wvalid,
  input  logic                    i_wready,
  output logic [  AXI_DATA_W-1:0] o_wdata,
  output logic [AXI_DATA_W/8-1:0] o_wstrb,
  output logic                    o_wlast,
  input  logic                    i_bvalid,
  output logic                    o_bready,
  input  logic [    AXI_ID_W-1:0] i_bid,
  input  logic [             1:0] i_bresp,
  output logic                    o_arvalid,
  input  logic                    i_arready,
  output logic [    AXI_ID_W-1:0] o_arid,
  output logic [  AXI_ADDR_W-1:0] o_araddr,
  output logic [             7:0] o_arlen,
  output logic [             2:0] o_arsize,
  output logic [             1:0] o_arburst,
  input  logic                    i_rvalid,
  output logic                    o_rready,
  input  logic [    AXI_ID_W-1:0] i_rid,
  input  logic [  AXI_DATA_W-1:0] i_rdata,
  input  logic [             1:0] i_rresp,
  input  logic                    i_rlast,

  // mesh interface: outgoing line writes and their acknowledgments
  output logic             o_tx_valid,
  output flit_t            o_tx_flit,
  input  logic             i_tx_ready,
  input  logic             i_ack_valid,
  input  logic [TID_W-1:0] i_ack_id,
  input  logic [GEN_W-1:0] i_ack_gen,
  input  logic             i_ack_err,

  // mesh interface: incoming line writes from other clusters
  input  logic  i_rx_valid,
  input  flit_t i_rx_flit,
  output logic  o_rx_ready,
  output logic  o_rx_done_valid,
  output logic  o_rx_done_err,

  // events for the error counters
  output logic o_err_axi,
  output logic o_err_mesh
);

  // verilator lint_on UNUSEDPARAM

  // one bit of the memory switch id tells the command path from incoming line writes
  localparam int unsigned ID_RX_BIT = MREQ_ID_W - 1;

  if (BLK_FAR_W != AXI_ADDR_W) begin : g_far_width
    $error("the block command address must be as wide as the AXI4 address");
  end

  // command queue
  logic cmd_valid;
  logic [63:0] cmd_bits;
  blk_cmd_t cmd;
  logic cmd_done;
  logic cmd_err_r;
  logic [$clog2(BLK_QUEUE_DEPTH+1)-1:0] cmd_count;

  alp_fifo #(
    .WIDTH(64),
    .DEPTH(BLK_QUEUE_DEPTH)
  ) u_cmd_queue (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_valid(i_cmd_valid),
    .o_ready(o_cmd_ready),
    .i_data (i_cmd),
    .o_valid(cmd_valid),
    .i_ready(cmd_done),
    .o_data (cmd_bits),
    .o_count(cmd_count)
  );

  assign cmd = blk_cmd_t'(cmd_bits);

  logic kind_to_axi;
  logic kind_from_axi;
  logic kind_remote;
  logic kind_bad;
  logic bank_source;

  assign kind_to_axi = cmd_valid && (cmd.kind == BLK_BANK_TO_AXI);
  assign kind_from_axi = cmd_valid && (cmd.kind == BLK_AXI_TO_BANK);
  assign kind_remote = cmd_valid && (cmd.kind == BLK_BANK_TO_REMOTE);
  assign kind_bad = cmd_valid && (cmd.kind == BLK_KIND_RESERVED);
  assign bank_source = kind_to_axi || kind_remote;

  // memory switch requests, from the command path and the incoming line writes
  logic cmd_offer;
  mreq_t cmd_req;
  logic rx_offer;
  mreq_t rx_req;
  logic out_ready;
  logic [1:0] arb_gnt;
  logic arb_idx;
  logic arb_valid;
  logic cmd_grant;
  logic rx_grant;
  logic [1:0] out_count;

  alp_rr_arb #(
    .N(2)
  ) u_mreq_arb (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_req({rx_offer, cmd_offer}),
    .i_advance(out_ready),
    .o_gnt(arb_gnt),
    .o_gnt_idx(arb_idx),
    .o_valid(arb_valid)
  );

  assign cmd_grant = out_ready && arb_gnt[0];
  assign rx_grant  = out_ready && arb_gnt[1];

  alp_fifo #(
    .WIDTH($bits(mreq_t)),
    .DEPTH(2)
  ) u_mreq_out (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_valid(arb_valid),
    .o_ready(out_ready),
    .i_data (arb_idx ? rx_req : cmd_req),
    .o_valid(o_mreq_valid),
    .i_ready(i_mreq_ready),
    .o_data (o_mreq),
    .o_count(out_count)
  );

  logic rsp_cmd_read;
  logic rsp_cmd_ack;
  logic rsp_rx_ack;

  assign rsp_cmd_read = i_mrsp_valid && !i_mrsp.id[ID_RX_BIT] && !i_mrsp.ack;
  assign rsp_cmd_ack = i_mrsp_valid && !i_mrsp.id[ID_RX_BIT] && i_mrsp.ack;
  assign rsp_rx_ack = i_mrsp_valid && i_mrsp.id[ID_RX_BIT] && i_mrsp.ack;

  // row buffer, bank reads and row write ids
  logic axi_stop;
  logic timeout;
  logic timed_out;
  logic owed_full;
  logic tx_blocked;
  logic rd_offer;
  logic [BLK_ROW_W-1:0] rd_row;
  logic [BLK_BUF_W-1:0] rd_slot;
  logic rd_pending;
  logic rd_bad;
  logic [BLK_BUF_ROWS-1:0] buf_busy;
  logic [BLK_BUF_ROWS-1:0] buf_full;
  blk_words_t [BLK_BUF_ROWS-1:0] buf_data;
  logic [BLK_BUF_ROWS-1:0][BEAT_WORDS-1:0] buf_bad;
  logic [BLK_BUF_ROWS-1:0] buf_free;
  logic [BLK_BUF_ROWS-1:0] w_release;
  logic [BLK_BUF_ROWS-1:0] tx_release;
  logic wr_offer;
  logic wr_issue;
  logic wr_room;
  logic [BLK_WRITE_ID_W-1:0] wr_id;
  logic writes_idle;

  alp_block_rows u_rows (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_clear(cmd_done),
    .i_read_go(bank_source && !(kind_to_axi && axi_stop) && !tx_blocked),
    .i_grant(cmd_grant),
    .o_read_offer(rd_offer),
    .o_read_row(rd_row),
    .o_read_slot(rd_slot),
    .o_read_pending(rd_pending),
    .i_rsp_read(rsp_cmd_read),
    .i_rsp_slot(i_mrsp.id[BLK_BUF_W-1:0]),
    .i_rsp_data(i_mrsp.rdata),
    .o_rsp_bad(rd_bad),
    .o_err_corrected(o_err_corrected),
    .o_err_uncorrected(o_err_uncorrected),
    .o_busy(buf_busy),
    .o_full(buf_full),
    .o_data(buf_data),
    .o_bad(buf_bad),
    .i_release(buf_free),
    .i_write_issue(wr_issue),
    .i_write_ack(rsp_cmd_ack),
    .i_write_ack_id(i_mrsp.id[BLK_WRITE_ID_W-1:0]),
    .o_write_id(wr_id),
    .o_write_room(wr_room),
    .o_writes_idle(writes_idle)
  );

  assign buf_free = w_release | tx_release;

  // bank to AXI4: write bursts
  logic aw_fire;
  logic w_fire;
  logic [BLK_BURST_W:0] aw_next;
  logic [BLK_BURSTS-1:0] b_seen;
  logic b_drop;
  logic b_err;
  logic b_done;
  logic write_idle;

  alp_block_axi_write u_axi_write (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_clear(cmd_done),
    .i_go(kind_to_axi),
    .i_stop(axi_stop),
    .i_timeout(timeout),
    .i_timed_out(timed_out),
    .i_base(cmd.far_addr[AXI_ADDR_W-1:BLK_BYTES_LOG2]),
    .i_full(buf_full),
    .i_data(buf_data),
    .i_bad(buf_bad),
    .o_release(w_release),
    .o_awvalid(o_awvalid),
    .i_awready(i_awready),
    .o_awid(o_awid),
    .o_awaddr(o_awaddr),
    .o_awlen(o_awlen),
    .o_awsize(o_awsize),
    .o_awburst(o_awburst),
    .o_wvalid(o_wvalid),
    .i_wready(i_wready),
    .o_wdata(o_wdata),
    .o_wstrb(o_wstrb),
    .o_wlast(o_wlast),
    .i_bvalid(i_bvalid),
    .o_bready(o_bready),
    .i_bid(i_bid),
    .i_bresp(i_bresp),
    .i_b_drop(b_drop),
    .o_aw_fire(aw_fire),
    .o_w_fire(w_fire),
    .o_aw_next(aw_next),
    .o_b_seen(b_seen),
    .o_b_err(b_err),
    .o_done(b_done),
    .o_idle(write_idle)
  );

  // AXI4 to bank: read bursts and row writes
  logic ar_fire;
  logic r_fire;
  logic [BLK_BURST_W:0] ar_next;
  logic [BLK_BURSTS-1:0] r_done;
  logic r_head_valid;
  logic [BLK_BURST_W-1:0] r_head_burst;
  logic r_head_last;
  logic r_drop;
  logic r_burst_end;
  logic r_burst_err;
  logic r_burst_failed;
  logic r_all_done;
  logic read_idle;
  row_t wr_row;
  beat_t wr_beat;

  alp_block_axi_read u_axi_read (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_clear(cmd_done),
    .i_go(kind_from_axi),
    .i_stop(axi_stop),
    .i_timed_out(timed_out),
    .i_base(cmd.far_addr[AXI_ADDR_W-1:BLK_BYTES_LOG2]),
    .i_local_block(cmd.local_block),
    .o_arvalid(o_arvalid),
    .i_arready(i_arready),
    .o_arid(o_arid),
    .o_araddr(o_araddr),
    .o_arlen(o_arlen),
    .o_arsize(o_arsize),
    .o_arburst(o_arburst),
    .i_rvalid(i_rvalid),
    .o_rready(o_rready),
    .i_rid(i_rid),
    .i_rdata(i_rdata),
    .i_rresp(i_rresp),
    .i_rlast(i_rlast),
    .o_head_valid(r_head_valid),
    .o_head_burst(r_head_burst),
    .o_head_last(r_head_last),
    .i_head_drop(r_drop),
    .i_write_room(wr_room),
    .i_write_grant(cmd_grant),
    .o_write_offer(wr_offer),
    .o_write_issue(wr_issue),
    .o_write_row(wr_row),
    .o_write_data(wr_beat),
    .o_ar_fire(ar_fire),
    .o_r_fire(r_fire),
    .o_ar_next(ar_next),
    .o_r_done(r_done),
    .o_burst_end(r_burst_end),
    .o_burst_err(r_burst_err),
    .o_burst_failed(r_burst_failed),
    .o_done(r_all_done),
    .o_idle(read_idle)
  );

  always_comb begin
    cmd_req = '0;
    cmd_offer = rd_offer || wr_offer;
    if (wr_offer) begin
      cmd_req.we = 1'b1;
      cmd_req.row = wr_row;
      cmd_req.id = MREQ_ID_W'(wr_id);
      cmd_req.wdata = wr_beat;
    end else begin
      cmd_req.row = {cmd.local_block, rd_row};
      cmd_req.id = MREQ_ID_W'(rd_slot);
    end
  end

  // AXI4 timeout and the bursts it leaves owed
  logic axi_progress;
  logic owed_idle;

  assign axi_progress = aw_fire || w_fire || i_bvalid || ar_fire || r_fire;

  alp_block_timeout u_timeout (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_clear(cmd_done),
    .i_tick(i_tick),
    .i_to_axi(kind_to_axi),
    .i_from_axi(kind_from_axi),
    .i_progress(axi_progress),
    .i_aw_next(aw_next),
    .i_b_seen(b_seen),
    .i_bvalid(i_bvalid),
    .i_bid(i_bid),
    .o_b_drop(b_drop),
    .i_ar_next(ar_next),
    .i_r_done(r_done),
    .i_r_end(r_burst_end),
    .i_head_valid(r_head_valid),
    .i_head_burst(r_head_burst),
    .i_head_last(r_head_last),
    .o_head_drop(r_drop),
    .o_timeout(timeout),
    .o_timed_out(timed_out),
    .o_owed_full(owed_full),
    .o_stop(axi_stop),
    .o_idle(owed_idle)
  );

  // bank to remote: line writes
  logic tx_fail;
  logic tx_done;

  alp_block_tx u_tx (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_clear(cmd_done),
    .i_tick(i_tick),
    .i_go(kind_remote),
    .i_cluster(cmd.far_addr[CLUSTER_LSB+:CLUSTER_W]),
    .i_dest_block(cmd.far_addr[OFFSET_W-1:BLK_BYTES_LOG2]),
    .i_full(buf_full),
    .i_data(buf_data),
    .i_bad(buf_bad),
    .o_release(tx_release),
    .o_tx_valid(o_tx_valid),
    .o_tx_flit(o_tx_flit),
    .i_tx_ready(i_tx_ready),
    .i_ack_valid(i_ack_valid),
    .i_ack_id(i_ack_id),
    .i_ack_gen(i_ack_gen),
    .i_ack_err(i_ack_err),
    .o_blocked(tx_blocked),
    .o_fail(tx_fail),
    .o_done(tx_done),
    .o_err_mesh(o_err_mesh)
  );

  // completion
  logic cmd_fail;

  always_comb begin
    cmd_done = 1'b0;
    if (kind_to_axi) begin
      cmd_done = owed_full || (timed_out ? !rd_pending : b_done);
    end else if (kind_from_axi) begin
      cmd_done = owed_full || ((timed_out || r_all_done) && writes_idle && !wr_issue);
    end else if (kind_remote) begin
      cmd_done = tx_done;
    end else if (kind_bad) begin
      cmd_done = 1'b1;
    end
  end

  assign cmd_fail = rd_bad || b_err || r_burst_failed || tx_fail || kind_bad || timeout
                    || owed_full;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || cmd_done) begin
      cmd_err_r <= 1'b0;
    end else if (cmd_fail) begin
      cmd_err_r <= 1'b1;
    end
  end

  logic err_axi_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_axi_r <= 1'b0;
    end else begin
      err_axi_r <= b_err || r_burst_err || timeout || (owed_full && cmd_done);
    end
  end

  assign o_err_axi = err_axi_r;
  assign o_done_valid = cmd_done;
  assign o_done_err = cmd_err_r || cmd_fail;

  // incoming line writes
  logic rx_idle;

  alp_block_rx u_rx (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_mem_size(i_mem_size),
    .i_rx_valid(i_rx_valid),
    .i_rx_flit(i_rx_flit),
    .o_rx_ready(o_rx_ready),
    .o_rx_done_valid(o_rx_done_valid),
    .o_rx_done_err(o_rx_done_err),
    .o_req_valid(rx_offer),
    .o_req(rx_req),
    .i_req_ready(rx_grant),
    .i_ack_valid(rsp_rx_ack),
    .i_ack_id(i_mrsp.id[ID_RX_BIT-1:0]),
    .o_idle(rx_idle)
  );

  assign o_idle = !cmd_valid && rx_idle && (out_count == '0) && write_idle && read_idle
                  && owed_idle;

  // the low address bits and the zero field of a command are ignored
  // verilator lint_off UNUSEDSIGNAL
  logic unused;
  assign unused = ^{cmd_count, cmd.zero, cmd.far_addr[BLK_BYTES_LOG2-1:0]};
  // verilator lint_on UNUSEDSIGNAL

  // command queue
  a_cmd_never_refused :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_cmd_valid |-> o_cmd_ready);
  a_done_one_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {kind_to_axi, kind_from_axi, kind_remote, kind_bad}
  ));
  a_done_only_active :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_done_valid |-> cmd_valid);

  // row buffer
  a_read_only_bank_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rsp_cmd_read |-> bank_source);
  a_buffer_empty_at_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_done_valid && !kind_bad && !timed_out && !owed_full |-> (buf_busy & ~buf_free) == '0);
  a_no_read_lost_at_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_done_valid |-> !rd_pending);
  a_ack_of_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rsp_cmd_ack |-> kind_from_axi);
  a_one_request_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(rd_offer && wr_offer));

endmodule
