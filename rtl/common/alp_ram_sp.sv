module alp_ram_sp #(
  parameter int unsigned DEPTH = 256,
  parameter int unsigned WIDTH = 32,
  localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input  logic              i_clk,
  input  logic              i_ce,
  input  logic              i_we,
  input  logic [ADDR_W-1:0] i_addr,
  input  logic [WIDTH-1:0]  i_wdata,
  output logic [WIDTH-1:0]  o_rdata
);

  localparam int unsigned MACRO_DEPTH = (DEPTH >= 2048) ? 2048 : (DEPTH >= 256) ? 256 :
                                        (DEPTH >= 128) ? 128 : 64;
  localparam int unsigned MACRO_WIDTH = (MACRO_DEPTH == 2048) ? 39 : (MACRO_DEPTH == 256) ? 256 :
                                        (MACRO_DEPTH == 128) ? 64 : 256;
  localparam int unsigned ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int unsigned COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_DEPTH);
  localparam int unsigned ROW_SEL_W = (ROWS > 1) ? $clog2(ROWS) : 1;

  if (DEPTH * WIDTH <= 4096) begin : g_flops

    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge i_clk) begin
      if (i_ce) begin
        if (i_we) begin
          mem[i_addr] <= i_wdata;
        end else begin
          o_rdata <= mem[i_addr];
        end
      end
    end

  end else begin : g_macro

    logic [ROWS-1:0][COLS*MACRO_WIDTH-1:0] rdata;
    logic [COLS*MACRO_WIDTH-1:0] wdata;
    logic [ROW_SEL_W-1:0] row_sel;
    logic [MACRO_ADDR_W-1:0] macro_addr;

    assign wdata = (COLS * MACRO_WIDTH)'(i_wdata);
    assign macro_addr = i_addr[MACRO_ADDR_W-1:0];

    if (ROWS > 1) begin : g_row_sel
      assign row_sel = i_addr[ADDR_W-1:MACRO_ADDR_W];
    end else begin : g_one_row
      assign row_sel = '0;
    end

    for (genvar r = 0; r < ROWS; r++) begin : g_row
      for (genvar c = 0; c < COLS; c++) begin : g_col
        logic ce;
        assign ce = i_ce && (row_sel == ROW_SEL_W'(r));
        if (MACRO_DEPTH == 2048) begin : g_2048x39
          fakeram7_2048x39 u_macro (
            .clk(i_clk),
            .ce_in(ce),
            .we_in(i_we),
            .addr_in(macro_addr),
            .wd_in(wdata[c*MACRO_WIDTH+:MACRO_WIDTH]),
            .rd_out(rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else if (MACRO_DEPTH == 256) begin : g_256x256
          fakeram7_256x256 u_macro (
            .clk(i_clk),
            .ce_in(ce),
            .we_in(i_we),
            .addr_in(macro_addr),
            .wd_in(wdata[c*MACRO_WIDTH+:MACRO_WIDTH]),
            .rd_out(rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else if (MACRO_DEPTH == 128) begin : g_128x64
          fakeram7_128x64 u_macro (
            .clk(i_clk),
            .ce_in(ce),
            .we_in(i_we),
            .addr_in(macro_addr),
            .wd_in(wdata[c*MACRO_WIDTH+:MACRO_WIDTH]),
            .rd_out(rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else begin : g_64x256
          fakeram7_64x256 u_macro (
            .clk(i_clk),
            .ce_in(ce),
            .we_in(i_we),
            .addr_in(macro_addr),
            .wd_in(wdata[c*MACRO_WIDTH+:MACRO_WIDTH]),
            .rd_out(rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end
      end
    end

    if (ROWS > 1) begin : g_row_mux
      logic [ROW_SEL_W-1:0] row_sel_r;

      always_ff @(posedge i_clk) begin
        if (i_ce && !i_we) begin
          row_sel_r <= row_sel;
        end
      end

      assign o_rdata = rdata[row_sel_r][WIDTH-1:0];
    end else begin : g_one_row_out
      assign o_rdata = rdata[0][WIDTH-1:0];
    end

  end

endmodule
