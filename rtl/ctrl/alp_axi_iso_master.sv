module alp_axi_iso_master
  import alp_pkg::*;
#(
  parameter int unsigned MAX_BURSTS = 12
) (
  input logic i_clk,
  input logic i_axi_rst_n,
  input logic i_rst_n,

  // block engine side
  input  logic                    i_be_awvalid,
  output logic                    o_be_awready,
  input  logic [    AXI_ID_W-1:0] i_be_awid,
  input  logic [  AXI_ADDR_W-1:0] i_be_awaddr,
  input  logic [             7:0] i_be_awlen,
  input  logic [             2:0] i_be_awsize,
  input  logic [             1:0] i_be_awburst,
  input  logic                    i_be_wvalid,
  output logic                    o_be_wready,
  input  logic [  AXI_DATA_W-1:0] i_be_wdata,
  input  logic [AXI_DATA_W/8-1:0] i_be_wstrb,
  input  logic                    i_be_wlast,
  output logic                    o_be_bvalid,
  input  logic                    i_be_bready,
  output logic [    AXI_ID_W-1:0] o_be_bid,
  output logic [             1:0] o_be_bresp,
  input  logic                    i_be_arvalid,
  output logic                    o_be_arready,
  input  logic [    AXI_ID_W-1:0] i_be_arid,
  input  logic [  AXI_ADDR_W-1:0] i_be_araddr,
  input  logic [             7:0] i_be_arlen,
  input  logic [             2:0] i_be_arsize,
  input  logic [             1:0] i_be_arburst,
  output logic                    o_be_rvalid,
  input  logic                    i_be_rready,
  output logic [    AXI_ID_W-1:0] o_be_rid,
  output logic [  AXI_DATA_W-1:0] o_be_rdata,
  output logic [             1:0] o_be_rresp,
  output logic                    o_be_rlast,

  // fabric side
  output logic                    o_axi_awvalid,
  input  logic                    i_axi_awready,
  output logic [    AXI_ID_W-1:0] o_axi_awid,
  output logic [  AXI_ADDR_W-1:0] o_axi_awaddr,
  output logic [             7:0] o_axi_awlen,
  output logic [             2:0] o_axi_awsize,
  output logic [             1:0] o_axi_awburst,
  output logic                    o_axi_wvalid,
  input  logic                    i_axi_wready,
  output logic [  AXI_DATA_W-1:0] o_axi_wdata,
  output logic [AXI_DATA_W/8-1:0] o_axi_wstrb,
  output logic                    o_axi_wlast,
  input  logic                    i_axi_bvalid,
  output logic                    o_axi_bready,
  input  logic [    AXI_ID_W-1:0] i_axi_bid,
  input  logic [             1:0] i_axi_bresp,
  output logic                    o_axi_arvalid,
  input  logic                    i_axi_arready,
  output logic [    AXI_ID_W-1:0] o_axi_arid,
  output logic [  AXI_ADDR_W-1:0] o_axi_araddr,
  output logic [             7:0] o_axi_arlen,
  output logic [             2:0] o_axi_arsize,
  output logic [             1:0] o_axi_arburst,
  input  logic                    i_axi_rvalid,
  output logic                    o_axi_rready,
  input  logic [    AXI_ID_W-1:0] i_axi_rid,
  input  logic [  AXI_DATA_W-1:0] i_axi_rdata,
  input  logic [             1:0] i_axi_rresp,
  input  logic                    i_axi_rlast,

  output logic o_idle
);

  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam int unsigned ENTRY_W = (MAX_BURSTS > 1) ? $clog2(MAX_BURSTS) : 1;
  localparam int unsigned COUNT_W = $clog2(MAX_BURSTS + 1);
  localparam int unsigned BEATS_W = 9;

  logic normal;
  logic drain_r;
  logic error_mode_r;

  // Transfers pass straight through while both sides are live. After a cluster reset the
  // fabric side drains what is still open, and after a fabric reset the cluster side answers
  // the block engine's open bursts with errors.
  assign normal = i_rst_n && i_axi_rst_n && !drain_r && !error_mode_r;

  logic be_aw_fire;
  logic be_ar_fire;

  assign be_aw_fire = i_be_awvalid && o_be_awready;
  assign be_ar_fire = i_be_arvalid && o_be_arready;

  // Addresses are held here, in the fabric's domain, so a valid address stays valid until the
  // fabric takes it, whatever happens to the cluster. Write data may follow as soon as its
  // address is held.
  logic aw_held_r;
  logic [AXI_ID_W-1:0] aw_id_r;
  logic [AXI_ADDR_W-1:0] aw_addr_r;
  logic [7:0] aw_len_r;
  logic [2:0] aw_size_r;
  logic [1:0] aw_burst_r;
  logic w_held_r;
  logic ar_held_r;
  logic [AXI_ID_W-1:0] ar_id_r;
  logic [AXI_ADDR_W-1:0] ar_addr_r;
  logic [7:0] ar_len_r;
  logic [2:0] ar_size_r;
  logic [1:0] ar_burst_r;

  // fabric-side tracking, reset only by the fabric
  logic [COUNT_W-1:0] fab_writes_r;
  logic [COUNT_W-1:0] fab_reads_r;
  logic [7:0] open_len;
  logic open_valid;
  logic open_ready;
  logic [7:0] open_beat_r;
  logic aw_fire;
  logic w_fire;
  logic b_fire;
  logic ar_fire;
  logic r_fire;
  logic open_pop;
  logic w_load;
  logic [COUNT_W-1:0] open_count;

  assign aw_fire  = o_axi_awvalid && i_axi_awready;
  assign w_fire   = o_axi_wvalid && i_axi_wready;
  assign b_fire   = i_axi_bvalid && o_axi_bready;
  assign ar_fire  = o_axi_arvalid && i_axi_arready;
  assign r_fire   = i_axi_rvalid && o_axi_rready;
  assign open_pop = w_load && (open_beat_r == open_len);

  alp_fifo #(
    .WIDTH(8),
    .DEPTH(MAX_BURSTS)
  ) u_open (
    .i_clk  (i_clk),
    .i_rst_n(i_axi_rst_n),
    .i_valid(be_aw_fire),
    .o_ready(open_ready),
    .i_data (i_be_awlen),
    .o_valid(open_valid),
    .i_ready(open_pop),
    .o_data (open_len),
    .o_count(open_count)
  );

  always_ff @(posedge i_clk) begin
    if (!i_axi_rst_n) begin
      open_beat_r <= '0;
      fab_writes_r <= '0;
      fab_reads_r <= '0;
      drain_r <= 1'b0;
    end else begin
      if (open_pop) begin
        open_beat_r <= '0;
      end else if (w_load) begin
        open_beat_r <= open_beat_r + 1'b1;
      end
      fab_writes_r <= fab_writes_r + COUNT_W'(aw_fire) - COUNT_W'(b_fire);
      fab_reads_r  <= fab_reads_r + COUNT_W'(ar_fire) - COUNT_W'(r_fire && i_axi_rlast);
      if (!i_rst_n) begin
        drain_r <= 1'b1;
      end else if (fab_writes_r == '0 && fab_reads_r == '0 && !open_valid && !aw_held_r
                   && !ar_held_r && !w_held_r) begin
        drain_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_axi_rst_n) begin
      aw_held_r <= 1'b0;
      ar_held_r <= 1'b0;
    end else begin
      if (be_aw_fire) begin
        aw_held_r <= 1'b1;
      end else if (aw_fire) begin
        aw_held_r <= 1'b0;
      end
      if (be_ar_fire) begin
        ar_held_r <= 1'b1;
      end else if (ar_fire) begin
        ar_held_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (be_aw_fire) begin
      aw_id_r <= i_be_awid;
      aw_addr_r <= i_be_awaddr;
      aw_len_r <= i_be_awlen;
      aw_size_r <= i_be_awsize;
      aw_burst_r <= i_be_awburst;
    end
    if (be_ar_fire) begin
      ar_id_r <= i_be_arid;
      ar_addr_r <= i_be_araddr;
      ar_len_r <= i_be_arlen;
      ar_size_r <= i_be_arsize;
      ar_burst_r <= i_be_arburst;
    end
  end

  // cluster-side tracking, several open bursts per ID kept in age order
  logic [MAX_BURSTS-1:0] wr_valid_r;
  logic [MAX_BURSTS-1:0][AXI_ID_W-1:0] wr_id_r;
  logic [MAX_BURSTS-1:0][BEATS_W-1:0] wr_beats_r;
  logic [MAX_BURSTS-1:0][MAX_BURSTS-1:0] wr_older_r;
  logic [MAX_BURSTS-1:0] rd_valid_r;
  logic [MAX_BURSTS-1:0][AXI_ID_W-1:0] rd_id_r;
  logic [MAX_BURSTS-1:0][BEATS_W-1:0] rd_beats_r;
  logic [MAX_BURSTS-1:0][MAX_BURSTS-1:0] rd_older_r;

  logic [ENTRY_W-1:0] wr_free_idx;
  logic wr_free;
  logic [ENTRY_W-1:0] rd_free_idx;
  logic rd_free;

  always_comb begin
    wr_free = 1'b0;
    wr_free_idx = '0;
    rd_free = 1'b0;
    rd_free_idx = '0;
    for (int e = MAX_BURSTS - 1; e >= 0; e--) begin
      if (!wr_valid_r[e]) begin
        wr_free = 1'b1;
        wr_free_idx = ENTRY_W'(e);
      end
      if (!rd_valid_r[e]) begin
        rd_free = 1'b1;
        rd_free_idx = ENTRY_W'(e);
      end
    end
  end

  // write data order follows the address order
  logic [ENTRY_W-1:0] wq_head;
  logic wq_valid;
  logic wq_ready;
  logic be_w_fire;
  logic wq_pop;
  logic [COUNT_W-1:0] wq_count;
  assign wq_pop = be_w_fire && (wr_beats_r[wq_head] == BEATS_W'(1));

  alp_fifo #(
    .WIDTH(ENTRY_W),
    .DEPTH(MAX_BURSTS)
  ) u_wq (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_valid(be_aw_fire),
    .o_ready(wq_ready),
    .i_data (wr_free_idx),
    .o_valid(wq_valid),
    .i_ready(wq_pop),
    .o_data (wq_head),
    .o_count(wq_count)
  );

  // address channels
  logic aw_allowed;
  logic ar_allowed;

  assign aw_allowed = normal && wr_free && open_ready && wq_ready && (!aw_held_r || i_axi_awready);
  assign ar_allowed = normal && rd_free && (!ar_held_r || i_axi_arready);

  assign o_be_awready = aw_allowed;
  assign o_axi_awvalid = aw_held_r;
  assign o_axi_awid = aw_id_r;
  assign o_axi_awaddr = aw_addr_r;
  assign o_axi_awlen = aw_len_r;
  assign o_axi_awsize = aw_size_r;
  assign o_axi_awburst = aw_burst_r;

  assign o_be_arready = ar_allowed;
  assign o_axi_arvalid = ar_held_r;
  assign o_axi_arid = ar_id_r;
  assign o_axi_araddr = ar_addr_r;
  assign o_axi_arlen = ar_len_r;
  assign o_axi_arsize = ar_size_r;
  assign o_axi_arburst = ar_burst_r;

  // Write data passes through a one-beat register in the fabric's domain. After a cluster reset
  // the open bursts are finished with empty strobes, and in error mode the block engine's data
  // is taken and dropped.
  logic cluster_w;
  logic [AXI_DATA_W-1:0] w_data_r;
  logic [AXI_DATA_W/8-1:0] w_strb_r;
  logic w_last_r;
  logic w_free;

  assign cluster_w = open_valid && i_axi_rst_n && (!i_rst_n || drain_r);
  assign w_free = !w_held_r || i_axi_wready;
  assign o_be_wready = wq_valid && i_rst_n && ((normal && open_valid && w_free) || error_mode_r);
  assign be_w_fire = i_be_wvalid && o_be_wready;
  assign w_load = w_free && (cluster_w || (normal && be_w_fire));

  always_ff @(posedge i_clk) begin
    if (!i_axi_rst_n) begin
      w_held_r <= 1'b0;
    end else if (w_load) begin
      w_held_r <= 1'b1;
    end else if (w_fire) begin
      w_held_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (w_load) begin
      w_data_r <= cluster_w ? '0 : i_be_wdata;
      w_strb_r <= cluster_w ? '0 : i_be_wstrb;
      w_last_r <= (open_beat_r == open_len);
    end
  end

  assign o_axi_wvalid = w_held_r;
  assign o_axi_wdata  = w_data_r;
  assign o_axi_wstrb  = w_strb_r;
  assign o_axi_wlast  = w_last_r;

  // responses match the oldest open burst of their ID
  logic [MAX_BURSTS-1:0] b_same;
  logic [MAX_BURSTS-1:0] r_same;
  logic [ENTRY_W-1:0] b_match;
  logic [ENTRY_W-1:0] r_match;
  logic [ENTRY_W-1:0] b_err_idx;
  logic b_err_valid;
  logic [ENTRY_W-1:0] r_err_idx;
  logic r_err_valid;

  always_comb begin
    for (int e = 0; e < MAX_BURSTS; e++) begin
      b_same[e] = wr_valid_r[e] && (wr_id_r[e] == i_axi_bid);
      r_same[e] = rd_valid_r[e] && (rd_id_r[e] == i_axi_rid);
    end
  end

  always_comb begin
    b_match = '0;
    r_match = '0;
    b_err_idx = '0;
    b_err_valid = 1'b0;
    r_err_idx = '0;
    r_err_valid = 1'b0;
    for (int e = MAX_BURSTS - 1; e >= 0; e--) begin
      if (b_same[e] && ((b_same & wr_older_r[e]) == '0)) begin
        b_match = ENTRY_W'(e);
      end
      if (r_same[e] && ((r_same & rd_older_r[e]) == '0)) begin
        r_match = ENTRY_W'(e);
      end
      if (wr_valid_r[e] && wr_beats_r[e] == '0) begin
        b_err_idx   = ENTRY_W'(e);
        b_err_valid = 1'b1;
      end
      if (rd_valid_r[e]) begin
        r_err_idx   = ENTRY_W'(e);
        r_err_valid = 1'b1;
      end
    end
  end

  logic be_b_fire;
  logic be_r_fire;
  logic [ENTRY_W-1:0] b_entry;
  logic [ENTRY_W-1:0] r_entry;

  assign o_axi_bready = i_axi_rst_n && (!normal || i_be_bready);
  assign o_axi_rready = i_axi_rst_n && (!normal || i_be_rready);

  always_comb begin
    if (error_mode_r) begin
      o_be_bvalid = b_err_valid;
      o_be_bid = wr_id_r[b_err_idx];
      o_be_bresp = RESP_SLVERR;
      b_entry = b_err_idx;
      o_be_rvalid = r_err_valid;
      o_be_rid = rd_id_r[r_err_idx];
      o_be_rdata = '0;
      o_be_rresp = RESP_SLVERR;
      o_be_rlast = (rd_beats_r[r_err_idx] == BEATS_W'(1));
      r_entry = r_err_idx;
    end else begin
      o_be_bvalid = normal && i_axi_bvalid;
      o_be_bid = i_axi_bid;
      o_be_bresp = i_axi_bresp;
      b_entry = b_match;
      o_be_rvalid = normal && i_axi_rvalid;
      o_be_rid = i_axi_rid;
      o_be_rdata = i_axi_rdata;
      o_be_rresp = i_axi_rresp;
      o_be_rlast = i_axi_rlast;
      r_entry = r_match;
    end
  end

  assign be_b_fire = o_be_bvalid && i_be_bready;
  assign be_r_fire = o_be_rvalid && i_be_rready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_valid_r   <= '0;
      rd_valid_r   <= '0;
      error_mode_r <= 1'b0;
    end else begin
      if (!i_axi_rst_n) begin
        error_mode_r <= 1'b1;
      end else if (wr_valid_r == '0 && rd_valid_r == '0) begin
        error_mode_r <= 1'b0;
      end
      if (be_aw_fire) begin
        wr_valid_r[wr_free_idx] <= 1'b1;
      end
      if (be_b_fire) begin
        wr_valid_r[b_entry] <= 1'b0;
      end
      if (be_ar_fire) begin
        rd_valid_r[rd_free_idx] <= 1'b1;
      end
      if (be_r_fire && o_be_rlast) begin
        rd_valid_r[r_entry] <= 1'b0;
      end
    end
  end

  // row e lists the entries that were open when e was filled
  always_ff @(posedge i_clk) begin
    for (int e = 0; e < MAX_BURSTS; e++) begin
      if (be_aw_fire) begin
        wr_older_r[e][wr_free_idx] <= 1'b0;
      end
      if (be_ar_fire) begin
        rd_older_r[e][rd_free_idx] <= 1'b0;
      end
    end
    if (be_aw_fire) begin
      wr_older_r[wr_free_idx] <= wr_valid_r;
    end
    if (be_ar_fire) begin
      rd_older_r[rd_free_idx] <= rd_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (be_aw_fire) begin
      wr_id_r[wr_free_idx] <= i_be_awid;
      wr_beats_r[wr_free_idx] <= BEATS_W'(i_be_awlen) + 1'b1;
    end
    if (be_w_fire) begin
      wr_beats_r[wq_head] <= wr_beats_r[wq_head] - 1'b1;
    end
    if (be_ar_fire) begin
      rd_id_r[rd_free_idx] <= i_be_arid;
      rd_beats_r[rd_free_idx] <= BEATS_W'(i_be_arlen) + 1'b1;
    end
    if (be_r_fire) begin
      rd_beats_r[r_entry] <= rd_beats_r[r_entry] - 1'b1;
    end
  end

  assign o_idle = (wr_valid_r == '0) && (rd_valid_r == '0);

  a_b_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_axi_rst_n)
    normal && i_axi_bvalid |-> (wr_valid_r != '0));
  a_r_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_axi_rst_n)
    normal && i_axi_rvalid |-> (rd_valid_r != '0));
  a_wlast_matches :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_axi_rst_n)
    normal && be_w_fire |-> (i_be_wlast == (wr_beats_r[wq_head] == BEATS_W'(1))));
  a_aw_held :
  assert property (@(posedge i_clk) disable iff (!i_axi_rst_n)
    o_axi_awvalid && !i_axi_awready |=> o_axi_awvalid && $stable(
      o_axi_awaddr
  ));
  a_ar_held :
  assert property (@(posedge i_clk) disable iff (!i_axi_rst_n)
    o_axi_arvalid && !i_axi_arready |=> o_axi_arvalid && $stable(
      o_axi_araddr
  ));
  a_w_held :
  assert property (@(posedge i_clk) disable iff (!i_axi_rst_n)
    o_axi_wvalid && !i_axi_wready |=> o_axi_wvalid && $stable(
      o_axi_wdata
  ) && $stable(
      o_axi_wlast
  ));
  a_w_strobe_zero_in_drain :
  assert property (@(posedge i_clk) disable iff (!i_axi_rst_n)
    cluster_w && w_load |=> (o_axi_wstrb == '0));
  a_count_range :
  assert property (@(posedge i_clk) disable iff (!i_axi_rst_n)
    (open_count <= COUNT_W'(MAX_BURSTS)) && (wq_count <= COUNT_W'(MAX_BURSTS)));

endmodule
