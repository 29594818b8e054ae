module alp_mem_remap_formal_sim
  import alp_pkg::*, alp_cfg_pkg::*;
#(
    parameter int unsigned CYCLES  = 4000,
    parameter bit          DEFECTS = 1'b0
);

  localparam logic [MAX_BANKS-1:0] PRESENT = MAX_BANKS'((1 << NUM_BANKS) - 1);

  logic                 clk;
  logic                 rst_n;
  logic [MAX_BANKS-1:0] defect;
  row_t [          1:0] row;

  alp_mem_remap_formal u_harness (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_bank_defect(defect),
      .i_row        (row)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // the defect map is held for the whole run; at least one present bank stays good
  function automatic logic [MAX_BANKS-1:0] draw_defects();
    logic [MAX_BANKS-1:0] map;
    do begin
      map = MAX_BANKS'($urandom);
    end while ((~map & PRESENT) == '0 || (map & PRESENT) == '0);
    return map;
  endfunction

  int unsigned span;

  initial begin
    rst_n  = 1'b0;
    defect = DEFECTS ? draw_defects() : ~PRESENT;
    row    = '0;
    span   = $countones(~defect & PRESENT) * BANK_ROWS;
    repeat (3) @(negedge clk);
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      rst_n  = ($urandom_range(0, 499) != 0);
      // a fifth of the rows fall past the end of memory
      row[0] = row_t'($urandom_range(0, span + span / 4 - 1));
      case ($urandom_range(
          0, 3
      ))
        0: row[1] = row[0];
        1: row[1] = row[0] ^ row_t'(1);
        default: row[1] = row_t'($urandom_range(0, span + span / 4 - 1));
      endcase
      @(negedge clk);
    end
    finish_run();
  end

  // exercise counts
  int unsigned n_good;
  int unsigned n_distinct;
  int unsigned n_line;
  int unsigned n_interleave;
  int unsigned n_outside;

  always @(posedge clk) begin
    if (u_harness.checking) begin
      if (u_harness.in_range[0]) n_good++;
      if (&u_harness.in_range && row[0] != row[1]) n_distinct++;
      if (&u_harness.in_range && row[0] != row[1] && row[0][ROW_W-1:1] == row[1][ROW_W-1:1]) begin
        n_line++;
      end
      if (u_harness.in_range[0] && u_harness.good == PRESENT) n_interleave++;
      if (!u_harness.in_range[0]) n_outside++;
    end
  end

  task automatic need(string name, int unsigned count);
    if (count == 0) $error("%s was never exercised", name);
    $display("  %s: %0d", name, count);
  endtask

  task automatic finish_run();
    $display("mem_remap %0d banks, defects %b, %0d cycles", NUM_BANKS, defect & PRESENT, CYCLES);
    need("a_good_bank", n_good);
    need("a_one_to_one", n_distinct);
    need("a_line_whole", n_line);
    // with every bank of the full build good, each row address is inside memory
    if (span < (1 << ROW_W)) need("rows past the end", n_outside);
    // the interleave only applies with every bank good
    if (!DEFECTS) need("a_interleave", n_interleave);
    if (n_good && n_distinct && n_line && (n_outside || span >= (1 << ROW_W)) &&
        (DEFECTS || n_interleave)) begin
      $display("PASS mem_remap_formal");
    end else begin
      $display("FAIL mem_remap_formal");
    end
    $finish;
  endtask

endmodule
