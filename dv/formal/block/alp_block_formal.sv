module alp_block_formal
  import alp_pkg::*, alp_cfg_pkg::*;
#(
  parameter bit TICKS = 1'b1,
  parameter int unsigned RSP_MAX = 3,
  parameter int unsigned READY_MAX = 2,
  parameter int unsigned END_MAX = 12
) (
  input logic i_clk,
  input logic i_rst_n,

  input logic        i_cmd_valid,
  input logic [63:0] i_cmd,
  input logic        i_tick,

  input logic                 i_mreq_ready,
  input logic                 i_mrsp_valid,
  input logic [MREQ_ID_W-1:0] i_mrsp_id,
  input beat_t                i_mrsp_data,

  input logic                  i_awready,
  input logic                  i_wready,
  input logic                  i_bvalid,
  input logic [  AXI_ID_W-1:0] i_bid,
  input logic [           1:0] i_bresp,
  input logic                  i_arready,
  input logic                  i_rvalid,
  input logic [  AXI_ID_W-1:0] i_rid,
  input logic [AXI_DATA_W-1:0] i_rdata,
  input logic [           1:0] i_rresp,

  input logic             i_tx_ready,
  input logic             i_ack_valid,
  input logic [TID_W-1:0] i_ack_id,
  input logic [GEN_W-1:0] i_ack_gen,
  input logic             i_ack_err
);

  localparam int unsigned IDS = 4;
  localparam int unsigned MIDS = 1 << MREQ_ID_W;
  localparam int unsigned OPEN_MAX = 3;
  localparam int unsigned AW_SLOTS = IDS * OPEN_MAX;
  localparam int unsigned AGE_W = 4;

  logic                          cmd_ready;
  logic                          done_valid;
  logic                          done_err;
  logic                          engine_idle;
  logic                          mreq_valid;
  mreq_t                         mreq;
  mrsp_t                         mrsp;
  logic                          awvalid;
  logic [        AXI_ID_W-1:0]   awid;
  logic [      AXI_ADDR_W-1:0]   awaddr;
  logic [                 7:0]   awlen;
  logic [                 2:0]   awsize;
  logic [                 1:0]   awburst;
  logic                          wvalid;
  logic [      AXI_DATA_W-1:0]   wdata;
  logic [    AXI_DATA_W/8-1:0]   wstrb;
  logic                          wlast;
  logic                          bready;
  logic                          arvalid;
  logic [        AXI_ID_W-1:0]   arid;
  logic [      AXI_ADDR_W-1:0]   araddr;
  logic [                 7:0]   arlen;
  logic [                 2:0]   arsize;
  logic [                 1:0]   arburst;
  logic                          rready;
  logic                          rlast;
  logic                          tx_valid;
  flit_t                         tx_flit;
  logic                          rx_ready;
  logic                          rx_done_valid;
  logic                          rx_done_err;
  logic                          err_axi;
  logic                          err_mesh;
  logic [        BEAT_WORDS-1:0] err_corrected;
  logic [        BEAT_WORDS-1:0] err_uncorrected;

  alp_block_engine u_dut (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_cmd_valid(i_cmd_valid),
    .i_cmd(i_cmd),
    .o_cmd_ready(cmd_ready),
    .o_done_valid(done_valid),
    .o_done_err(done_err),
    .o_idle(engine_idle),
    .i_tick(TICKS && i_tick),
    .i_mem_size('1),
    .o_err_corrected(err_corrected),
    .o_err_uncorrected(err_uncorrected),
    .o_mreq_valid(mreq_valid),
    .o_mreq(mreq),
    .i_mreq_ready(i_mreq_ready),
    .i_mrsp_valid(i_mrsp_valid),
    .i_mrsp(mrsp),
    .o_awvalid(awvalid),
    .i_awready(i_awready),
    .o_awid(awid),
    .o_awaddr(awaddr),
    .o_awlen(awlen),
    .o_awsize(awsize),
    .o_awburst(awburst),
    .o_wvalid(wvalid),
    .i_wready(i_wready),
    .o_wdata(wdata),
    .o_wstrb(wstrb),
    .o_wlast(wlast),
    .i_bvalid(i_bvalid),
    .o_bready(bready),
    .i_bid(i_bid),
    .i_bresp(i_bresp),
    .o_arvalid(arvalid),
    .i_arready(i_arready),
    .o_arid(arid),
    .o_araddr(araddr),
    .o_arlen(arlen),
    .o_arsize(arsize),
    .o_arburst(arburst),
    .i_rvalid(i_rvalid),
    .o_rready(rready),
    .i_rid(i_rid),
    .i_rdata(i_rdata),
    .i_rresp(i_rresp),
    .i_rlast(rlast),
    .o_tx_valid(tx_valid),
    .o_tx_flit(tx_flit),
    .i_tx_ready(i_tx_ready),
    .i_ack_valid(i_ack_valid),
    .i_ack_id(i_ack_id),
    .i_ack_gen(i_ack_gen),
    .i_ack_err(i_ack_err),
    .i_rx_valid(1'b0),
    .i_rx_flit('0),
    .o_rx_ready(rx_ready),
    .o_rx_done_valid(rx_done_valid),
    .o_rx_done_err(rx_done_err),
    .o_err_axi(err_axi),
    .o_err_mesh(err_mesh)
  );

  // start in reset
  logic reset_seen_r = 1'b0;
  logic checking;

  always_ff @(posedge i_clk) begin
    reset_seen_r <= reset_seen_r || !i_rst_n;
  end

  assign checking = reset_seen_r && i_rst_n;

  always_comb begin
    if (!reset_seen_r) begin
      assume (!i_rst_n);
    end
  end

  // memory switch: each request answered once after at most RSP_MAX cycles
  logic [MIDS-1:0] mem_open_r;
  logic [MIDS-1:0] mem_we_r;
  logic [MIDS-1:0][AGE_W-1:0] mem_age_r;
  logic [AGE_W-1:0] stall_r;
  logic mreq_fire;

  assign mreq_fire = mreq_valid && i_mreq_ready;

  assign mrsp.ack = mem_we_r[i_mrsp_id];
  assign mrsp.id = i_mrsp_id;
  assign mrsp.rdata = i_mrsp_data;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mem_open_r <= '0;
      mem_age_r <= '0;
      stall_r <= '0;
    end else begin
      stall_r <= (mreq_valid && !i_mreq_ready) ? stall_r + 1'b1 : '0;
      for (int m = 0; m < MIDS; m++) begin
        mem_age_r[m] <= mem_open_r[m] ? mem_age_r[m] + 1'b1 : '0;
      end
      if (i_mrsp_valid) begin
        mem_open_r[i_mrsp_id] <= 1'b0;
      end
      if (mreq_fire) begin
        mem_open_r[mreq.id] <= 1'b1;
        mem_we_r[mreq.id] <= mreq.we;
      end
    end
  end

  logic mem_ok;

  always_comb begin
    mem_ok = !i_mrsp_valid || mem_open_r[i_mrsp_id];
    mem_ok = mem_ok && (stall_r < AGE_W'(READY_MAX));
    for (int m = 0; m < MIDS; m++) begin
      if (mem_open_r[m] && mem_age_r[m] >= AGE_W'(RSP_MAX)) begin
        mem_ok = mem_ok && i_mrsp_valid && (i_mrsp_id == MREQ_ID_W'(m));
      end
    end
  end

  // AXI4 fabric: B after the burst's last beat, R beats of the oldest open burst of the ID,
  // and answers of one ID in order
  logic [AW_SLOTS-1:0][1:0] aw_ids_r;
  logic [$clog2(AW_SLOTS+1)-1:0] aw_count_r;
  logic [3:0] w_beat_r;
  logic [IDS-1:0][1:0] b_owed_r;
  logic [IDS-1:0][1:0] r_open_r;
  logic [IDS-1:0][3:0] r_beat_r;
  logic aw_fire;
  logic w_fire;
  logic ar_fire;
  logic r_fire;
  logic burst_written;

  assign aw_fire = awvalid && i_awready;
  assign w_fire = wvalid && i_wready;
  assign ar_fire = arvalid && i_arready;
  assign r_fire = i_rvalid && rready;
  assign burst_written = w_fire && (w_beat_r == 4'd15);
  assign rlast = (r_beat_r[i_rid[1:0]] == 4'd15);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_count_r <= '0;
      w_beat_r <= '0;
      b_owed_r <= '0;
      r_open_r <= '0;
      r_beat_r <= '0;
    end else begin
      if (w_fire) begin
        w_beat_r <= w_beat_r + 1'b1;
      end
      if (aw_fire && !burst_written) begin
        aw_ids_r[aw_count_r] <= awid[1:0];
        aw_count_r <= aw_count_r + 1'b1;
      end else if (burst_written) begin
        for (int s = 0; s < AW_SLOTS - 1; s++) begin
          aw_ids_r[s] <= aw_ids_r[s+1];
        end
        if (aw_fire) begin
          aw_ids_r[aw_count_r-1'b1] <= awid[1:0];
        end else begin
          aw_count_r <= aw_count_r - 1'b1;
        end
      end
      for (int k = 0; k < IDS; k++) begin
        b_owed_r[k] <= b_owed_r[k] + 2'(burst_written && aw_ids_r[0] == 2'(k))
                       - 2'(i_bvalid && i_bid[1:0] == 2'(k));
        r_open_r[k] <= r_open_r[k] + 2'(ar_fire && arid[1:0] == 2'(k))
                       - 2'(r_fire && rlast && i_rid[1:0] == 2'(k));
        if (r_fire && i_rid[1:0] == 2'(k)) begin
          r_beat_r[k] <= r_beat_r[k] + 1'b1;
        end
      end
    end
  end

  logic axi_ok;

  assign axi_ok = (!i_bvalid || (i_bid < AXI_ID_W'(IDS) && b_owed_r[i_bid[1:0]] != '0))
                  && (!i_rvalid || (rready && i_rid < AXI_ID_W'(IDS)
                                    && r_open_r[i_rid[1:0]] != '0))
                  && (!w_fire || aw_count_r != '0 || aw_fire);

  // the control block passes a command only while the queue has room
  blk_cmd_t cmd_in;
  logic cmd_ok;
  logic cmd_fire;
  logic [2:0] open_r;
  blk_kind_e [BLK_QUEUE_DEPTH-1:0] kinds_r;
  logic head_axi;

  assign cmd_in = blk_cmd_t'(i_cmd);
  assign cmd_ok = !i_cmd_valid || cmd_ready;
  assign cmd_fire = i_cmd_valid && cmd_ready;
  assign head_axi = (open_r != '0)
                    && (kinds_r[0] == BLK_BANK_TO_AXI || kinds_r[0] == BLK_AXI_TO_BANK);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r <= '0;
    end else begin
      open_r <= open_r + 3'(cmd_fire) - 3'(done_valid);
      if (done_valid) begin
        for (int q = 0; q < BLK_QUEUE_DEPTH - 1; q++) begin
          kinds_r[q] <= kinds_r[q+1];
        end
      end
      if (cmd_fire) begin
        kinds_r[open_r-3'(done_valid)] <= cmd_in.kind;
      end
    end
  end

  // A buffer slot is free again once the first beat of its row has been taken, because the
  // second then moves into the W register. A read into a slot that still waits for that beat
  // would overwrite a row that has not left.
  localparam int unsigned SLOTS = 8;

  logic [SLOTS-1:0] slot_live_r;
  logic [SLOTS-1:0][4:0] slot_row_r;
  logic [5:0] w_count_r;
  logic slot_ok;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_live_r <= '0;
      w_count_r <= '0;
    end else begin
      if (w_fire) begin
        w_count_r <= w_count_r + 1'b1;
      end
      for (int s = 0; s < SLOTS; s++) begin
        if (w_fire && !w_count_r[0] && slot_row_r[s] == w_count_r[5:1]) begin
          slot_live_r[s] <= 1'b0;
        end
      end
      if (mreq_fire && !mreq.we) begin
        slot_live_r[mreq.id[2:0]] <= 1'b1;
        slot_row_r[mreq.id[2:0]] <= mreq.row[4:0];
      end
    end
  end

  assign slot_ok = !(mreq_fire && !mreq.we) || (mreq.id < MREQ_ID_W'(SLOTS)
                                                && !slot_live_r[mreq.id[2:0]]);

  // without ticks only bank-to-AXI4 moves run, so every write beat carries a row
  logic kind_ok;

  assign kind_ok = TICKS || !i_cmd_valid || (cmd_in.kind == BLK_BANK_TO_AXI);

  m_inputs :
  assume property (@(posedge i_clk) !i_rst_n || (mem_ok && axi_ok && cmd_ok && kind_ok));

  // offered addresses and write beats hold until taken
  logic aw_wait_r;
  logic w_wait_r;
  logic ar_wait_r;
  logic [AXI_ADDR_W+AXI_ID_W-1:0] aw_held_r;
  logic [AXI_DATA_W+AXI_DATA_W/8:0] w_held_r;
  logic [AXI_ADDR_W+AXI_ID_W-1:0] ar_held_r;

  always_ff @(posedge i_clk) begin
    aw_wait_r <= i_rst_n && awvalid && !i_awready;
    w_wait_r  <= i_rst_n && wvalid && !i_wready;
    ar_wait_r <= i_rst_n && arvalid && !i_arready;
    aw_held_r <= {awaddr, awid};
    w_held_r  <= {wlast, wstrb, wdata};
    ar_held_r <= {araddr, arid};
  end

  // a command that sees no AXI4 handshake ends soon after its third tick
  logic [1:0] quiet_ticks_r;
  logic [AGE_W-1:0] ending_r;
  logic axi_handshake;

  assign axi_handshake = aw_fire || w_fire || ar_fire || i_bvalid || r_fire;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || done_valid || axi_handshake || !head_axi) begin
      quiet_ticks_r <= '0;
      ending_r <= '0;
    end else begin
      if (TICKS && i_tick && quiet_ticks_r != 2'd3) begin
        quiet_ticks_r <= quiet_ticks_r + 1'b1;
      end
      if (quiet_ticks_r == 2'd3 && ending_r != '1) begin
        ending_r <= ending_r + 1'b1;
      end
    end
  end

  a_done_once :
  assert property (@(posedge i_clk) !checking || !done_valid || (open_r != '0));
  a_open_bounded :
  assert property (@(posedge i_clk) !checking || (open_r <= 3'(BLK_QUEUE_DEPTH)));
  a_aw_hold :
  assert property (@(posedge i_clk)
    !checking || !aw_wait_r || (awvalid && {awaddr, awid} == aw_held_r));
  a_w_hold :
  assert property (@(posedge i_clk)
    !checking || !w_wait_r || (wvalid && {wlast, wdata} == {w_held_r[AXI_DATA_W+AXI_DATA_W/8], w_held_r[AXI_DATA_W-1:0]}
                               && (wstrb == w_held_r[AXI_DATA_W+:AXI_DATA_W/8] || wstrb == '0)));
  a_ar_hold :
  assert property (@(posedge i_clk)
    !checking || !ar_wait_r || (arvalid && {araddr, arid} == ar_held_r));
  a_slot_free :
  assert property (@(posedge i_clk) !checking || TICKS || slot_ok);
  a_timeout_ends :
  assert property (@(posedge i_clk) !checking || (ending_r <= AGE_W'(END_MAX)));

endmodule
