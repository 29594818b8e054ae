module alp_block_tx
  import alp_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,
  input logic i_clear,
  input logic i_tick,

  // active bank-to-remote command
  input logic                            i_go,
  input logic [           CLUSTER_W-1:0] i_cluster,
  input logic [OFFSET_W-BLK_BYTES_LOG2-1:0] i_dest_block,

  // row buffer
  input  logic       [BLK_BUF_ROWS-1:0]                 i_full,
  input  blk_words_t [BLK_BUF_ROWS-1:0]                 i_data,
  input  logic       [BLK_BUF_ROWS-1:0][BEAT_WORDS-1:0] i_bad,
  output logic       [BLK_BUF_ROWS-1:0]                 o_release,

  // mesh interface: outgoing line writes and their acknowledgments
  output logic             o_tx_valid,
  output flit_t            o_tx_flit,
  input  logic             i_tx_ready,
  input  logic             i_ack_valid,
  input  logic [TID_W-1:0] i_ack_id,
  input  logic             i_ack_err,

  output logic o_fail,
  output logic o_done,
  output logic o_err_mesh
);

  localparam int unsigned PEND_W = 6;

  typedef enum logic [1:0] {
    SLOT_FREE  = 2'd0,
    SLOT_BUSY  = 2'd1,
    SLOT_STALE = 2'd2
  } slot_e;

  logic [BLK_LINE_W:0] tx_line_r;
  logic [2:0] tx_flit_r;
  logic [BLK_LINE_W-1:0] tx_idx;
  logic [BLK_BUF_W-1:0] tx_slot_lo;
  logic [BLK_BUF_W-1:0] tx_slot_hi;
  logic tx_fire;
  logic tx_tail;
  logic tx_line_ready;
  logic tx_drop;
  logic tx_abandon_r;
  slot_e [BLK_LINES-1:0] slot_r;
  logic [BLK_LINES-1:0][2:0] slot_age_r;
  logic [BLK_LINES-1:0] slot_busy;
  logic [BLK_LINES-1:0] slot_timeout;
  logic ack_hit;
  logic ack_fail;
  logic [BLK_LINE_W-1:0] ack_idx;

  assign tx_idx = tx_line_r[BLK_LINE_W-1:0];
  assign tx_slot_lo = {tx_idx[BLK_BUF_W-2:0], 1'b0};
  assign tx_slot_hi = {tx_idx[BLK_BUF_W-2:0], 1'b1};
  assign tx_line_ready = i_go && (tx_line_r < (BLK_LINE_W + 1)'(BLK_LINES))
                         && i_full[tx_slot_lo] && i_full[tx_slot_hi];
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
    if (!i_rst_n || i_clear) begin
      tx_abandon_r <= 1'b0;
    end else if (head_waiting && i_tick && tx_wait_r == 2'(BLK_TIMEOUT_TICKS - 1)) begin
      tx_abandon_r <= 1'b1;
    end
  end

  assign tx_tail = (tx_flit_r == 3'(LINE_DATA_FLITS));

  always_comb begin
    pkt_line_t head;
    logic [BLK_BUF_W-1:0] slot;
    logic [1:0] pair;
    head = '0;
    head.head.kind = PKT_LINE;
    head.head.dst = i_cluster;
    head.head.id = TID_W'(tx_idx);
    head.line = {i_dest_block, tx_idx};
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
        o_tx_flit.poison[h] = i_bad[slot][pair+2'(h)];
        o_tx_flit.data[h*64+:64] = i_bad[slot][pair+2'(h)] ? '0 : i_data[slot][pair+2'(h)];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      tx_line_r <= '0;
      tx_flit_r <= '0;
    end else begin
      if (tx_fire) begin
        tx_flit_r <= tx_tail ? '0 : tx_flit_r + 1'b1;
        if (tx_tail) begin
          tx_line_r <= tx_line_r + 1'b1;
        end
      end
      if (tx_drop) begin
        tx_line_r <= tx_line_r + 1'b1;
      end
    end
  end

  always_comb begin
    o_release = '0;
    if ((tx_fire && tx_tail) || tx_drop) begin
      o_release[tx_slot_lo] = 1'b1;
      o_release[tx_slot_hi] = 1'b1;
    end
  end

  assign ack_idx = i_ack_id[BLK_LINE_W-1:0];
  assign ack_hit = i_ack_valid && (i_ack_id[TID_W-1:BLK_LINE_W] == '0);
  assign ack_fail = ack_hit && i_ack_err && (slot_r[ack_idx] == SLOT_BUSY);

  // A line write that sees no acknowledgment by its third tick fails. Its slot then stays out
  // of use until the late acknowledgment arrives or seven more ticks pass, so that a late
  // acknowledgment is never taken for a newer line write.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_r <= {BLK_LINES{SLOT_FREE}};
      slot_age_r <= '0;
    end else begin
      for (int l = 0; l < BLK_LINES; l++) begin
        if (ack_hit && ack_idx == BLK_LINE_W'(l)) begin
          slot_r[l] <= SLOT_FREE;
        end else if (tx_fire && tx_tail && tx_idx == BLK_LINE_W'(l)) begin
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
    for (int l = 0; l < BLK_LINES; l++) begin
      slot_busy[l] = (slot_r[l] == SLOT_BUSY);
      slot_timeout[l] = i_tick && slot_busy[l] && !(ack_hit && ack_idx == BLK_LINE_W'(l))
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
  assign o_fail = ack_fail || (slot_timeout != '0) || tx_drop;
  assign o_done = (tx_line_r == (BLK_LINE_W + 1)'(BLK_LINES)) && (slot_busy == '0);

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
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_go |-> (slot_busy == '0));

endmodule
