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

  localparam int unsigned BLOCK_ROWS = 32;
  localparam int unsigned ROW_IDX_W = 5;
  localparam int unsigned BUF_ROWS = 8;
  localparam int unsigned BUF_W = 3;
  localparam int unsigned BURSTS = 4;
  localparam int unsigned BURST_W = 2;
  localparam int unsigned BEAT_IDX_W = 4;
  localparam int unsigned LINES = 16;
  localparam int unsigned LINE_IDX_W = 4;
  localparam int unsigned MAX_WRITES = 8;
  localparam int unsigned WORD_BYTES = 8;
  localparam int unsigned PEND_W = 6;
  localparam logic [7:0] BURST_LEN = 8'd15;
  localparam logic [2:0] BEAT_SIZE = 3'd4;
  localparam logic [1:0] BURST_INCR = 2'b01;
  localparam int unsigned BURST_BEATS = 16;
  localparam int unsigned OWED_W = $clog2(BLK_AXI_OWED_MAX + 1);
  localparam int unsigned ZERO_W = $clog2(BURSTS * BLK_AXI_OWED_MAX * BURST_BEATS + 1);
  localparam int unsigned TICKS_W = $clog2(BLK_AXI_TIMEOUT_TICKS);
  localparam int unsigned BASE_W = AXI_ADDR_W - BLK_BYTES_LOG2;

  // one bit of the memory switch id tells the command path from incoming line writes
  localparam int unsigned ID_RX_BIT = MREQ_ID_W - 1;

  typedef logic [BEAT_WORDS-1:0][63:0] words_t;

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

  // bank reads into the row buffer
  logic axi_stop;
  logic timeout;
  logic [ROW_IDX_W:0] rd_next_r;
  logic [BUF_ROWS-1:0] buf_busy_r;
  logic [BUF_ROWS-1:0] buf_full_r;
  words_t [BUF_ROWS-1:0] buf_data_r;
  logic [BUF_ROWS-1:0][BEAT_WORDS-1:0] buf_bad_r;
  logic [BUF_ROWS-1:0] buf_free;
  logic [BUF_W-1:0] rd_slot;
  logic rd_offer;
  logic rd_issue;

  assign rd_slot = rd_next_r[BUF_W-1:0];
  assign rd_offer = bank_source && !(kind_to_axi && axi_stop) && (rd_next_r < (ROW_IDX_W + 1)'(BLOCK_ROWS)) && !buf_busy_r[rd_slot];
  assign rd_issue = rd_offer && cmd_grant;

  // read data decode
  words_t rsp_words;
  logic [BEAT_WORDS-1:0] rsp_corrected;
  logic [BEAT_WORDS-1:0] rsp_unc;
  logic [BEAT_WORDS-1:0] rsp_poison;

  for (genvar w = 0; w < BEAT_WORDS; w++) begin : g_dec
    alp_secded_dec u_dec (
      .i_cw(i_mrsp.rdata[w*CW_W+:CW_W]),
      .o_data(rsp_words[w]),
      .o_corrected(rsp_corrected[w]),
      .o_uncorrectable(rsp_unc[w]),
      .o_poison(rsp_poison[w])
    );
  end

  logic [BEAT_WORDS-1:0] err_corrected_r;
  logic [BEAT_WORDS-1:0] err_uncorrected_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_corrected_r <= '0;
      err_uncorrected_r <= '0;
    end else begin
      err_corrected_r <= rsp_cmd_read ? rsp_corrected : '0;
      err_uncorrected_r <= rsp_cmd_read ? (rsp_unc & ~rsp_poison) : '0;
    end
  end

  assign o_err_corrected = err_corrected_r;
  assign o_err_uncorrected = err_uncorrected_r;

  always_ff @(posedge i_clk) begin
    if (rsp_cmd_read) begin
      buf_data_r[i_mrsp.id[BUF_W-1:0]] <= rsp_words;
      buf_bad_r[i_mrsp.id[BUF_W-1:0]] <= rsp_unc;
    end
  end

  // W side of a bank-to-AXI4 move
  logic [ROW_IDX_W:0] w_row_r;
  logic w_half_r;
  logic [BUF_W-1:0] w_slot;
  logic w_live;
  logic w_load;
  logic w_live_load;
  logic w_fire;
  logic [ZERO_W-1:0] zero_beats_r;
  logic zero_pending;
  logic [BURST_W:0] aw_next_r;
  logic [BURST_W:0] b_count_r;
  logic [BURSTS-1:0] b_seen_r;
  logic aw_load;
  logic aw_fire;
  logic b_fire;
  logic b_owed;
  logic b_live;
  logic b_err;

  assign w_slot = w_row_r[BUF_W-1:0];
  assign zero_pending = (zero_beats_r != '0);
  assign w_live = kind_to_axi && !axi_stop && (w_row_r < (ROW_IDX_W + 1)'(BLOCK_ROWS))
                  && buf_full_r[w_slot];

  // Write beats are offered from a register of their own for the same reason as addresses.
  // The rest of a burst left by a timed-out command goes out with no byte enabled.
  logic w_valid_r;
  logic [AXI_DATA_W-1:0] w_data_r;
  logic [AXI_DATA_W/8-1:0] w_strb_r;
  logic w_last_r;

  assign w_fire = w_valid_r && i_wready;
  assign w_load = (zero_pending || w_live) && (!w_valid_r || i_wready);
  assign w_live_load = w_load && !zero_pending;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      w_valid_r <= 1'b0;
    end else if (w_load) begin
      w_valid_r <= 1'b1;
    end else if (w_fire) begin
      w_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    logic [1:0] pick;
    if (w_load) begin
      w_data_r <= '0;
      w_strb_r <= '0;
      w_last_r <= (zero_beats_r[BEAT_IDX_W-1:0] == BEAT_IDX_W'(1));
      if (!zero_pending) begin
        w_last_r <= w_half_r && (w_row_r[BUF_W-1:0] == '1);
        for (int h = 0; h < 2; h++) begin
          pick = {w_half_r, 1'(h)};
          w_data_r[h*64+:64] <= buf_data_r[w_slot][pick];
          w_strb_r[h*WORD_BYTES+:WORD_BYTES] <= buf_bad_r[w_slot][pick] ? '0 : '1;
        end
      end
    end else if (timeout) begin
      // The beat waiting here at a timeout belongs to the rest of the burst, so it loses its
      // strobes. Only a beat already offered by the isolation stage reaches memory late.
      w_strb_r <= '0;
    end
  end

  assign o_wvalid = w_valid_r;
  assign o_wdata  = w_data_r;
  assign o_wstrb  = w_strb_r;
  assign o_wlast  = w_last_r;

  // Addresses are offered from their own registers, which outlive the command, so an address
  // that a timed-out command offered stays valid until it is taken.
  logic aw_valid_r;
  logic [BURST_W-1:0] aw_pos_r;
  logic [BASE_W-1:0] aw_base_r;

  assign aw_fire = aw_valid_r && i_awready;
  assign aw_load = kind_to_axi && !axi_stop && (aw_next_r < (BURST_W + 1)'(BURSTS))
                   && (!aw_valid_r || i_awready);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_valid_r <= 1'b0;
    end else if (aw_load) begin
      aw_valid_r <= 1'b1;
    end else if (aw_fire) begin
      aw_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (aw_load) begin
      aw_pos_r  <= aw_next_r[BURST_W-1:0];
      aw_base_r <= cmd.far_addr[AXI_ADDR_W-1:BLK_BYTES_LOG2];
    end
  end

  assign o_awvalid = aw_valid_r;
  assign o_awid = AXI_ID_W'(aw_pos_r);
  assign o_awaddr = {aw_base_r, aw_pos_r, 8'd0};
  assign o_awlen = BURST_LEN;
  assign o_awsize = BEAT_SIZE;
  assign o_awburst = BURST_INCR;

  // responses owed to timed-out bursts come first on their ID
  logic [BURSTS-1:0][OWED_W-1:0] owed_b_r;

  assign o_bready = 1'b1;
  assign b_fire = i_bvalid;
  assign b_owed = b_fire && (owed_b_r[i_bid[BURST_W-1:0]] != '0);
  assign b_live = b_fire && !b_owed;
  assign b_err = b_live && i_bresp[1];

  // outgoing line writes of a bank-to-remote move
  typedef enum logic [1:0] {
    SLOT_FREE  = 2'd0,
    SLOT_BUSY  = 2'd1,
    SLOT_STALE = 2'd2
  } slot_e;

  logic [LINE_IDX_W:0] tx_line_r;
  logic [2:0] tx_flit_r;
  logic [LINE_IDX_W-1:0] tx_idx;
  logic [BUF_W-1:0] tx_slot_lo;
  logic [BUF_W-1:0] tx_slot_hi;
  logic tx_fire;
  logic tx_tail;
  logic tx_line_ready;
  logic tx_drop;
  logic tx_abandon_r;
  slot_e [LINES-1:0] slot_r;
  logic [LINES-1:0][2:0] slot_age_r;
  logic [LINES-1:0] slot_busy;
  logic [LINES-1:0] slot_timeout;
  logic ack_hit;
  logic ack_fail;
  logic [LINE_IDX_W-1:0] ack_idx;

  assign tx_idx = tx_line_r[LINE_IDX_W-1:0];
  assign tx_slot_lo = {tx_idx[BUF_W-2:0], 1'b0};
  assign tx_slot_hi = {tx_idx[BUF_W-2:0], 1'b1};
  assign tx_line_ready = kind_remote && (tx_line_r < (LINE_IDX_W + 1)'(LINES))
                         && buf_full_r[tx_slot_lo] && buf_full_r[tx_slot_hi];
  assign o_tx_valid = tx_line_ready && (slot_r[tx_idx] == SLOT_FREE) && !tx_abandon_r;
  assign tx_fire = o_tx_valid && i_tx_ready;
  assign tx_drop = tx_line_ready && tx_abandon_r;

  // A head that the mesh interface leaves waiting for three ticks ends the move. Each line that
  // is left is then read and dropped as a failed line write, so the command still completes.
  logic [1:0] tx_wait_r;
  logic head_waiting;

  assign head_waiting = o_tx_valid && !i_tx_ready && (tx_flit_r == '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !head_waiting) begin
      tx_wait_r <= '0;
    end else if (i_tick) begin
      tx_wait_r <= tx_wait_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || cmd_done) begin
      tx_abandon_r <= 1'b0;
    end else if (head_waiting && i_tick && tx_wait_r == 2'(BLK_TIMEOUT_TICKS - 1)) begin
      tx_abandon_r <= 1'b1;
    end
  end

  assign tx_tail = (tx_flit_r == 3'(LINE_DATA_FLITS));

  always_comb begin
    pkt_line_t head;
    logic [BUF_W-1:0] slot;
    logic [1:0] pair;
    head = '0;
    head.head.kind = PKT_LINE;
    head.head.dst = cmd.far_addr[CLUSTER_LSB+:CLUSTER_W];
    head.head.id = TID_W'(tx_idx);
    head.line = {cmd.far_addr[OFFSET_W-1:BLK_BYTES_LOG2], tx_idx};
    slot = (tx_flit_r > 3'd2) ? tx_slot_hi : tx_slot_lo;
    pair = {~tx_flit_r[0], 1'b0};
    o_tx_flit = '0;
    o_tx_flit.vc = VC_REQ0;
    o_tx_flit.head = (tx_flit_r == '0);
    o_tx_flit.tail = tx_tail;
    if (tx_flit_r == '0) begin
      o_tx_flit.data = head;
    end else begin
      // a poisoned word travels as zero data
      for (int h = 0; h < 2; h++) begin
        o_tx_flit.poison[h] = buf_bad_r[slot][pair+2'(h)];
        o_tx_flit.data[h*64+:64] = buf_bad_r[slot][pair+2'(h)] ? '0 : buf_data_r[slot][pair+2'(h)];
      end
    end
  end

  assign ack_idx = i_ack_id[LINE_IDX_W-1:0];
  assign ack_hit = i_ack_valid && (i_ack_id[TID_W-1:LINE_IDX_W] == '0);
  assign ack_fail = ack_hit && i_ack_err && (slot_r[ack_idx] == SLOT_BUSY);

  // A line write that sees no acknowledgment by its third tick fails. Its slot then stays out
  // of use until the late acknowledgment arrives or seven more ticks pass, so that a late
  // acknowledgment is never taken for a newer line write.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_r <= {LINES{SLOT_FREE}};
      slot_age_r <= '0;
    end else begin
      for (int l = 0; l < LINES; l++) begin
        if (ack_hit && ack_idx == LINE_IDX_W'(l)) begin
          slot_r[l] <= SLOT_FREE;
        end else if (tx_fire && tx_tail && tx_idx == LINE_IDX_W'(l)) begin
          slot_r[l] <= SLOT_BUSY;
          slot_age_r[l] <= '0;
        end else if (i_tick && slot_r[l] != SLOT_FREE) begin
          slot_age_r[l] <= slot_age_r[l] + 1'b1;
          if (slot_timeout[l]) begin
            slot_r[l] <= SLOT_STALE;
            slot_age_r[l] <= '0;
          end else if (slot_r[l] == SLOT_STALE && slot_age_r[l] == 3'(BLK_QUARANTINE_TICKS - 1)) begin
            slot_r[l] <= SLOT_FREE;
          end
        end
      end
    end
  end

  always_comb begin
    for (int l = 0; l < LINES; l++) begin
      slot_busy[l] = (slot_r[l] == SLOT_BUSY);
      slot_timeout[l] = i_tick && slot_busy[l] && !(ack_hit && ack_idx == LINE_IDX_W'(l))
                        && (slot_age_r[l] == 3'(BLK_TIMEOUT_TICKS - 1));
    end
  end

  // mesh failures are counted one a cycle, several timeouts can end on one tick
  logic [PEND_W-1:0] mesh_pend_r;
  logic [PEND_W-1:0] mesh_new;

  assign mesh_new = PEND_W'($countones(slot_timeout)) + PEND_W'(ack_fail) + PEND_W'(tx_drop);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mesh_pend_r <= '0;
    end else begin
      mesh_pend_r <= mesh_pend_r + mesh_new - PEND_W'(mesh_pend_r != '0);
    end
  end

  assign o_err_mesh = (mesh_pend_r != '0);

  // buffer slots: taken at the read, filled by the response, freed by W or the packet tail
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || cmd_done) begin
      buf_busy_r <= '0;
      buf_full_r <= '0;
    end else begin
      if (rd_issue) begin
        buf_busy_r[rd_slot] <= 1'b1;
      end
      if (rsp_cmd_read) begin
        buf_full_r[i_mrsp.id[BUF_W-1:0]] <= 1'b1;
      end
      for (int s = 0; s < BUF_ROWS; s++) begin
        if (buf_free[s]) begin
          buf_busy_r[s] <= 1'b0;
          buf_full_r[s] <= 1'b0;
        end
      end
    end
  end

  always_comb begin
    buf_free = '0;
    if (w_live_load && w_half_r) begin
      buf_free[w_slot] = 1'b1;
    end
    if ((tx_fire && tx_tail) || tx_drop) begin
      buf_free[tx_slot_lo] = 1'b1;
      buf_free[tx_slot_hi] = 1'b1;
    end
  end

  // AXI4-to-bank: bursts, read beats and row writes
  logic [BURST_W:0] ar_next_r;
  logic ar_load;
  logic ar_fire;
  logic ar_valid_r;
  logic [BURST_W-1:0] ar_pos_r;
  logic [BASE_W-1:0] ar_base_r;

  assign ar_fire = ar_valid_r && i_arready;
  assign ar_load = kind_from_axi && !axi_stop && (ar_next_r < (BURST_W + 1)'(BURSTS))
                   && (!ar_valid_r || i_arready);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ar_valid_r <= 1'b0;
    end else if (ar_load) begin
      ar_valid_r <= 1'b1;
    end else if (ar_fire) begin
      ar_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (ar_load) begin
      ar_pos_r  <= ar_next_r[BURST_W-1:0];
      ar_base_r <= cmd.far_addr[AXI_ADDR_W-1:BLK_BYTES_LOG2];
    end
  end

  assign o_arvalid = ar_valid_r;
  assign o_arid = AXI_ID_W'(ar_pos_r);
  assign o_araddr = {ar_base_r, ar_pos_r, 8'd0};
  assign o_arlen = BURST_LEN;
  assign o_arsize = BEAT_SIZE;
  assign o_arburst = BURST_INCR;

  typedef struct packed {
    logic [BURST_W-1:0] burst;
    logic [AXI_DATA_W-1:0] data;
    logic bad;
    logic last;
  } rbeat_t;

  rbeat_t r_in;
  rbeat_t r_head;
  logic r_valid;
  logic r_pop;
  logic [1:0] r_count;

  assign r_in.burst = i_rid[BURST_W-1:0];
  assign r_in.data = i_rdata;
  assign r_in.bad = i_rresp[1];
  assign r_in.last = i_rlast;

  // read beats land in a small queue, so that RREADY never waits on the memory switch
  alp_fifo #(
    .WIDTH($bits(rbeat_t)),
    .DEPTH(2)
  ) u_beats (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_valid(i_rvalid),
    .o_ready(o_rready),
    .i_data (r_in),
    .o_valid(r_valid),
    .i_ready(r_pop),
    .o_data (r_head),
    .o_count(r_count)
  );

  logic [BURSTS-1:0][BEAT_IDX_W-1:0] r_beat_r;
  logic [BURSTS-1:0][AXI_DATA_W-1:0] r_low_r;
  logic [BURSTS-1:0] r_low_bad_r;
  logic [BURSTS-1:0] r_burst_err_r;
  logic [BURST_W:0] r_bursts_r;
  logic [BURSTS-1:0] r_done_r;
  logic [BURSTS-1:0][OWED_W-1:0] owed_r_r;
  logic r_owed;
  logic r_live;
  logic r_live_pop;
  logic [BEAT_IDX_W-1:0] r_beat;
  logic r_odd;
  logic wr_room;
  logic wr_offer;
  logic wr_issue;
  logic r_burst_end;
  logic r_burst_failed;
  logic [MAX_WRITES-1:0] wr_busy_r;
  logic [$clog2(MAX_WRITES)-1:0] wr_id;
  logic [BEAT_WORDS-1:0] wr_poison;
  beat_t wr_beat;

  assign r_beat = r_beat_r[r_head.burst];
  assign r_odd = r_beat[0];
  assign wr_room = (wr_busy_r != '1);

  // acknowledgments return in any order, so a write takes the lowest free id
  always_comb begin
    wr_id = '0;
    for (int i = MAX_WRITES - 1; i >= 0; i--) begin
      if (!wr_busy_r[i]) begin
        wr_id = $bits(wr_id)'(i);
      end
    end
  end
  // beats of bursts owed by a timed-out command are dropped
  assign r_owed = r_valid && (owed_r_r[r_head.burst] != '0);
  assign r_live = r_valid && !r_owed;
  assign wr_offer = kind_from_axi && r_live && r_odd && wr_room;
  assign wr_issue = wr_offer && cmd_grant;
  assign r_live_pop = r_live && (!r_odd || wr_issue);
  assign r_pop = r_owed || r_live_pop;
  assign r_burst_end = r_live_pop && r_head.last;
  assign r_burst_failed = r_burst_end && (r_burst_err_r[r_head.burst] || r_head.bad
                                          || r_beat != BEAT_IDX_W'(BURST_LEN));

  // an error beat is written as poison
  assign wr_poison = {{2{r_head.bad}}, {2{r_low_bad_r[r_head.burst]}}};

  for (genvar w = 0; w < BEAT_WORDS; w++) begin : g_enc
    logic [63:0] word;
    assign word = (w < 2) ? r_low_r[r_head.burst][(w%2)*64+:64] : r_head.data[(w%2)*64+:64];
    alp_secded_enc u_enc (
      .i_data(wr_poison[w] ? '0 : word),
      .i_poison(wr_poison[w]),
      .o_cw(wr_beat[w*CW_W+:CW_W])
    );
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || cmd_done) begin
      r_beat_r <= '0;
      r_low_bad_r <= '0;
      r_burst_err_r <= '0;
    end else if (r_live_pop) begin
      r_beat_r[r_head.burst] <= r_head.last ? '0 : r_beat + 1'b1;
      if (!r_odd) begin
        r_low_bad_r[r_head.burst] <= r_head.bad;
      end
      if (r_head.last) begin
        r_burst_err_r[r_head.burst] <= 1'b0;
      end else if (r_head.bad) begin
        r_burst_err_r[r_head.burst] <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (r_live_pop && !r_odd) begin
      r_low_r[r_head.burst] <= r_head.data;
    end
  end

  always_comb begin
    cmd_req = '0;
    cmd_offer = rd_offer || wr_offer;
    if (wr_offer) begin
      cmd_req.we = 1'b1;
      cmd_req.row = {cmd.local_block, r_head.burst, r_beat[BEAT_IDX_W-1:1]};
      cmd_req.id = MREQ_ID_W'(wr_id);
      cmd_req.wdata = wr_beat;
    end else begin
      cmd_req.row = {cmd.local_block, rd_next_r[ROW_IDX_W-1:0]};
      cmd_req.id = MREQ_ID_W'(rd_slot);
    end
  end

  // AXI4 timeout and the bursts it leaves owed
  logic axi_kind;
  logic axi_progress;
  logic [TICKS_W-1:0] axi_ticks_r;
  logic timed_out_r;
  logic owed_full;
  logic [BURSTS-1:0] b_full;
  logic [BURSTS-1:0] r_full;
  logic [BURSTS-1:0] b_add;
  logic [BURSTS-1:0] b_sub;
  logic [BURSTS-1:0] r_add;
  logic [BURSTS-1:0] r_sub;
  logic [ZERO_W-1:0] zero_add;
  logic rd_pending;
  logic [BURSTS-1:0] b_owed_any;
  logic [BURSTS-1:0] r_owed_any;

  assign axi_kind = kind_to_axi || kind_from_axi;
  assign axi_progress = aw_fire || w_fire || b_fire || ar_fire || (i_rvalid && o_rready);
  assign owed_full = !timed_out_r
                     && ((kind_to_axi && (b_full != '0)) || (kind_from_axi && (r_full != '0)));
  assign timeout = axi_kind && !timed_out_r && !owed_full && i_tick && !axi_progress
                   && (axi_ticks_r == TICKS_W'(BLK_AXI_TIMEOUT_TICKS - 1));
  assign axi_stop = timed_out_r || owed_full || timeout;
  assign rd_pending = ((buf_busy_r & ~buf_full_r) != '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || cmd_done || axi_progress) begin
      axi_ticks_r <= '0;
    end else if (axi_kind && !timed_out_r && i_tick) begin
      axi_ticks_r <= axi_ticks_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || cmd_done) begin
      timed_out_r <= 1'b0;
    end else if (timeout) begin
      timed_out_r <= 1'b1;
    end
  end

  always_comb begin
    for (int b = 0; b < BURSTS; b++) begin
      b_full[b] = (owed_b_r[b] == OWED_W'(BLK_AXI_OWED_MAX));
      b_owed_any[b] = (owed_b_r[b] != '0);
      r_owed_any[b] = (owed_r_r[b] != '0);
      r_full[b] = (owed_r_r[b] == OWED_W'(BLK_AXI_OWED_MAX));
      b_add[b] = timeout && kind_to_axi && ((BURST_W + 1)'(b) < aw_next_r) && !b_seen_r[b];
      b_sub[b] = b_owed && (i_bid[BURST_W-1:0] == BURST_W'(b));
      r_add[b] = timeout && kind_from_axi && ((BURST_W + 1)'(b) < ar_next_r) && !r_done_r[b]
                 && !(r_burst_end && (r_head.burst == BURST_W'(b)));
      r_sub[b] = r_owed && r_head.last && (r_head.burst == BURST_W'(b));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      owed_b_r <= '0;
      owed_r_r <= '0;
    end else begin
      for (int b = 0; b < BURSTS; b++) begin
        owed_b_r[b] <= owed_b_r[b] + OWED_W'(b_add[b]) - OWED_W'(b_sub[b]);
        owed_r_r[b] <= owed_r_r[b] + OWED_W'(r_add[b]) - OWED_W'(r_sub[b]);
      end
    end
  end

  // every beat of a burst whose address was loaded is still owed to the W channel
  assign zero_add = (timeout && kind_to_axi) ?
      ZERO_W'({aw_next_r, 4'd0}) - ZERO_W'({w_row_r, w_half_r}) : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      zero_beats_r <= '0;
    end else begin
      zero_beats_r <= zero_beats_r + zero_add - ZERO_W'(w_load && zero_pending);
    end
  end

  // completion
  logic cmd_fail;

  always_comb begin
    cmd_done = 1'b0;
    if (kind_to_axi) begin
      cmd_done = owed_full || (timed_out_r ? !rd_pending : (b_count_r == (BURST_W + 1)'(BURSTS)));
    end else if (kind_from_axi) begin
      cmd_done = owed_full
                 || ((timed_out_r || (r_bursts_r == (BURST_W + 1)'(BURSTS)))
                     && (wr_busy_r == '0) && !wr_issue);
    end else if (kind_remote) begin
      cmd_done = (tx_line_r == (LINE_IDX_W + 1)'(LINES)) && (slot_busy == '0);
    end else if (kind_bad) begin
      cmd_done = 1'b1;
    end
  end

  assign cmd_fail = (rsp_cmd_read && (rsp_unc != '0))
                    || b_err || r_burst_failed || ack_fail || (slot_timeout != '0) || tx_drop
                    || kind_bad || timeout || owed_full;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || cmd_done) begin
      rd_next_r <= '0;
      w_row_r <= '0;
      w_half_r <= 1'b0;
      aw_next_r <= '0;
      b_count_r <= '0;
      b_seen_r <= '0;
      ar_next_r <= '0;
      r_bursts_r <= '0;
      r_done_r <= '0;
      tx_line_r <= '0;
      tx_flit_r <= '0;
      cmd_err_r <= 1'b0;
    end else begin
      if (rd_issue) begin
        rd_next_r <= rd_next_r + 1'b1;
      end
      if (w_live_load) begin
        w_half_r <= !w_half_r;
        if (w_half_r) begin
          w_row_r <= w_row_r + 1'b1;
        end
      end
      if (aw_load) begin
        aw_next_r <= aw_next_r + 1'b1;
      end
      if (b_live) begin
        b_count_r <= b_count_r + 1'b1;
        b_seen_r[i_bid[BURST_W-1:0]] <= 1'b1;
      end
      if (ar_load) begin
        ar_next_r <= ar_next_r + 1'b1;
      end
      if (r_burst_end) begin
        r_bursts_r <= r_bursts_r + 1'b1;
        r_done_r[r_head.burst] <= 1'b1;
      end
      if (tx_fire) begin
        tx_flit_r <= tx_tail ? '0 : tx_flit_r + 1'b1;
        if (tx_tail) begin
          tx_line_r <= tx_line_r + 1'b1;
        end
      end
      if (tx_drop) begin
        tx_line_r <= tx_line_r + 1'b1;
      end
      if (cmd_fail) begin
        cmd_err_r <= 1'b1;
      end
    end
  end

  // row writes in flight
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_busy_r <= '0;
    end else begin
      if (wr_issue) begin
        wr_busy_r[wr_id] <= 1'b1;
      end
      if (rsp_cmd_ack) begin
        wr_busy_r[i_mrsp.id[$bits(wr_id)-1:0]] <= 1'b0;
      end
    end
  end

  logic err_axi_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_axi_r <= 1'b0;
    end else begin
      err_axi_r <= b_err || (r_burst_end && (r_burst_err_r[r_head.burst] || r_head.bad)) || timeout
                   || (owed_full && cmd_done);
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

  assign o_idle = !cmd_valid && rx_idle && (out_count == '0) && !aw_valid_r && !ar_valid_r
                  && !w_valid_r && !zero_pending && (owed_b_r == '0) && (owed_r_r == '0);

  // OKAY and EXOKAY are treated alike, and the upper ID bits are checked only by assertions
  // verilator lint_off UNUSEDSIGNAL
  logic unused;
  assign unused = ^{cmd_count, r_count, i_bid[AXI_ID_W-1:BURST_W], i_rid[AXI_ID_W-1:BURST_W],
                    i_bresp[0], i_rresp[0], cmd.zero, cmd.far_addr[BLK_BYTES_LOG2-1:0]};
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
  a_read_into_taken_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    rsp_cmd_read |-> buf_busy_r[i_mrsp.id[BUF_W-1:0]] && !buf_full_r[i_mrsp.id[BUF_W-1:0]]);
  a_read_only_bank_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rsp_cmd_read |-> bank_source);
  a_buffer_empty_at_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_done_valid && !kind_bad && !timed_out_r && !owed_full |-> (buf_busy_r & ~buf_free) == '0);
  a_no_read_lost_at_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_done_valid |-> !rd_pending);

  // burst bookkeeping
  a_b_after_aw :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) b_live |-> (b_count_r < aw_next_r));
  a_b_known_id :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    b_fire |-> (i_bid[AXI_ID_W-1:BURST_W] == '0)
    && (b_owed || (kind_to_axi && !timed_out_r && (i_bid < AXI_ID_W'(aw_next_r))
                   && !b_seen_r[i_bid[BURST_W-1:0]])));
  a_r_known_id :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rvalid && o_rready |-> (i_rid[AXI_ID_W-1:BURST_W] == '0));
  a_r_live_of_command :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    r_live |-> kind_from_axi && !timed_out_r && ((BURST_W + 1)'(r_head.burst) < ar_next_r)
    && !r_done_r[r_head.burst]);
  a_bursts_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (aw_next_r <= (BURST_W + 1)'(BURSTS)) && (ar_next_r <= (BURST_W + 1)'(BURSTS))
    && (r_bursts_r <= ar_next_r));
  a_owed_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ((b_add & b_full) == '0) && ((r_add & r_full) == '0) && ((b_sub & ~b_owed_any) == '0)
    && ((r_sub & ~r_owed_any) == '0));
  a_zero_beats_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    timeout && kind_to_axi |-> ({w_row_r, w_half_r} <= {aw_next_r, 4'd0})
    && (32'(zero_beats_r) + 32'(zero_add) <= BURSTS * BLK_AXI_OWED_MAX * BURST_BEATS));
  a_timeout_only_waiting :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) timeout |-> !axi_progress && axi_kind);
  a_ack_of_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    rsp_cmd_ack |-> kind_from_axi && wr_busy_r[i_mrsp.id[$bits(
      wr_id
  )-1:0]]);
  a_w_after_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_wvalid && !i_wready |=> o_wvalid && $stable(
      o_wdata
  ) && $stable(
      o_wlast
  ));
  a_aw_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_awvalid && !i_awready |=> o_awvalid && $stable(
      o_awaddr
  ) && $stable(
      o_awid
  ));
  a_ar_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_arvalid && !i_arready |=> o_arvalid && $stable(
      o_araddr
  ) && $stable(
      o_arid
  ));

  // line writes
  a_tx_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_tx_valid && !i_tx_ready |=> (o_tx_valid && $stable(
      o_tx_flit
  )) || tx_abandon_r);
  a_tx_packet_whole :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (tx_flit_r != '0) |-> o_tx_valid);
  a_drop_between_packets :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tx_abandon_r |-> (tx_flit_r == '0));
  a_no_busy_slot_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !kind_remote |-> (slot_busy == '0));

endmodule
