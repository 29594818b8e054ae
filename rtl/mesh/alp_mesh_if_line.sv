module alp_mesh_if_line
  import alp_pkg::*;
#(
  parameter int unsigned ACK_DEPTH = 4
) (
  input logic i_clk,
  input logic i_rst_n,
  input logic i_cluster_rst_n,

  // writes from the request-network checks
  input  logic  i_store,
  input  flit_t i_flit,
  input  logic  i_commit,
  input  logic  i_abort,
  output logic  o_free,

  // block engine
  output logic  o_be_rx_valid,
  output flit_t o_be_rx_flit,
  input  logic  i_be_rx_ready,
  input  logic  i_be_rx_done_valid,
  input  logic  i_be_rx_done_err,

  // acknowledgment packets toward injection
  output logic  o_ack_valid,
  output flit_t o_ack_flit,
  input  logic  i_ack_take
);

  localparam int unsigned LINE_FLITS = LINE_DATA_FLITS + 1;
  localparam int unsigned INDEX_W = $clog2(LINE_FLITS);
  localparam int unsigned ACK_IDX_W = $clog2(ACK_DEPTH);
  localparam int unsigned ACK_PTR_W = ACK_IDX_W + 1;
  localparam int unsigned BUFFERS = 2;

  typedef struct packed {
    logic [CLUSTER_W-1:0] src;
    logic [TID_W-1:0] id;
    logic [SLOT_W-1:0] slot;
    logic [GEN_W-1:0] gen;
    logic [EPOCH_W-1:0] epoch;
    logic [RUN_W-1:0] run;
  } ret_t;

  // two packet buffers, filled and handed over in turn
  flit_t [BUFFERS-1:0][LINE_FLITS-1:0] flit_r;
  logic [BUFFERS-1:0] full_r;
  logic [BUFFERS-1:0] fail_r;
  logic fill_buf_r;
  logic [INDEX_W-1:0] fill_r;
  logic read_buf_r;
  logic [INDEX_W-1:0] read_r;

  // Return fields of every line write handed to the engine or failed, in order. Entries from
  // the read pointer to the done pointer have their result, the rest wait for the engine.
  ret_t [ACK_DEPTH-1:0] ret_r;
  logic [ACK_DEPTH-1:0] err_r;
  logic [ACK_PTR_W-1:0] wr_ptr_r;
  logic [ACK_PTR_W-1:0] done_ptr_r;
  logic [ACK_PTR_W-1:0] rd_ptr_r;

  logic in_reset;
  logic failed;
  logic hand;
  logic flush;
  logic push;
  logic hand_head;
  logic hand_last;
  logic ring_room;
  logic [ACK_PTR_W-1:0] waiting;
  logic [ACK_PTR_W-1:0] wr_ptr_nxt;
  // only the return fields of the head are acknowledged
  // verilator lint_off UNUSEDSIGNAL
  pkt_head_t line_head;
  // verilator lint_on UNUSEDSIGNAL
  ret_t line_ret;
  ret_t info;
  pkt_rsp_t ack;

  assign in_reset = !i_cluster_rst_n;
  assign o_free = (fill_r == '0) && !full_r[fill_buf_r];

  // packet store
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      full_r <= '0;
      fail_r <= '0;
      fill_buf_r <= 1'b0;
      fill_r <= '0;
      read_buf_r <= 1'b0;
      read_r <= '0;
    end else begin
      if (i_abort || i_commit) begin
        fill_r <= '0;
      end else if (i_store) begin
        fill_r <= fill_r + 1'b1;
      end
      if (i_commit) begin
        full_r[fill_buf_r] <= 1'b1;
        fill_buf_r <= !fill_buf_r;
      end

      // the lines held when the cluster resets never reach the engine
      if (in_reset) begin
        fail_r <= full_r;
      end

      if (hand && !hand_last) begin
        read_r <= read_r + 1'b1;
      end else if (hand || flush) begin
        read_r <= '0;
        full_r[read_buf_r] <= 1'b0;
        fail_r[read_buf_r] <= 1'b0;
        read_buf_r <= !read_buf_r;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_store) begin
      flit_r[fill_buf_r][fill_r] <= i_flit;
    end
  end

  // handover, the head only once its acknowledgment has a place
  assign line_head = flit_r[read_buf_r][0].data[FLIT_W-1-:PKT_HEAD_W];
  assign line_ret = '{
      src: line_head.src,
      id: line_head.id,
      slot: line_head.slot,
      gen: line_head.gen,
      epoch: line_head.epoch,
      run: line_head.run
  };

  assign ring_room = ((wr_ptr_r - rd_ptr_r) != ACK_PTR_W'(ACK_DEPTH));
  assign hand_head = (read_r == '0);
  assign hand_last = (read_r == INDEX_W'(LINE_FLITS - 1));
  assign failed = fail_r[read_buf_r] || in_reset;
  assign o_be_rx_valid = full_r[read_buf_r] && !failed && (!hand_head || ring_room);
  assign o_be_rx_flit = flit_r[read_buf_r][read_r];
  assign hand = o_be_rx_valid && i_be_rx_ready;

  // A failed line is dropped whole in one cycle. Its acknowledgment is an error, entered with
  // its result unless the engine already had its head, whose entry the reset fails.
  assign flush = full_r[read_buf_r] && failed && (!hand_head || ring_room);
  assign push = (hand || flush) && hand_head;
  assign wr_ptr_nxt = wr_ptr_r + ACK_PTR_W'(push);
  assign waiting = wr_ptr_r - done_ptr_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r <= '0;
      done_ptr_r <= '0;
      rd_ptr_r <= '0;
    end else begin
      wr_ptr_r <= wr_ptr_nxt;
      if (i_ack_take) begin
        rd_ptr_r <= rd_ptr_r + 1'b1;
      end
      if (in_reset || flush) begin
        done_ptr_r <= wr_ptr_nxt;
      end else if (i_be_rx_done_valid) begin
        done_ptr_r <= done_ptr_r + 1'b1;
      end
    end
  end

  // the lines that the engine had not finished when the cluster reset began fail
  always_ff @(posedge i_clk) begin
    if (push) begin
      ret_r[wr_ptr_r[ACK_IDX_W-1:0]] <= line_ret;
      err_r[wr_ptr_r[ACK_IDX_W-1:0]] <= flush;
    end
    if (in_reset) begin
      for (int e = 0; e < ACK_DEPTH; e++) begin
        logic [ACK_IDX_W-1:0] ahead;
        ahead = ACK_IDX_W'(e) - done_ptr_r[ACK_IDX_W-1:0];
        if ({1'b0, ahead} < waiting) begin
          err_r[e] <= 1'b1;
        end
      end
    end else if (i_be_rx_done_valid) begin
      err_r[done_ptr_r[ACK_IDX_W-1:0]] <= i_be_rx_done_err;
    end
  end

  assign info = ret_r[rd_ptr_r[ACK_IDX_W-1:0]];

  // acknowledgment packet
  always_comb begin
    ack = '0;
    ack.head.kind = PKT_LINE_ACK;
    ack.head.dst = info.src;
    ack.head.src = info.src;
    ack.head.id = info.id;
    ack.head.slot = info.slot;
    ack.head.gen = info.gen;
    ack.head.epoch = info.epoch;
    ack.head.run = info.run;
    ack.ack = 1'b1;
    ack.err = err_r[rd_ptr_r[ACK_IDX_W-1:0]];
    ack.head.ret_par = pkt_ret_parity(ack.head);
    ack.head.hdr_par = pkt_hdr_parity(ack);
  end

  assign o_ack_valid = (rd_ptr_r != done_ptr_r);
  assign o_ack_flit = '{head: 1'b1, tail: 1'b1, vc: VC_RSP0, poison: '0, data: ack};

  if (ACK_DEPTH != (1 << ACK_IDX_W)) begin : g_size
    $error("the acknowledgment ring needs a power of two entries");
  end

  a_store_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_store |-> !full_r[fill_buf_r] && (fill_r < INDEX_W'(LINE_FLITS)));
  a_commit_whole :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_commit |-> i_store && (fill_r == INDEX_W'(LINE_FLITS - 1)));
  a_commit_or_abort :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_commit && i_abort));
  a_start_when_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_store && (fill_r == '0) |-> o_free && i_flit.head);
  a_rx_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_be_rx_valid && !i_be_rx_ready |=> in_reset || o_be_rx_valid && $stable(
      o_be_rx_flit
  ));
  a_done_after_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_be_rx_done_valid && !in_reset |-> waiting != '0);
  a_ack_take :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_ack_take |-> o_ack_valid);
  a_ring_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (done_ptr_r - rd_ptr_r) <= (wr_ptr_r - rd_ptr_r) &&
      (wr_ptr_r - rd_ptr_r) <= ACK_PTR_W'(ACK_DEPTH));
  a_flush_after_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) flush && !in_reset |-> waiting == '0);
  a_nothing_kept_in_reset :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    in_reset |-> !i_commit && !o_be_rx_valid);

endmodule
