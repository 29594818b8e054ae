module alp_block_axi_read
  import alp_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,
  input logic i_clear,

  // active AXI4-to-bank command
  input logic                                 i_go,
  input logic                                 i_stop,
  input logic                                 i_timed_out,
  input logic [AXI_ADDR_W-BLK_BYTES_LOG2-1:0] i_base,
  input logic [              BLK_LOCAL_W-1:0] i_local_block,

  // AXI4 read channels
  output logic                  o_arvalid,
  input  logic                  i_arready,
  output logic [  AXI_ID_W-1:0] o_arid,
  output logic [AXI_ADDR_W-1:0] o_araddr,
  output logic [           7:0] o_arlen,
  output logic [           2:0] o_arsize,
  output logic [           1:0] o_arburst,
  input  logic                  i_rvalid,
  output logic                  o_rready,
  input  logic [  AXI_ID_W-1:0] i_rid,
  input  logic [AXI_DATA_W-1:0] i_rdata,
  input  logic [           1:0] i_rresp,
  input  logic                  i_rlast,

  // head of the beat queue, and whether it belongs to a timed-out burst
  output logic                   o_head_valid,
  output logic [BLK_BURST_W-1:0] o_head_burst,
  output logic                   o_head_last,
  input  logic                   i_head_drop,

  // row writes toward the memory switch
  input  logic  i_write_room,
  input  logic  i_write_grant,
  output logic  o_write_offer,
  output logic  o_write_issue,
  output row_t  o_write_row,
  output beat_t o_write_data,

  // progress, bursts and completion
  output logic                  o_ar_fire,
  output logic                  o_r_fire,
  output logic [BLK_BURST_W:0]  o_ar_next,
  output logic [BLK_BURSTS-1:0] o_r_done,
  output logic                  o_burst_end,
  output logic                  o_burst_err,
  output logic                  o_burst_failed,
  output logic                  o_done,
  output logic                  o_idle
);

  localparam logic [7:0] BURST_LEN = 8'(BLK_BURST_BEATS - 1);
  localparam logic [2:0] BEAT_SIZE = 3'd4;
  localparam logic [1:0] BURST_INCR = 2'b01;

  logic [BLK_BURST_W:0] ar_next_r;
  logic ar_load;
  logic ar_fire;
  logic ar_valid_r;
  logic [BLK_BURST_W-1:0] ar_pos_r;
  logic [AXI_ADDR_W-BLK_BYTES_LOG2-1:0] ar_base_r;

  assign ar_fire = ar_valid_r && i_arready;
  assign ar_load = i_go && !i_stop && (ar_next_r < (BLK_BURST_W + 1)'(BLK_BURSTS))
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
      ar_pos_r  <= ar_next_r[BLK_BURST_W-1:0];
      ar_base_r <= i_base;
    end
  end

  assign o_arvalid = ar_valid_r;
  assign o_arid = AXI_ID_W'(ar_pos_r);
  assign o_araddr = {ar_base_r, ar_pos_r, 8'd0};
  assign o_arlen = BURST_LEN;
  assign o_arsize = BEAT_SIZE;
  assign o_arburst = BURST_INCR;

  typedef struct packed {
    logic [BLK_BURST_W-1:0] burst;
    logic [AXI_DATA_W-1:0] data;
    logic bad;
    logic last;
  } rbeat_t;

  rbeat_t r_in;
  rbeat_t r_head;
  logic r_valid;
  logic r_pop;
  logic [1:0] r_count;

  assign r_in.burst = i_rid[BLK_BURST_W-1:0];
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

  assign o_head_valid = r_valid;
  assign o_head_burst = r_head.burst;
  assign o_head_last  = r_head.last;

  logic [BLK_BURSTS-1:0][BLK_BEAT_IDX_W-1:0] r_beat_r;
  logic [BLK_BURSTS-1:0][AXI_DATA_W-1:0] r_low_r;
  logic [BLK_BURSTS-1:0] r_low_bad_r;
  logic [BLK_BURSTS-1:0] r_burst_err_r;
  logic [BLK_BURST_W:0] r_bursts_r;
  logic [BLK_BURSTS-1:0] r_done_r;
  logic r_live;
  logic r_live_pop;
  logic [BLK_BEAT_IDX_W-1:0] r_beat;
  logic r_odd;
  logic r_burst_end;
  logic [BEAT_WORDS-1:0] wr_poison;

  assign r_beat = r_beat_r[r_head.burst];
  assign r_odd = r_beat[0];

  // beats of bursts owed by a timed-out command are dropped
  assign r_live = r_valid && !i_head_drop;
  assign o_write_offer = i_go && r_live && r_odd && i_write_room;
  assign o_write_issue = o_write_offer && i_write_grant;
  assign r_live_pop = r_live && (!r_odd || o_write_issue);
  assign r_pop = i_head_drop || r_live_pop;
  assign r_burst_end = r_live_pop && r_head.last;
  assign o_burst_failed = r_burst_end && (r_burst_err_r[r_head.burst] || r_head.bad
                                          || r_beat != BLK_BEAT_IDX_W'(BURST_LEN));

  // an error beat is written as poison
  assign wr_poison = {{2{r_head.bad}}, {2{r_low_bad_r[r_head.burst]}}};

  for (genvar w = 0; w < BEAT_WORDS; w++) begin : g_enc
    logic [63:0] word;
    assign word = (w < 2) ? r_low_r[r_head.burst][(w%2)*64+:64] : r_head.data[(w%2)*64+:64];
    alp_secded_enc u_enc (
      .i_data(wr_poison[w] ? '0 : word),
      .i_poison(wr_poison[w]),
      .o_cw(o_write_data[w*CW_W+:CW_W])
    );
  end

  assign o_write_row = {i_local_block, r_head.burst, r_beat[BLK_BEAT_IDX_W-1:1]};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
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

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      ar_next_r  <= '0;
      r_bursts_r <= '0;
      r_done_r   <= '0;
    end else begin
      if (ar_load) begin
        ar_next_r <= ar_next_r + 1'b1;
      end
      if (r_burst_end) begin
        r_bursts_r <= r_bursts_r + 1'b1;
        r_done_r[r_head.burst] <= 1'b1;
      end
    end
  end

  assign o_ar_fire = ar_fire;
  assign o_r_fire = i_rvalid && o_rready;
  assign o_ar_next = ar_next_r;
  assign o_r_done = r_done_r;
  assign o_burst_end = r_burst_end;
  assign o_burst_err = r_burst_end && (r_burst_err_r[r_head.burst] || r_head.bad);
  assign o_done = (r_bursts_r == (BLK_BURST_W + 1)'(BLK_BURSTS));
  assign o_idle = !ar_valid_r;

  // OKAY and EXOKAY are treated alike, and the upper ID bits are checked only by assertions
  // verilator lint_off UNUSEDSIGNAL
  logic unused;
  assign unused = ^{r_count, i_rid[AXI_ID_W-1:BLK_BURST_W], i_rresp[0]};
  // verilator lint_on UNUSEDSIGNAL

  a_r_known_id :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rvalid && o_rready |-> (i_rid[AXI_ID_W-1:BLK_BURST_W] == '0));
  a_r_live_of_command :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    r_live |-> i_go && !i_timed_out && ((BLK_BURST_W + 1)'(r_head.burst) < ar_next_r)
    && !r_done_r[r_head.burst]);
  a_bursts_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (ar_next_r <= (BLK_BURST_W + 1)'(BLK_BURSTS)) && (r_bursts_r <= ar_next_r));
  a_ar_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_arvalid && !i_arready |=> o_arvalid && $stable(
      o_araddr
  ) && $stable(
      o_arid
  ));

endmodule
