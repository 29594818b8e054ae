module alp_top2x2_axi_mem
  import alp_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,

  input  logic                    i_awvalid,
  output logic                    o_awready,
  input  logic [    AXI_ID_W-1:0] i_awid,
  input  logic [  AXI_ADDR_W-1:0] i_awaddr,
  input  logic [             7:0] i_awlen,
  input  logic [             2:0] i_awsize,
  input  logic [             1:0] i_awburst,
  input  logic                    i_wvalid,
  output logic                    o_wready,
  input  logic [  AXI_DATA_W-1:0] i_wdata,
  input  logic [AXI_DATA_W/8-1:0] i_wstrb,
  input  logic                    i_wlast,
  output logic                    o_bvalid,
  input  logic                    i_bready,
  output logic [    AXI_ID_W-1:0] o_bid,
  output logic [             1:0] o_bresp,
  input  logic                    i_arvalid,
  output logic                    o_arready,
  input  logic [    AXI_ID_W-1:0] i_arid,
  input  logic [  AXI_ADDR_W-1:0] i_araddr,
  input  logic [             7:0] i_arlen,
  input  logic [             2:0] i_arsize,
  input  logic [             1:0] i_arburst,
  output logic                    o_rvalid,
  input  logic                    i_rready,
  output logic [    AXI_ID_W-1:0] o_rid,
  output logic [  AXI_DATA_W-1:0] o_rdata,
  output logic [             1:0] o_rresp,
  output logic                    o_rlast
);

  localparam int unsigned BEAT_BYTES = AXI_DATA_W / 8;
  localparam int unsigned BEAT_SHIFT = $clog2(BEAT_BYTES);
  localparam logic [2:0] FULL_SIZE = 3'(BEAT_SHIFT);
  localparam logic [1:0] BURST_INCR = 2'b01;
  localparam logic [1:0] RESP_OKAY = 2'b00;

  typedef logic [AXI_ADDR_W-BEAT_SHIFT-1:0] beat_addr_t;

  // the memory of the fabric keeps its contents through the fabric reset
  logic [AXI_DATA_W-1:0] mem[beat_addr_t];

  // writes, one burst at a time
  logic                aw_busy_r;
  beat_addr_t          waddr_r;
  logic [         7:0] wleft_r;
  logic [AXI_ID_W-1:0] wid_r;
  logic                bvalid_r;

  assign o_awready = !aw_busy_r && !bvalid_r;
  assign o_wready  = aw_busy_r;
  assign o_bvalid  = bvalid_r;
  assign o_bid     = wid_r;
  assign o_bresp   = RESP_OKAY;

  // a memory of dynamic size takes only blocking writes
  // verilator lint_off BLKSEQ
  always @(posedge i_clk) begin
    logic [AXI_DATA_W-1:0] merged;
    if (i_rst_n && i_wvalid && o_wready) begin
      merged = mem.exists(waddr_r) ? mem[waddr_r] : '0;
      for (int b = 0; b < BEAT_BYTES; b++) if (i_wstrb[b]) merged[8*b+:8] = i_wdata[8*b+:8];
      mem[waddr_r] = merged;
    end
  end
  // verilator lint_on BLKSEQ

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_busy_r <= 1'b0;
      bvalid_r  <= 1'b0;
    end else begin
      if (i_awvalid && o_awready) begin
        aw_busy_r <= 1'b1;
        waddr_r   <= beat_addr_t'(i_awaddr >> BEAT_SHIFT);
        wleft_r   <= i_awlen;
        wid_r     <= i_awid;
      end
      if (i_wvalid && o_wready) begin
        waddr_r <= waddr_r + 1'b1;
        wleft_r <= wleft_r - 1'b1;
        if (i_wlast) begin
          aw_busy_r <= 1'b0;
          bvalid_r  <= 1'b1;
        end
      end
      if (bvalid_r && i_bready) bvalid_r <= 1'b0;
    end
  end

  // reads, one burst at a time
  logic                ar_busy_r;
  beat_addr_t          raddr_r;
  logic [         7:0] rleft_r;
  logic [AXI_ID_W-1:0] rid_r;

  assign o_arready = !ar_busy_r;
  assign o_rvalid  = ar_busy_r;
  assign o_rid     = rid_r;
  assign o_rresp   = RESP_OKAY;
  assign o_rlast   = rleft_r == '0;

  always_comb begin
    o_rdata = '0;
    if (mem.exists(raddr_r)) o_rdata = mem[raddr_r];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ar_busy_r <= 1'b0;
    end else if (i_arvalid && o_arready) begin
      ar_busy_r <= 1'b1;
      raddr_r   <= beat_addr_t'(i_araddr >> BEAT_SHIFT);
      rleft_r   <= i_arlen;
      rid_r     <= i_arid;
    end else if (o_rvalid && i_rready) begin
      if (o_rlast) ar_busy_r <= 1'b0;
      raddr_r <= raddr_r + 1'b1;
      rleft_r <= rleft_r - 1'b1;
    end
  end

  // the block engine moves whole beats in INCR bursts
  property p_aw_incr;
    @(posedge i_clk) disable iff (!i_rst_n) i_awvalid |-> i_awburst == BURST_INCR && i_awsize == FULL_SIZE;
  endproperty
  a_aw_incr :
  assert property (p_aw_incr)
  else $error("AXI4 write burst is not INCR of full beats");

  property p_ar_incr;
    @(posedge i_clk) disable iff (!i_rst_n) i_arvalid |-> i_arburst == BURST_INCR && i_arsize == FULL_SIZE;
  endproperty
  a_ar_incr :
  assert property (p_ar_incr)
  else $error("AXI4 read burst is not INCR of full beats");

  property p_wlast;
    @(posedge i_clk) disable iff (!i_rst_n) i_wvalid && o_wready |-> i_wlast == (wleft_r == '0);
  endproperty
  a_wlast :
  assert property (p_wlast)
  else $error("WLAST not on the last beat of the burst");

  property p_aw_stable;
    @(posedge i_clk) disable iff (!i_rst_n) i_awvalid && !o_awready |=> i_awvalid && $stable(i_awaddr);
  endproperty
  a_aw_stable :
  assert property (p_aw_stable)
  else $error("AWVALID or AWADDR changed before AWREADY");

  property p_ar_stable;
    @(posedge i_clk) disable iff (!i_rst_n) i_arvalid && !o_arready |=> i_arvalid && $stable(i_araddr);
  endproperty
  a_ar_stable :
  assert property (p_ar_stable)
  else $error("ARVALID or ARADDR changed before ARREADY");

endmodule
