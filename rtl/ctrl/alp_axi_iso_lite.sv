module alp_axi_iso_lite
  import alp_pkg::*;
(
  input logic i_clk,
  input logic i_axi_rst_n,
  input logic i_rst_n,

  // fabric side
  input  logic                   i_awvalid,
  output logic                   o_awready,
  input  logic [LITE_ADDR_W-1:0] i_awaddr,
  input  logic                   i_wvalid,
  output logic                   o_wready,
  input  logic [           31:0] i_wdata,
  input  logic [            3:0] i_wstrb,
  output logic                   o_bvalid,
  input  logic                   i_bready,
  output logic [            1:0] o_bresp,
  input  logic                   i_arvalid,
  output logic                   o_arready,
  input  logic [LITE_ADDR_W-1:0] i_araddr,
  output logic                   o_rvalid,
  input  logic                   i_rready,
  output logic [           31:0] o_rdata,
  output logic [            1:0] o_rresp,

  // cluster side
  output logic                   o_wr_valid,
  input  logic                   i_wr_ready,
  output logic [LITE_ADDR_W-1:0] o_wr_addr,
  output logic [           31:0] o_wr_data,
  output logic [            3:0] o_wr_strb,
  input  logic                   i_wr_rsp_valid,
  input  logic                   i_wr_rsp_err,
  output logic                   o_wr_rsp_ready,
  output logic                   o_rd_valid,
  input  logic                   i_rd_ready,
  output logic [LITE_ADDR_W-1:0] o_rd_addr,
  input  logic                   i_rd_rsp_valid,
  input  logic [           31:0] i_rd_rsp_data,
  input  logic                   i_rd_rsp_err,
  output logic                   o_rd_rsp_ready
);

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  typedef enum logic [1:0] {
    ST_IDLE,
    ST_FORWARD,
    ST_WAIT,
    ST_RESPOND
  } state_e;

  logic live;
  logic wr_owed_r;
  logic rd_owed_r;

  // this stage is reset by the fabric, and the cluster reset is only sampled
  assign live = i_rst_n && i_axi_rst_n;

  // Responses the control block still owes are counted on the cluster reset alone. After a
  // fabric reset they are absorbed before a new transfer is taken, so an old answer can never
  // complete a new one.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_owed_r <= 1'b0;
      rd_owed_r <= 1'b0;
    end else begin
      if (o_wr_valid && i_wr_ready) begin
        wr_owed_r <= 1'b1;
      end else if (i_wr_rsp_valid) begin
        wr_owed_r <= 1'b0;
      end
      if (o_rd_valid && i_rd_ready) begin
        rd_owed_r <= 1'b1;
      end else if (i_rd_rsp_valid) begin
        rd_owed_r <= 1'b0;
      end
    end
  end

  // write channel
  state_e wr_state_r;
  state_e wr_state_nxt;
  logic [LITE_ADDR_W-1:0] wr_addr_r;
  logic [31:0] wr_data_r;
  logic [3:0] wr_strb_r;
  logic [1:0] bresp_r;
  logic [1:0] bresp_nxt;
  logic wr_accept;

  // address and data are taken together, so a transfer is either wholly accepted or not at all
  assign wr_accept = (wr_state_r == ST_IDLE) && live && !wr_owed_r && i_awvalid && i_wvalid;
  assign o_awready = wr_accept;
  assign o_wready  = wr_accept;

  always_comb begin
    wr_state_nxt = wr_state_r;
    bresp_nxt = bresp_r;
    case (wr_state_r)
      ST_IDLE: begin
        if (wr_accept) begin
          wr_state_nxt = ST_FORWARD;
        end
      end
      ST_FORWARD: begin
        if (!i_rst_n) begin
          wr_state_nxt = ST_RESPOND;
          bresp_nxt = RESP_SLVERR;
        end else if (i_wr_ready) begin
          wr_state_nxt = ST_WAIT;
        end
      end
      ST_WAIT: begin
        if (!i_rst_n) begin
          wr_state_nxt = ST_RESPOND;
          bresp_nxt = RESP_SLVERR;
        end else if (i_wr_rsp_valid) begin
          wr_state_nxt = ST_RESPOND;
          bresp_nxt = i_wr_rsp_err ? RESP_SLVERR : RESP_OKAY;
        end
      end
      ST_RESPOND: begin
        if (i_bready) begin
          wr_state_nxt = ST_IDLE;
        end
      end
      default: wr_state_nxt = ST_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_axi_rst_n) begin
      wr_state_r <= ST_IDLE;
      bresp_r <= RESP_OKAY;
    end else begin
      wr_state_r <= wr_state_nxt;
      bresp_r <= bresp_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (wr_accept) begin
      wr_addr_r <= i_awaddr;
      wr_data_r <= i_wdata;
      wr_strb_r <= i_wstrb;
    end
  end

  assign o_wr_valid = (wr_state_r == ST_FORWARD) && live;
  assign o_wr_addr = wr_addr_r;
  assign o_wr_data = wr_data_r;
  assign o_wr_strb = wr_strb_r;

  // an answer outside ST_WAIT is owed from before a fabric reset and is dropped
  assign o_wr_rsp_ready = 1'b1;

  assign o_bvalid = (wr_state_r == ST_RESPOND);
  assign o_bresp = bresp_r;

  // read channel
  state_e rd_state_r;
  state_e rd_state_nxt;
  logic [LITE_ADDR_W-1:0] rd_addr_r;
  logic [31:0] rdata_r;
  logic [31:0] rdata_nxt;
  logic [1:0] rresp_r;
  logic [1:0] rresp_nxt;
  logic rd_accept;

  assign rd_accept = (rd_state_r == ST_IDLE) && live && !rd_owed_r && i_arvalid;
  assign o_arready = rd_accept;

  always_comb begin
    rd_state_nxt = rd_state_r;
    rresp_nxt = rresp_r;
    rdata_nxt = rdata_r;
    case (rd_state_r)
      ST_IDLE: begin
        if (rd_accept) begin
          rd_state_nxt = ST_FORWARD;
        end
      end
      ST_FORWARD: begin
        if (!i_rst_n) begin
          rd_state_nxt = ST_RESPOND;
          rresp_nxt = RESP_SLVERR;
          rdata_nxt = '0;
        end else if (i_rd_ready) begin
          rd_state_nxt = ST_WAIT;
        end
      end
      ST_WAIT: begin
        if (!i_rst_n) begin
          rd_state_nxt = ST_RESPOND;
          rresp_nxt = RESP_SLVERR;
          rdata_nxt = '0;
        end else if (i_rd_rsp_valid) begin
          rd_state_nxt = ST_RESPOND;
          rresp_nxt = i_rd_rsp_err ? RESP_SLVERR : RESP_OKAY;
          rdata_nxt = i_rd_rsp_data;
        end
      end
      ST_RESPOND: begin
        if (i_rready) begin
          rd_state_nxt = ST_IDLE;
        end
      end
      default: rd_state_nxt = ST_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_axi_rst_n) begin
      rd_state_r <= ST_IDLE;
      rresp_r <= RESP_OKAY;
      rdata_r <= '0;
    end else begin
      rd_state_r <= rd_state_nxt;
      rresp_r <= rresp_nxt;
      rdata_r <= rdata_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (rd_accept) begin
      rd_addr_r <= i_araddr;
    end
  end

  assign o_rd_valid = (rd_state_r == ST_FORWARD) && live;
  assign o_rd_addr = rd_addr_r;
  assign o_rd_rsp_ready = 1'b1;

  assign o_rvalid = (rd_state_r == ST_RESPOND);
  assign o_rdata = rdata_r;
  assign o_rresp = rresp_r;

  // handshakes
  a_bvalid_held :
  assert property (@(posedge i_clk) disable iff (!i_axi_rst_n)
    o_bvalid && !i_bready |=> o_bvalid && $stable(
      o_bresp
  ));
  a_rvalid_held :
  assert property (@(posedge i_clk) disable iff (!i_axi_rst_n)
    o_rvalid && !i_rready |=> o_rvalid && $stable(
      o_rdata
  ) && $stable(
      o_rresp
  ));
  a_no_accept_in_reset :
  assert property (@(posedge i_clk) disable iff (!i_axi_rst_n)
    !i_rst_n |-> !o_awready && !o_wready && !o_arready);
  a_forward_held :
  assert property (@(posedge i_clk) disable iff (!i_axi_rst_n)
    o_wr_valid && !i_wr_ready && i_rst_n |=> (wr_state_r != ST_IDLE));
  a_rsp_owed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (!i_wr_rsp_valid || wr_owed_r) && (!i_rd_rsp_valid || rd_owed_r));
  a_no_accept_owed :
  assert property (@(posedge i_clk) (wr_owed_r |-> !o_awready) and(rd_owed_r |-> !o_arready));
  a_forward_not_owed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_axi_rst_n)
    !(o_wr_valid && wr_owed_r) && !(o_rd_valid && rd_owed_r));

endmodule
