module alp_mesh_if_line
  import alp_pkg::*;
#(
  parameter int unsigned ACK_DEPTH = 4
) (
  input logic i_clk,
  input logic i_rst_n,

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
  localparam int unsigned ACK_COUNT_W = $clog2(ACK_DEPTH + 1);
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
  logic fill_buf_r;
  logic [INDEX_W-1:0] fill_r;
  logic read_buf_r;
  logic [INDEX_W-1:0] read_r;

  logic hand;
  logic hand_head;
  logic hand_last;
  // only the return fields of the head are acknowledged
  // verilator lint_off UNUSEDSIGNAL
  pkt_head_t line_head;
  // verilator lint_on UNUSEDSIGNAL
  ret_t line_ret;

  logic info_room;
  logic info_valid;
  ret_t info;
  logic [ACK_COUNT_W-1:0] info_count;
  logic done_valid;
  logic done_err;
  logic [ACK_COUNT_W-1:0] done_count;
  pkt_rsp_t ack;

  assign o_free = (fill_r == '0) && !full_r[fill_buf_r];

  // packet store
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      full_r <= '0;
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

      if (hand) begin
        if (hand_last) begin
          read_r <= '0;
          full_r[read_buf_r] <= 1'b0;
          read_buf_r <= !read_buf_r;
        end else begin
          read_r <= read_r + 1'b1;
        end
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

  assign hand_head = (read_r == '0);
  assign hand_last = (read_r == INDEX_W'(LINE_FLITS - 1));
  assign o_be_rx_valid = full_r[read_buf_r] && (!hand_head || info_room);
  assign o_be_rx_flit = flit_r[read_buf_r][read_r];
  assign hand = o_be_rx_valid && i_be_rx_ready;

  // return fields of every handed head, and the engine's results in the same order
  alp_fifo #(
    .WIDTH($bits(ret_t)),
    .DEPTH(ACK_DEPTH)
  ) u_info (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_valid(hand && hand_head),
    .o_ready(info_room),
    .i_data(line_ret),
    .o_valid(info_valid),
    .i_ready(i_ack_take),
    .o_data(info),
    .o_count(info_count)
  );

  // a result always finds room, because it follows a head that holds an info entry
  // verilator lint_off PINCONNECTEMPTY
  alp_fifo #(
    .WIDTH(1),
    .DEPTH(ACK_DEPTH)
  ) u_done (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_valid(i_be_rx_done_valid),
    .o_ready(),
    .i_data(i_be_rx_done_err),
    .o_valid(done_valid),
    .i_ready(i_ack_take),
    .o_data(done_err),
    .o_count(done_count)
  );
  // verilator lint_on PINCONNECTEMPTY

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
    ack.err = done_err;
    ack.head.ret_par = pkt_ret_parity(ack.head);
    ack.head.hdr_par = pkt_hdr_parity(ack);
  end

  assign o_ack_valid = info_valid && done_valid;
  assign o_ack_flit = '{head: 1'b1, tail: 1'b1, vc: VC_RSP0, poison: '0, data: ack};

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
    o_be_rx_valid && !i_be_rx_ready |=> o_be_rx_valid && $stable(
      o_be_rx_flit
  ));
  a_done_after_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_be_rx_done_valid |-> done_count < info_count);
  a_ack_take :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_ack_take |-> o_ack_valid);

endmodule
