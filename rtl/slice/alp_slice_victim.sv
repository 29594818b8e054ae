module alp_slice_victim
  import alp_pkg::*;
#(
  parameter int unsigned VB_ENTRIES = 4,
  parameter int unsigned MSHRS = 8,
  localparam int unsigned VB_W = $clog2(VB_ENTRIES),
  localparam int unsigned MSHR_W = $clog2(MSHRS)
) (
  input logic i_clk,
  input logic i_rst_n,

  // reservation by an evict operation before it is issued
  input  logic            i_reserve,
  output logic            o_free_valid,
  output logic [VB_W-1:0] o_free_idx,

  // capture of the two rows in the evict operations' S2
  input logic             i_cap,
  input logic             i_cap_half,
  input logic  [VB_W-1:0] i_cap_idx,
  input line_t            i_cap_line,
  input beat_t            i_cap_data,
  input logic             i_cap_abort,

  output logic  [VB_ENTRIES-1:0] o_busy,
  output logic  [VB_ENTRIES-1:0] o_held,
  output logic  [VB_ENTRIES-1:0] o_unsent,
  output line_t [VB_ENTRIES-1:0] o_line,
  output logic  [VB_ENTRIES-1:0] o_freed,

  // line reads of the MSHRs
  input  logic              i_rd_valid,
  input  row_t              i_rd_row,
  input  logic [MSHR_W-1:0] i_rd_idx,
  output logic              o_rd_ready,

  output logic                  o_mreq_valid,
  output mreq_t                 o_mreq,
  input  logic                  i_mreq_ready,
  input  logic                  i_ack,
  input  logic  [MREQ_ID_W-1:0] i_ack_id
);

  typedef enum logic [1:0] {
    VB_FREE,
    VB_RESERVED,
    VB_HALF,
    VB_FULL
  } vb_state_e;

  vb_state_e [VB_ENTRIES-1:0] state_r;
  line_t [VB_ENTRIES-1:0] line_r;
  beat_t [VB_ENTRIES-1:0][1:0] data_r;
  logic [VB_ENTRIES-1:0][1:0] sent_r;
  logic [VB_ENTRIES-1:0][1:0] acked_r;

  logic out_valid_r;
  mreq_t out_r;
  logic load;
  logic [VB_ENTRIES-1:0] want_wr;
  logic wr_valid;
  logic [VB_W-1:0] wr_idx;
  logic wr_last;
  logic order_push;
  logic order_ready;
  logic [$clog2(VB_ENTRIES + 1)-1:0] order_count;
  logic ack_valid;
  logic [VB_W-1:0] ack_idx;

  always_comb begin
    o_free_valid = 1'b0;
    o_free_idx   = '0;
    for (int v = VB_ENTRIES - 1; v >= 0; v--) begin
      o_busy[v]   = (state_r[v] != VB_FREE);
      o_held[v]   = (state_r[v] == VB_HALF) || (state_r[v] == VB_FULL);
      o_unsent[v] = o_held[v] && (sent_r[v] != 2'd2);
      want_wr[v]  = (state_r[v] == VB_FULL) && (sent_r[v] != 2'd2);
      if (state_r[v] == VB_FREE) begin
        o_free_valid = 1'b1;
        o_free_idx   = VB_W'(v);
      end
    end
  end

  // entries leave in capture order, so two write-backs of one line reach the bank oldest first
  assign order_push = i_cap && i_cap_half && !i_cap_abort;
  assign wr_last = load && wr_valid && sent_r[wr_idx][0];

  alp_fifo #(
    .WIDTH(VB_W),
    .DEPTH(VB_ENTRIES)
  ) u_order (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_valid(order_push),
    .o_ready(order_ready),
    .i_data (i_cap_idx),
    .o_valid(wr_valid),
    .i_ready(wr_last),
    .o_data (wr_idx),
    .o_count(order_count)
  );

  assign o_line = line_r;

  // one output register; write-backs go ahead of reads
  assign load = !out_valid_r || i_mreq_ready;
  assign o_rd_ready = load && !wr_valid;
  assign o_mreq_valid = out_valid_r;
  assign o_mreq = out_r;

  assign ack_valid = i_ack;
  assign ack_idx = i_ack_id[VB_W-1:0];

  always_comb begin
    o_freed = '0;
    if (ack_valid && (acked_r[ack_idx] == 2'd1)) begin
      o_freed[ack_idx] = 1'b1;
    end
    if (i_cap_abort) begin
      o_freed[i_cap_idx] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= 1'b0;
      for (int v = 0; v < VB_ENTRIES; v++) begin
        state_r[v] <= VB_FREE;
        sent_r[v]  <= '0;
        acked_r[v] <= '0;
      end
    end else begin
      if (load) begin
        out_valid_r <= wr_valid || i_rd_valid;
        if (wr_valid) begin
          out_r.we <= 1'b1;
          out_r.row <= {line_r[wr_idx], sent_r[wr_idx][0]};
          out_r.id <= {1'b1, (MREQ_ID_W - 1)'(wr_idx)};
          out_r.wdata <= data_r[wr_idx][sent_r[wr_idx][0]];
          sent_r[wr_idx] <= sent_r[wr_idx] + 1'b1;
        end else begin
          out_r.we <= 1'b0;
          out_r.row <= i_rd_row;
          out_r.id <= MREQ_ID_W'(i_rd_idx);
          out_r.wdata <= '0;
        end
      end

      if (i_reserve) begin
        state_r[o_free_idx] <= VB_RESERVED;
        sent_r[o_free_idx]  <= '0;
        acked_r[o_free_idx] <= '0;
      end

      if (i_cap_abort) begin
        state_r[i_cap_idx] <= VB_FREE;
      end else if (i_cap) begin
        data_r[i_cap_idx][i_cap_half] <= i_cap_data;
        if (!i_cap_half) begin
          state_r[i_cap_idx] <= VB_HALF;
          line_r[i_cap_idx]  <= i_cap_line;
        end else begin
          state_r[i_cap_idx] <= VB_FULL;
        end
      end

      if (ack_valid) begin
        acked_r[ack_idx] <= acked_r[ack_idx] + 1'b1;
        if (acked_r[ack_idx] == 2'd1) begin
          state_r[ack_idx] <= VB_FREE;
        end
      end
    end
  end

  a_reserve_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_reserve |-> o_free_valid);
  a_ack_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ack_valid |-> i_ack_id[MREQ_ID_W-1] && (state_r[ack_idx] == VB_FULL) &&
                  (acked_r[ack_idx] < sent_r[ack_idx]));
  a_cap_reserved :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_cap && !i_cap_half |-> state_r[i_cap_idx] == VB_RESERVED);
  a_cap_second :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_cap && i_cap_half |-> state_r[i_cap_idx] == VB_HALF);
  a_order_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) order_push |-> order_ready);
  a_order_head_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wr_valid |-> want_wr[wr_idx]);
  a_order_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(order_count) == 32'($countones(
      want_wr
  )));
  a_mreq_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_mreq_valid && !i_mreq_ready |=> o_mreq_valid && $stable(
      o_mreq
  ));

endmodule
