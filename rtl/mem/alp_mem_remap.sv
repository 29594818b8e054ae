module alp_mem_remap
  import alp_pkg::*, alp_cfg_pkg::*;
#(
  parameter int unsigned PORTS = 1,
  parameter int unsigned BANKS = NUM_BANKS,
  parameter int unsigned ROWS = BANK_ROWS,
  localparam int unsigned BANK_ROW_BITS = $clog2(ROWS)
) (
  input logic i_clk,
  input logic i_rst_n,

  input logic [MAX_BANKS-1:0] i_bank_defect,

  input  row_t [PORTS-1:0]                    i_row,
  output logic [PORTS-1:0][       BANK_W-1:0] o_bank,
  output logic [PORTS-1:0][BANK_ROW_BITS-1:0] o_bank_row
);

  // a bank holds 2^CHUNK_LSB lines, and the chunk is the line number in units of whole banks
  localparam int unsigned CHUNK_LSB = BANK_ROW_BITS - 1;
  localparam int unsigned CHUNK_W = LINE_W - CHUNK_LSB;
  localparam int unsigned COUNT_W = BANK_W + 1;
  localparam logic [MAX_BANKS-1:0] PRESENT = MAX_BANKS'((1 << BANKS) - 1);

  logic [MAX_BANKS-1:0] good;
  logic [COUNT_W-1:0] good_count;
  logic [MAX_BANKS-1:0][BANK_W-1:0] good_list;

  logic [COUNT_W-1:0] good_count_r;
  logic [MAX_BANKS-1:0][BANK_W-1:0] good_list_r;

  // good banks in ascending order
  assign good = ~i_bank_defect & PRESENT;

  always_comb begin
    good_count = '0;
    good_list  = '0;
    for (int b = 0; b < MAX_BANKS; b++) begin
      if (good[b]) begin
        good_list[good_count[BANK_W-1:0]] = BANK_W'(b);
        good_count = good_count + 1'b1;
      end
    end
  end

  // the map changes only while every thread is stopped, so one register stage is enough
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      good_count_r <= '0;
      good_list_r  <= '0;
    end else begin
      good_count_r <= good_count;
      good_list_r  <= good_list;
    end
  end

  // Range j (a set bit of the good count, highest first) holds 2^j banks. A chunk lies in range j
  // when it matches the count above bit j and has bit j clear while the count has it set.
  for (genvar p = 0; p < PORTS; p++) begin : g_port
    line_t line;
    logic half;
    logic [CHUNK_W-1:0] chunk;
    logic [CHUNK_LSB-1:0] low;
    logic [COUNT_W-1:0] chunk_count;
    logic chunk_high_zero;
    logic [BANK_W-1:0] index;
    logic [CHUNK_LSB-1:0] bank_line;

    assign line = i_row[p][ROW_W-1:1];
    assign half = i_row[p][0];
    assign chunk = line[LINE_W-1:CHUNK_LSB];
    assign low = line[CHUNK_LSB-1:0];
    assign chunk_count = COUNT_W'(chunk);

    if (CHUNK_W > COUNT_W) begin : g_high
      assign chunk_high_zero = (chunk[CHUNK_W-1:COUNT_W] == '0);
    end else begin : g_no_high
      assign chunk_high_zero = 1'b1;
    end

    always_comb begin
      index = '0;
      bank_line = low;
      for (int j = 0; j < COUNT_W; j++) begin
        if (chunk_high_zero && good_count_r[j] && !chunk_count[j]
            && ((chunk_count >> (j + 1)) == (good_count_r >> (j + 1)))) begin
          index = BANK_W'(((good_count_r >> (j + 1)) << (j + 1)) | (COUNT_W'(low) & ((COUNT_W'(1) << j) - 1'b1)));
          bank_line = CHUNK_LSB'({chunk_count, low} >> j);
        end
      end
    end

    assign o_bank[p] = good_list_r[index];
    assign o_bank_row[p] = {bank_line, half};
  end

  a_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) good_count_r <= COUNT_W'(BANKS));

endmodule
