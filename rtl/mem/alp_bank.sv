module alp_bank
  import alp_pkg::*, alp_cfg_pkg::*;
#(
  parameter  int unsigned ROWS   = BANK_ROWS,
  parameter  int unsigned TAG_W  = 8,
  localparam int unsigned ADDR_W = $clog2(ROWS)
) (
  input logic i_clk,
  input logic i_rst_n,

  output logic o_init_done,

  input logic               i_req_valid,
  input logic               i_req_we,
  input logic  [ADDR_W-1:0] i_req_row,
  input logic  [ TAG_W-1:0] i_req_tag,
  input beat_t              i_req_wdata,

  output logic              o_rsp_valid,
  output logic              o_rsp_ack,
  output logic  [TAG_W-1:0] o_rsp_tag,
  output beat_t             o_rsp_rdata
);

  // request register
  logic               req_valid_r;
  logic               req_we_r;
  logic  [ADDR_W-1:0] req_row_r;
  logic  [ TAG_W-1:0] req_tag_r;
  beat_t              req_wdata_r;

  // The rows are split over parts of at most 2048 rows, the depth of the largest macro, so
  // that the power-up sweep writes every part at once.
  localparam int unsigned PART_ROWS = (ROWS > 2048) ? 2048 : ROWS;
  localparam int unsigned PARTS = ROWS / PART_ROWS;
  localparam int unsigned PART_ADDR_W = $clog2(PART_ROWS);
  localparam int unsigned PART_SEL_W = (PARTS > 1) ? $clog2(PARTS) : 1;

  // power-up sweep
  logic                   sweep_r;
  logic [PART_ADDR_W-1:0] sweep_row_r;

  // response
  logic                   rsp_valid_r;
  logic                   rsp_ack_r;
  logic [      TAG_W-1:0] rsp_tag_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_valid_r <= 1'b0;
    end else begin
      req_valid_r <= i_req_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_req_valid) begin
      req_we_r <= i_req_we;
      req_row_r <= i_req_row;
      req_tag_r <= i_req_tag;
      req_wdata_r <= i_req_wdata;
    end
  end

  // the macros power up with random check bits, so every row gets a zero code word first
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sweep_r <= 1'b1;
      sweep_row_r <= '0;
    end else if (sweep_r) begin
      sweep_row_r <= sweep_row_r + 1'b1;
      if (sweep_row_r == PART_ADDR_W'(PART_ROWS - 1)) begin
        sweep_r <= 1'b0;
      end
    end
  end

  assign o_init_done = !sweep_r;

  // parts
  logic [PART_SEL_W-1:0] part_sel;
  beat_t [PARTS-1:0] part_rdata;

  if (PARTS > 1) begin : g_part_sel
    assign part_sel = req_row_r[ADDR_W-1:PART_ADDR_W];
  end else begin : g_one_part
    assign part_sel = '0;
  end

  for (genvar p = 0; p < PARTS; p++) begin : g_part
    logic ram_ce;
    logic ram_we;
    logic [PART_ADDR_W-1:0] ram_addr;
    beat_t ram_wdata;

    always_comb begin
      if (sweep_r) begin
        ram_ce = 1'b1;
        ram_we = 1'b1;
        ram_addr = sweep_row_r;
        ram_wdata = '0;
      end else begin
        ram_ce = req_valid_r && (part_sel == PART_SEL_W'(p));
        ram_we = req_we_r;
        ram_addr = req_row_r[PART_ADDR_W-1:0];
        ram_wdata = req_wdata_r;
      end
    end

    alp_ram_sp #(
      .DEPTH(PART_ROWS),
      .WIDTH(BEAT_W)
    ) u_ram (
      .i_clk(i_clk),
      .i_ce(ram_ce),
      .i_we(ram_we),
      .i_addr(ram_addr),
      .i_wdata(ram_wdata),
      .o_rdata(part_rdata[p])
    );
  end

  if (PARTS > 1) begin : g_rdata_sel
    logic [PART_SEL_W-1:0] part_sel_r;

    always_ff @(posedge i_clk) begin
      if (req_valid_r) begin
        part_sel_r <= part_sel;
      end
    end

    assign o_rsp_rdata = part_rdata[part_sel_r];
  end else begin : g_rdata_one
    assign o_rsp_rdata = part_rdata[0];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rsp_valid_r <= 1'b0;
    end else begin
      rsp_valid_r <= req_valid_r && !sweep_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (req_valid_r) begin
      rsp_ack_r <= req_we_r;
      rsp_tag_r <= req_tag_r;
    end
  end

  assign o_rsp_valid = rsp_valid_r;
  assign o_rsp_ack   = rsp_ack_r;
  assign o_rsp_tag   = rsp_tag_r;

  a_no_request_in_sweep :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sweep_r |-> !i_req_valid);
  a_one_response_per_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) req_valid_r |=> o_rsp_valid);
  a_response_needs_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !req_valid_r |=> !o_rsp_valid);

endmodule
