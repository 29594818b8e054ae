module alp_mem_remap_formal
  import alp_pkg::*, alp_cfg_pkg::*;
#(
    localparam int unsigned BANK_ROW_BITS = $clog2(BANK_ROWS)
) (
    input logic                 i_clk,
    input logic                 i_rst_n,
    input logic [MAX_BANKS-1:0] i_bank_defect,
    input row_t [          1:0] i_row
);

  localparam logic [MAX_BANKS-1:0] PRESENT = MAX_BANKS'((1 << NUM_BANKS) - 1);

  logic [1:0][       BANK_W-1:0] bank;
  logic [1:0][BANK_ROW_BITS-1:0] bank_row;

  alp_mem_remap #(
      .PORTS(2)
  ) u_remap (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_bank_defect(i_bank_defect),
      .i_row        (i_row),
      .o_bank       (bank),
      .o_bank_row   (bank_row)
  );

  // start in reset, then hold the defect map
  logic reset_seen_r = 1'b0;
  logic settled_r = 1'b0;
  logic [MAX_BANKS-1:0] defect_r;

  always_ff @(posedge i_clk) begin
    reset_seen_r <= reset_seen_r || !i_rst_n;
    settled_r <= reset_seen_r && i_rst_n;
    defect_r <= i_bank_defect;
  end

  always_comb begin
    if (!reset_seen_r) begin
      assume (!i_rst_n);
    end else begin
      assume (i_bank_defect == defect_r);
    end
  end

  // reference: good banks and the memory size in rows
  logic [MAX_BANKS-1:0] good;
  logic [BANK_W:0] good_count;
  logic [ROW_W:0] mem_rows;
  logic [1:0] in_range;
  logic checking;

  always_comb begin
    good = ~i_bank_defect & PRESENT;
    good_count = '0;
    for (int b = 0; b < MAX_BANKS; b++) begin
      good_count = good_count + (BANK_W + 1)'(good[b]);
    end
    mem_rows = (ROW_W + 1)'(good_count) << BANK_ROW_BITS;
    for (int p = 0; p < 2; p++) begin
      in_range[p] = ((ROW_W + 1)'(i_row[p]) < mem_rows);
    end
  end

  assign checking = settled_r && i_rst_n;

  a_good_bank :
  assert property (@(posedge i_clk) !checking || !in_range[0] || good[bank[0]]);
  a_one_to_one :
  assert property (@(posedge i_clk)
    !checking || !(&in_range) || (i_row[0] == i_row[1]) ||
    ({bank[0], bank_row[0]} != {bank[1], bank_row[1]}));
  a_line_whole :
  assert property (@(posedge i_clk)
    !checking || !(&in_range) || (i_row[0][ROW_W-1:1] != i_row[1][ROW_W-1:1]) ||
    ((bank[0] == bank[1]) && (bank_row[0][BANK_ROW_BITS-1:1] == bank_row[1][BANK_ROW_BITS-1:1])));
  a_interleave :
  assert property (@(posedge i_clk)
    !checking || !in_range[0] || (good != PRESENT) ||
    ((int'(bank[0]) == int'(i_row[0][ROW_W-1:1]) % NUM_BANKS) &&
     (bank_row[0] == BANK_ROW_BITS'({i_row[0][ROW_W-1:1] >> $clog2(NUM_BANKS), i_row[0][0]}))));

endmodule
