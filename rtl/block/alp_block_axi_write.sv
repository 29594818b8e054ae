module alp_block_axi_write
  import alp_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,
  input logic i_clear,

  // active bank-to-AXI4 command
  input logic                                 i_go,
  input logic                                 i_stop,
  input logic                                 i_timeout,
  input logic                                 i_timed_out,
  input logic [AXI_ADDR_W-BLK_BYTES_LOG2-1:0] i_base,

  // row buffer
  input  logic       [BLK_BUF_ROWS-1:0]                 i_full,
  input  blk_words_t [BLK_BUF_ROWS-1:0]                 i_data,
  input  logic       [BLK_BUF_ROWS-1:0][BEAT_WORDS-1:0] i_bad,
  output logic       [BLK_BUF_ROWS-1:0]                 o_release,

  // AXI4 write channels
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

  // a response owed to a timed-out burst, dropped
  input logic i_b_drop,

  // progress, bursts and completion
  output logic                   o_aw_fire,
  output logic                   o_w_fire,
  output logic [BLK_BURST_W:0]   o_aw_next,
  output logic [ BLK_BURSTS-1:0] o_b_seen,
  output logic                   o_b_err,
  output logic                   o_done,
  output logic                   o_idle
);

  localparam logic [7:0] BURST_LEN = 8'(BLK_BURST_BEATS - 1);
  localparam logic [2:0] BEAT_SIZE = 3'd4;
  localparam logic [1:0] BURST_INCR = 2'b01;
  localparam int unsigned WORD_BYTES = 8;
  localparam int unsigned ZERO_W = $clog2(BLK_BURSTS * BLK_AXI_OWED_MAX * BLK_BURST_BEATS + 1);

  logic [BLK_ROW_W:0] w_row_r;
  logic w_half_r;
  logic [BLK_BUF_W-1:0] w_slot;
  logic w_live;
  logic w_load;
  logic w_live_load;
  logic w_fire;
  logic [ZERO_W-1:0] zero_beats_r;
  logic [ZERO_W-1:0] zero_add;
  logic zero_pending;
  logic [BLK_BURST_W:0] aw_next_r;
  logic [BLK_BURST_W:0] b_count_r;
  logic [BLK_BURSTS-1:0] b_seen_r;
  logic aw_load;
  logic aw_fire;
  logic b_live;

  assign w_slot = w_row_r[BLK_BUF_W-1:0];
  assign zero_pending = (zero_beats_r != '0);
  assign w_live = i_go && !i_stop && (w_row_r < (BLK_ROW_W + 1)'(BLK_ROWS)) && i_full[w_slot];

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
      w_last_r <= (zero_beats_r[BLK_BEAT_IDX_W-1:0] == BLK_BEAT_IDX_W'(1));
      if (!zero_pending) begin
        w_last_r <= w_half_r && (w_row_r[BLK_BEAT_IDX_W-2:0] == '1);
        for (int h = 0; h < 2; h++) begin
          pick = {w_half_r, 1'(h)};
          w_data_r[h*64+:64] <= i_data[w_slot][pick];
          w_strb_r[h*WORD_BYTES+:WORD_BYTES] <= i_bad[w_slot][pick] ? '0 : '1;
        end
      end
    end else if (i_timeout) begin
      // The beat waiting here at a timeout belongs to the rest of the burst, so it loses its
      // strobes. Only a beat already offered by the isolation stage reaches memory late.
      w_strb_r <= '0;
    end
  end

  assign o_wvalid = w_valid_r;
  assign o_wdata  = w_data_r;
  assign o_wstrb  = w_strb_r;
  assign o_wlast  = w_last_r;

  always_comb begin
    o_release = '0;
    if (w_live_load && w_half_r) begin
      o_release[w_slot] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      w_row_r  <= '0;
      w_half_r <= 1'b0;
    end else if (w_live_load) begin
      w_half_r <= !w_half_r;
      if (w_half_r) begin
        w_row_r <= w_row_r + 1'b1;
      end
    end
  end

  // every beat of a burst whose address was loaded is still owed to the W channel
  assign zero_add = (i_timeout && i_go) ?
      ZERO_W'({aw_next_r, 4'd0}) - ZERO_W'({w_row_r, w_half_r}) : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      zero_beats_r <= '0;
    end else begin
      zero_beats_r <= zero_beats_r + zero_add - ZERO_W'(w_load && zero_pending);
    end
  end

  // Addresses are offered from their own registers, which outlive the command, so an address
  // that a timed-out command offered stays valid until it is taken.
  logic aw_valid_r;
  logic [BLK_BURST_W-1:0] aw_pos_r;
  logic [AXI_ADDR_W-BLK_BYTES_LOG2-1:0] aw_base_r;

  assign aw_fire = aw_valid_r && i_awready;
  assign aw_load = i_go && !i_stop && (aw_next_r < (BLK_BURST_W + 1)'(BLK_BURSTS))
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
      aw_pos_r  <= aw_next_r[BLK_BURST_W-1:0];
      aw_base_r <= i_base;
    end
  end

  assign o_awvalid = aw_valid_r;
  assign o_awid = AXI_ID_W'(aw_pos_r);
  assign o_awaddr = {aw_base_r, aw_pos_r, 8'd0};
  assign o_awlen = BURST_LEN;
  assign o_awsize = BEAT_SIZE;
  assign o_awburst = BURST_INCR;

  // write responses
  assign o_bready = 1'b1;
  assign b_live = i_bvalid && !i_b_drop;
  assign o_b_err = b_live && i_bresp[1];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      aw_next_r <= '0;
      b_count_r <= '0;
      b_seen_r  <= '0;
    end else begin
      if (aw_load) begin
        aw_next_r <= aw_next_r + 1'b1;
      end
      if (b_live) begin
        b_count_r <= b_count_r + 1'b1;
        b_seen_r[i_bid[BLK_BURST_W-1:0]] <= 1'b1;
      end
    end
  end

  assign o_aw_fire = aw_fire;
  assign o_w_fire = w_fire;
  assign o_aw_next = aw_next_r;
  assign o_b_seen = b_seen_r;
  assign o_done = (b_count_r == (BLK_BURST_W + 1)'(BLK_BURSTS));
  assign o_idle = !aw_valid_r && !w_valid_r && !zero_pending;

  // OKAY and EXOKAY are treated alike, and the upper ID bits are checked only by assertions
  // verilator lint_off UNUSEDSIGNAL
  logic unused;
  assign unused = ^{i_bid[AXI_ID_W-1:BLK_BURST_W], i_bresp[0]};
  // verilator lint_on UNUSEDSIGNAL

  a_b_after_aw :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) b_live |-> (b_count_r < aw_next_r));
  a_b_known_id :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_bvalid |-> (i_bid[AXI_ID_W-1:BLK_BURST_W] == '0)
    && (i_b_drop || (i_go && !i_timed_out && (i_bid < AXI_ID_W'(aw_next_r))
                     && !b_seen_r[i_bid[BLK_BURST_W-1:0]])));
  a_aw_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    aw_next_r <= (BLK_BURST_W + 1)'(BLK_BURSTS));
  a_zero_beats_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_timeout && i_go |-> ({w_row_r, w_half_r} <= {aw_next_r, 4'd0})
    && (32'(zero_beats_r) + 32'(zero_add) <= BLK_BURSTS * BLK_AXI_OWED_MAX * BLK_BURST_BEATS));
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

endmodule
