module alp_rf_1r1w #(
  parameter int unsigned DEPTH = 128,
  parameter int unsigned WIDTH = 64,
  localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input  logic              i_clk,

  input  logic              i_re,
  input  logic [ADDR_W-1:0] i_raddr,
  output logic [WIDTH-1:0]  o_rdata,

  input  logic              i_we,
  input  logic [ADDR_W-1:0] i_waddr,
  input  logic [WIDTH-1:0]  i_wdata
);

  // a read of the row written in the same cycle returns the old contents
  localparam int unsigned MACRO_DEPTH = (DEPTH >= 128) ? 128 : 64;
  localparam int unsigned MACRO_WIDTH = 64;
  localparam int unsigned ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int unsigned COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_DEPTH);
  localparam int unsigned ROW_SEL_W = (ROWS > 1) ? $clog2(ROWS) : 1;

  if (DEPTH * WIDTH <= 4096) begin : g_flops

    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge i_clk) begin
      if (i_we) begin
        mem[i_waddr] <= i_wdata;
      end
      if (i_re) begin
        o_rdata <= mem[i_raddr];
      end
    end

  end else begin : g_macro

    logic [ROWS-1:0][COLS*MACRO_WIDTH-1:0] rdata;
    logic [COLS*MACRO_WIDTH-1:0] wdata;
    logic [ROW_SEL_W-1:0] rsel;
    logic [ROW_SEL_W-1:0] wsel;

    assign wdata = (COLS * MACRO_WIDTH)'(i_wdata);

    if (ROWS > 1) begin : g_sel
      assign rsel = i_raddr[ADDR_W-1:MACRO_ADDR_W];
      assign wsel = i_waddr[ADDR_W-1:MACRO_ADDR_W];
    end else begin : g_one_row
      assign rsel = '0;
      assign wsel = '0;
    end

    for (genvar r = 0; r < ROWS; r++) begin : g_row
      for (genvar c = 0; c < COLS; c++) begin : g_col
        if (MACRO_DEPTH == 128) begin : g_128x64
          fakeregfile_128x64 u_macro (
            .rclk(i_clk),
            .ren_in(i_re && (rsel == ROW_SEL_W'(r))),
            .raddr_in(i_raddr[MACRO_ADDR_W-1:0]),
            .rdata_out(rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH]),
            .wclk(i_clk),
            .wen_in(i_we && (wsel == ROW_SEL_W'(r))),
            .waddr_in(i_waddr[MACRO_ADDR_W-1:0]),
            .wdata_in(wdata[c*MACRO_WIDTH+:MACRO_WIDTH]),
            .wmask_in('1)
          );
        end else begin : g_64x64
          fakeregfile_64x64 u_macro (
            .rclk(i_clk),
            .ren_in(i_re && (rsel == ROW_SEL_W'(r))),
            .raddr_in(i_raddr[MACRO_ADDR_W-1:0]),
            .rdata_out(rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH]),
            .wclk(i_clk),
            .wen_in(i_we && (wsel == ROW_SEL_W'(r))),
            .waddr_in(i_waddr[MACRO_ADDR_W-1:0]),
            .wdata_in(wdata[c*MACRO_WIDTH+:MACRO_WIDTH]),
            .wmask_in('1)
          );
        end
      end
    end

    if (ROWS > 1) begin : g_row_mux
      logic [ROW_SEL_W-1:0] rsel_r;

      always_ff @(posedge i_clk) begin
        if (i_re) begin
          rsel_r <= rsel;
        end
      end

      assign o_rdata = rdata[rsel_r][WIDTH-1:0];
    end else begin : g_one_row_out
      assign o_rdata = rdata[0][WIDTH-1:0];
    end

  end

endmodule
