module alp_cov_trace
  import alp_pkg::*;
#(
    parameter int unsigned READS_OPEN = 8
) (
    input logic                   i_clk,
    input logic                   i_rst_n,
    input logic                   i_axi_rst_n,
    input logic                   i_lite_ar_fire,
    input logic [LITE_ADDR_W-1:0] i_lite_araddr,
    input logic                   i_lite_r_fire,
    input logic [           31:0] i_lite_rdata,
    input logic                   i_lite_aw_fire,
    input logic [LITE_ADDR_W-1:0] i_lite_awaddr,
    input logic                   i_lite_w_fire,
    input logic [           31:0] i_lite_wdata
);
  localparam int unsigned READ_PTR_W = $clog2(READS_OPEN);
  // bits of a record's upper word
  localparam int unsigned HI_KIND_LSB = 24;
  localparam int unsigned HI_COUNT_LSB = 11;

  logic live;
  assign live = i_rst_n && i_axi_rst_n;

  // addresses of the open host reads, answered in order
  logic [LITE_ADDR_W-1:0] read_addr_r[READS_OPEN];
  logic [READ_PTR_W-1:0] read_head_r;
  logic [READ_PTR_W-1:0] read_tail_r;
  logic [LITE_ADDR_W-1:0] answered_addr;
  always_ff @(posedge i_clk) begin
    if (!live) begin
      read_head_r <= '0;
      read_tail_r <= '0;
    end else begin
      if (i_lite_ar_fire) begin
        read_addr_r[read_tail_r] <= i_lite_araddr;
        read_tail_r <= read_tail_r + 1'b1;
      end
      if (i_lite_r_fire) read_head_r <= read_head_r + 1'b1;
    end
  end
  assign answered_addr = read_addr_r[read_head_r];

  logic reg_answer;
  logic record_hi;
  logic status_read;
  logic lost_read;
  logic irq_read;
  logic [2:0] kind;
  logic [TRACE_COUNT_W-1:0] count;
  assign reg_answer = i_lite_r_fire && !answered_addr[LITE_WINDOW_BIT];
  assign record_hi = reg_answer && answered_addr[11:0] == REG_TRACE_DATA_HI;
  assign status_read = reg_answer && answered_addr[11:0] == REG_TRACE_STATUS;
  assign lost_read = reg_answer && answered_addr[11:0] == REG_TRACE_LOST;
  assign irq_read = reg_answer && answered_addr[11:0] == REG_IRQ_STATUS;
  assign kind = i_lite_rdata[HI_KIND_LSB+:3];
  assign count = i_lite_rdata[HI_COUNT_LSB+:TRACE_COUNT_W];

  // host writes of the trace control and mask, with the enable that they find
  logic aw_held_r;
  logic w_held_r;
  logic [LITE_ADDR_W-1:0] aw_addr_r;
  logic [31:0] w_data_r;
  logic write_done;
  logic [LITE_ADDR_W-1:0] write_addr;
  logic [31:0] write_data;
  logic enabled_r;
  logic ctrl_write;
  logic mask_write;
  assign write_done = (aw_held_r || i_lite_aw_fire) && (w_held_r || i_lite_w_fire);
  assign write_addr = aw_held_r ? aw_addr_r : i_lite_awaddr;
  assign write_data = w_held_r ? w_data_r : i_lite_wdata;
  assign ctrl_write = write_done && !write_addr[LITE_WINDOW_BIT] && write_addr[11:0] == REG_TRACE_CTRL;
  assign mask_write = write_done && !write_addr[LITE_WINDOW_BIT] && write_addr[11:0] == REG_TRACE_MASK;
  always_ff @(posedge i_clk) begin
    if (!live) begin
      aw_held_r <= 1'b0;
      w_held_r <= 1'b0;
      aw_addr_r <= '0;
      w_data_r <= '0;
      enabled_r <= 1'b0;
    end else if (write_done) begin
      aw_held_r <= 1'b0;
      w_held_r <= 1'b0;
      if (ctrl_write) enabled_r <= write_data[0];
    end else begin
      if (i_lite_aw_fire) begin
        aw_held_r <= 1'b1;
        aw_addr_r <= i_lite_awaddr;
      end
      if (i_lite_w_fire) begin
        w_held_r <= 1'b1;
        w_data_r <= i_lite_wdata;
      end
    end
  end

  // record kinds read from the buffer
  c_trace_branch :
  cover property (@(posedge i_clk) disable iff (!live) record_hi && kind == TRC_BRANCH);
  c_trace_trap :
  cover property (@(posedge i_clk) disable iff (!live) record_hi && kind == TRC_TRAP);
  c_trace_handler :
  cover property (@(posedge i_clk) disable iff (!live) record_hi && kind == TRC_HANDLER);
  c_trace_handler_irq :
  cover property (@(posedge i_clk) disable iff (!live) record_hi && kind == TRC_HANDLER && count[12]);
  c_trace_mret :
  cover property (@(posedge i_clk) disable iff (!live) record_hi && kind == TRC_MRET);
  c_trace_sync_enable :
  cover property (@(posedge i_clk) disable iff (!live) record_hi && kind == TRC_SYNC && count == 0);
  c_trace_sync_start :
  cover property (@(posedge i_clk) disable iff (!live) record_hi && kind == TRC_SYNC && count == 1);
  c_trace_sync_lost :
  cover property (@(posedge i_clk) disable iff (!live) record_hi && kind == TRC_SYNC && count == 2);
  c_trace_seq :
  cover property (@(posedge i_clk) disable iff (!live) record_hi && kind == TRC_SEQ);
  c_trace_close :
  cover property (@(posedge i_clk) disable iff (!live) record_hi && kind == TRC_CLOSE);
  c_trace_time :
  cover property (@(posedge i_clk) disable iff (!live) record_hi && kind == TRC_TIME);

  // modes enabled, and changes while tracing
  c_trace_drop_wrap :
  cover property (@(posedge i_clk) disable iff (!live) ctrl_write && write_data[2:0] == 3'b001);
  c_trace_stall_wrap :
  cover property (@(posedge i_clk) disable iff (!live) ctrl_write && write_data[2:0] == 3'b011);
  c_trace_drop_stop :
  cover property (@(posedge i_clk) disable iff (!live) ctrl_write && write_data[2:0] == 3'b101);
  c_trace_stall_stop :
  cover property (@(posedge i_clk) disable iff (!live) ctrl_write && write_data[2:0] == 3'b111);
  c_trace_mode_change :
  cover property (@(posedge i_clk) disable iff (!live) ctrl_write && enabled_r && write_data[0]);
  c_trace_mask_change :
  cover property (@(posedge i_clk) disable iff (!live) mask_write && enabled_r);

  // flags, losses and interrupt bits as the host reads them
  c_trace_active :
  cover property (@(posedge i_clk) disable iff (!live) status_read && i_lite_rdata[0]);
  c_trace_full :
  cover property (@(posedge i_clk) disable iff (!live) status_read && i_lite_rdata[1]);
  c_trace_stopped :
  cover property (@(posedge i_clk) disable iff (!live) status_read && i_lite_rdata[2]);
  c_trace_wrapped :
  cover property (@(posedge i_clk) disable iff (!live) status_read && i_lite_rdata[3]);
  c_trace_lost :
  cover property (@(posedge i_clk) disable iff (!live) lost_read && i_lite_rdata != '0);
  c_trace_irq_full :
  cover property (@(posedge i_clk) disable iff (!live) irq_read && i_lite_rdata[4]);
  c_trace_irq_stopped :
  cover property (@(posedge i_clk) disable iff (!live) irq_read && i_lite_rdata[5]);
endmodule
