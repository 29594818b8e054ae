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
  input  logic [GEN_W-1:0] i_ack_gen,
  input  logic             i_ack_err,

  // a move that cannot start ends at once
  output logic o_blocked,
  output logic o_fail,
  output logic o_done,
  output logic o_err_mesh
);

  localparam int unsigned PEND_W = 6;
  localparam int unsigned GENS = 1 << GEN_W;
  localparam int unsigned AGE_W = 2;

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
  logic [BLK_LINES-1:0] slot_busy_r;
  logic [BLK_LINES-1:0][GEN_W-1:0] slot_gen_r;
  logic [BLK_LINES-1:0][GENS-1:0] slot_stale_r;
  logic [BLK_LINES-1:0][AGE_W-1:0] slot_age_r;
  logic [BLK_LINES-1:0] slot_timeout;
  logic [BLK_LINES-1:0] slot_dead;
  logic [BLK_LINES-1:0] busy_stale;
  logic [BLK_LINES-1:0] ack_done;
  logic [BLK_LINES-1:0] ack_late;
  logic ack_line;
  logic ack_match;
  logic ack_fail;
  logic ack_count;
  logic [BLK_LINE_W-1:0] ack_idx;
  logic tx_start;
  logic all_dead_r;
  logic res_valid_r;
  logic [BLK_LINE_W-1:0] res_slot_r;
  logic [GEN_W-1:0] res_gen_r;

  assign tx_idx = tx_line_r[BLK_LINE_W-1:0];
  assign tx_slot_lo = {tx_idx[BLK_BUF_W-2:0], 1'b0};
  assign tx_slot_hi = {tx_idx[BLK_BUF_W-2:0], 1'b1};
  assign tx_line_ready = i_go && (tx_line_r < (BLK_LINE_W + 1)'(BLK_LINES))
                         && i_full[tx_slot_lo] && i_full[tx_slot_hi];
  assign o_tx_valid = tx_line_ready && !tx_abandon_r && res_valid_r;
  assign tx_fire = o_tx_valid && i_tx_ready;
  assign tx_drop = tx_line_ready && tx_abandon_r;

  // A head that the mesh interface leaves waiting for three ticks ends the move, and so does a
  // move that runs out of usable slots. Each line that is left is then read and dropped as a
  // failed line write, so the command still completes.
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
    end else if (i_go && !tx_start && all_dead_r) begin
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
    head.head.id = TID_W'(res_slot_r);
    head.head.gen = res_gen_r;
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

  // Each slot's next generation is the first after its last one that has no acknowledgment
  // outstanding. A slot whose four generations are all stale is out of use.
  logic [BLK_LINES-1:0][GEN_W-1:0] next_gen;
  logic [BLK_LINES-1:0] slot_free;

  always_comb begin
    for (int l = 0; l < BLK_LINES; l++) begin
      logic found;
      found = 1'b0;
      next_gen[l] = slot_gen_r[l];
      for (int i = 1; i <= GENS; i++) begin
        if (!found && !slot_stale_r[l][GEN_W'(slot_gen_r[l]+GEN_W'(i))]) begin
          found = 1'b1;
          next_gen[l] = GEN_W'(slot_gen_r[l] + GEN_W'(i));
        end
      end
      slot_dead[l] = (slot_stale_r[l] == '1);
      slot_free[l] = !slot_busy_r[l] && !slot_dead[l]
                     && !(res_valid_r && res_slot_r == BLK_LINE_W'(l));
    end
  end

  // The slot of the next line write is reserved a cycle ahead, from a pointer that moves on by
  // one slot a line, so a move's lines keep the same slots while none is lost.
  logic [BLK_LINE_W-1:0] ptr_r;
  logic [BLK_LINES-1:0] free_ahead;
  logic [BLK_LINE_W-1:0] pick;
  logic pick_valid;

  assign free_ahead = slot_free & ~((BLK_LINES'(1) << ptr_r) - 1'b1);

  always_comb begin
    pick = '0;
    pick_valid = 1'b0;
    for (int l = BLK_LINES - 1; l >= 0; l--) begin
      if (slot_free[l]) begin
        pick = BLK_LINE_W'(l);
        pick_valid = 1'b1;
      end
    end
    for (int l = BLK_LINES - 1; l >= 0; l--) begin
      if (free_ahead[l]) begin
        pick = BLK_LINE_W'(l);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      res_valid_r <= 1'b0;
      res_slot_r <= '0;
      res_gen_r <= '0;
      ptr_r <= '0;
    end else if (!res_valid_r || (tx_fire && tx_tail)) begin
      res_valid_r <= pick_valid;
      res_slot_r <= pick;
      res_gen_r <= next_gen[pick];
      if (pick_valid) begin
        ptr_r <= pick + 1'b1;
      end
    end
  end

  // acknowledgments, matched on id and generation
  assign ack_idx = i_ack_id[BLK_LINE_W-1:0];
  assign ack_line = i_ack_valid && (i_ack_id[TID_W-1:BLK_LINE_W] == '0);

  always_comb begin
    for (int l = 0; l < BLK_LINES; l++) begin
      ack_done[l] = ack_line && (ack_idx == BLK_LINE_W'(l)) && slot_busy_r[l]
                    && (slot_gen_r[l] == i_ack_gen);
      ack_late[l] = ack_line && (ack_idx == BLK_LINE_W'(l)) && slot_stale_r[l][i_ack_gen];
      slot_timeout[l] = i_tick && slot_busy_r[l] && !ack_done[l]
                        && (slot_age_r[l] == AGE_W'(BLK_TIMEOUT_TICKS - 1));
      busy_stale[l] = slot_stale_r[l][slot_gen_r[l]];
    end
  end

  assign ack_match = (ack_done != '0);
  assign ack_fail = ack_match && i_ack_err;
  assign ack_count = i_ack_valid && (i_ack_err || !ack_match);

  // A line write that sees no acknowledgment by its third tick fails, and its generation stays
  // stale until that acknowledgment arrives, however late.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_busy_r <= '0;
      slot_gen_r <= '0;
      slot_stale_r <= '0;
      slot_age_r <= '0;
    end else begin
      for (int l = 0; l < BLK_LINES; l++) begin
        if (ack_late[l]) begin
          slot_stale_r[l][i_ack_gen] <= 1'b0;
        end
        if (ack_done[l]) begin
          slot_busy_r[l] <= 1'b0;
        end else if (slot_timeout[l]) begin
          slot_busy_r[l] <= 1'b0;
          slot_stale_r[l][slot_gen_r[l]] <= 1'b1;
        end else if (tx_fire && tx_tail && res_slot_r == BLK_LINE_W'(l)) begin
          slot_busy_r[l] <= 1'b1;
          slot_gen_r[l] <= res_gen_r;
          slot_age_r[l] <= '0;
        end else if (i_tick && slot_busy_r[l]) begin
          slot_age_r[l] <= slot_age_r[l] + 1'b1;
        end
      end
    end
  end

  // A move that finds every slot out of use ends in its first cycle with an error, instead of
  // waiting for acknowledgments that may never come.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      all_dead_r <= 1'b0;
    end else begin
      all_dead_r <= (slot_dead == '1);
    end
  end

  assign tx_start = (tx_line_r == '0) && (tx_flit_r == '0);
  assign o_blocked = i_go && tx_start && all_dead_r;

  // mesh failures are counted one a cycle, several timeouts can end on one tick
  logic [PEND_W-1:0] mesh_pend_r;
  logic [PEND_W-1:0] mesh_new;
  logic [PEND_W-1:0] timeout_count;

  assign timeout_count = PEND_W'($countones(slot_timeout));
  assign mesh_new = timeout_count + PEND_W'(ack_count) + PEND_W'(tx_drop) + PEND_W'(o_blocked);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mesh_pend_r <= '0;
    end else begin
      mesh_pend_r <= mesh_pend_r + mesh_new - PEND_W'(mesh_pend_r != '0);
    end
  end

  assign o_err_mesh = (mesh_pend_r != '0);
  assign o_fail = ack_fail || (slot_timeout != '0) || tx_drop || o_blocked;
  assign o_done = ((tx_line_r == (BLK_LINE_W + 1)'(BLK_LINES)) && (slot_busy_r == '0)) || o_blocked;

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
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_go |-> (slot_busy_r == '0));
  a_none_busy_at_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tx_start |-> (slot_busy_r == '0));
  a_send_free_generation :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    res_valid_r |-> !slot_busy_r[res_slot_r] && !slot_stale_r[res_slot_r][res_gen_r]);
  a_busy_never_stale :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (slot_busy_r & busy_stale) == '0);
  a_none_reserved_when_dead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) all_dead_r |-> !res_valid_r);
  a_one_ack_match :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(ack_done | ack_late));

endmodule
