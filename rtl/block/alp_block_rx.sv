module alp_block_rx
  import alp_pkg::*, alp_cfg_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,

  input mem_size_t i_mem_size,

  // line writes from the mesh interface, one done per head in order; the VC is not needed
  input  logic  i_rx_valid,
  // verilator lint_off UNUSEDSIGNAL
  input  flit_t i_rx_flit,
  // verilator lint_on UNUSEDSIGNAL
  output logic  o_rx_ready,
  output logic  o_rx_done_valid,
  output logic  o_rx_done_err,

  // row writes toward the memory switch and their acknowledgments
  output logic                   o_req_valid,
  output mreq_t                  o_req,
  input  logic                   i_req_ready,
  input  logic                   i_ack_valid,
  // the row half of the id is not needed to count the acknowledgments of a line
  // verilator lint_off UNUSEDSIGNAL
  input  logic [MREQ_ID_W-2:0]   i_ack_id,
  // verilator lint_on UNUSEDSIGNAL

  output logic o_idle
);

  localparam int unsigned LINE_SLOTS = 4;
  localparam int unsigned LINE_SLOT_W = 2;
  localparam int unsigned FLIT_IDX_W = 3;

  // a row write is held here, so that the flit that completes it never waits on the switch
  logic wq_ready;
  logic wq_push;
  mreq_t wq_in;
  logic [1:0] wq_count;

  alp_fifo #(
    .WIDTH($bits(mreq_t)),
    .DEPTH(2)
  ) u_wq (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_valid(wq_push),
    .o_ready(wq_ready),
    .i_data (wq_in),
    .o_valid(o_req_valid),
    .i_ready(i_req_ready),
    .o_data (o_req),
    .o_count(wq_count)
  );

  // lines in flight, completed in the order of their heads
  logic [LINE_SLOTS-1:0] slot_valid_r;
  logic [LINE_SLOTS-1:0] slot_err_r;
  logic [LINE_SLOTS-1:0] slot_recv_r;
  logic [LINE_SLOTS-1:0][1:0] slot_pend_r;
  logic [LINE_SLOT_W-1:0] alloc_r;
  logic [LINE_SLOT_W-1:0] retire_r;

  // packet being received
  logic [FLIT_IDX_W-1:0] flit_r;
  line_t line_r;
  logic refused_r;
  logic [FLIT_W-1:0] low_data_r;
  logic [1:0] low_poison_r;

  logic head_phase;
  logic row_phase;
  logic fire;
  logic head_fire;
  logic last_fire;
  logic refuse;
  line_t head_line;
  // the mesh interface has checked the rest of the head
  // verilator lint_off UNUSEDSIGNAL
  pkt_line_t head;
  // verilator lint_on UNUSEDSIGNAL

  assign head = pkt_line_t'(i_rx_flit.data);
  assign head_line = head.line;
  assign refuse = ({1'b0, head_line, 6'd0} >= i_mem_size);
  assign head_phase = (flit_r == '0);
  assign row_phase = !head_phase && !flit_r[0];

  always_comb begin
    if (head_phase) begin
      o_rx_ready = !slot_valid_r[alloc_r];
    end else if (row_phase && !refused_r) begin
      o_rx_ready = wq_ready;
    end else begin
      o_rx_ready = 1'b1;
    end
  end

  assign fire = i_rx_valid && o_rx_ready;
  assign head_fire = fire && head_phase;
  assign last_fire = fire && (flit_r == FLIT_IDX_W'(LINE_DATA_FLITS));
  assign wq_push = fire && row_phase && !refused_r;

  // a poisoned word arrives as zero data and is written as poison
  logic [LINE_SLOT_W-1:0] cur_slot;
  logic [BEAT_WORDS-1:0][63:0] words;
  logic [BEAT_WORDS-1:0] poison;

  assign cur_slot = alloc_r - 1'b1;
  assign words = {i_rx_flit.data, low_data_r};
  assign poison = {i_rx_flit.poison, low_poison_r};
  assign wq_in.we = 1'b1;
  assign wq_in.row = {line_r, flit_r[2]};
  assign wq_in.id = {1'b1, cur_slot, flit_r[2]};

  for (genvar w = 0; w < BEAT_WORDS; w++) begin : g_enc
    alp_secded_enc u_enc (
      .i_data(words[w]),
      .i_poison(poison[w]),
      .o_cw(wq_in.wdata[w*CW_W+:CW_W])
    );
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flit_r <= '0;
      refused_r <= 1'b0;
      line_r <= '0;
    end else if (fire) begin
      flit_r <= last_fire ? '0 : flit_r + 1'b1;
      if (head_fire) begin
        refused_r <= refuse;
        line_r <= head_line;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (fire && !head_phase && flit_r[0]) begin
      low_data_r <= i_rx_flit.data;
      low_poison_r <= i_rx_flit.poison;
    end
  end

  logic [LINE_SLOT_W-1:0] ack_slot;
  logic retire;

  assign ack_slot = i_ack_id[LINE_SLOT_W:1];
  assign retire = slot_valid_r[retire_r] && slot_recv_r[retire_r] && (slot_pend_r[retire_r] == '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_valid_r <= '0;
      slot_err_r <= '0;
      slot_recv_r <= '0;
      slot_pend_r <= '0;
      alloc_r <= '0;
      retire_r <= '0;
    end else begin
      if (head_fire) begin
        slot_valid_r[alloc_r] <= 1'b1;
        slot_err_r[alloc_r] <= refuse;
        slot_recv_r[alloc_r] <= 1'b0;
        alloc_r <= alloc_r + 1'b1;
      end
      if (last_fire) begin
        slot_recv_r[cur_slot] <= 1'b1;
      end
      for (int s = 0; s < LINE_SLOTS; s++) begin
        slot_pend_r[s] <= slot_pend_r[s] + 2'(wq_push && cur_slot == LINE_SLOT_W'(s))
                          - 2'(i_ack_valid && ack_slot == LINE_SLOT_W'(s));
      end
      if (retire) begin
        slot_valid_r[retire_r] <= 1'b0;
        retire_r <= retire_r + 1'b1;
      end
    end
  end

  assign o_rx_done_valid = retire;
  assign o_rx_done_err = slot_err_r[retire_r];
  assign o_idle = (slot_valid_r == '0) && head_phase && (wq_count == '0);

  a_rx_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rx_valid && !o_rx_ready |=> i_rx_valid);
  a_head_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rx_valid |-> (i_rx_flit.head == head_phase));
  a_tail_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rx_valid |-> (i_rx_flit.tail == (flit_r == FLIT_IDX_W'(LINE_DATA_FLITS))));
  a_ack_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_ack_valid |-> slot_valid_r[ack_slot] && (slot_pend_r[ack_slot] != '0));
  a_pend_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (slot_pend_r[0] <= 2'd2) && (slot_pend_r[1] <= 2'd2) && (slot_pend_r[2] <= 2'd2)
    && (slot_pend_r[3] <= 2'd2));

endmodule
