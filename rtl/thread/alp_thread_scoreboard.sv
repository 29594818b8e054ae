module alp_thread_scoreboard
  import alp_pkg::*;
  import alp_thread_pkg::*;
#(
  parameter int unsigned QUERIES = 4
) (
  input logic i_clk,
  input logic i_rst_n,

  input logic              i_set,
  input logic [       4:0] i_set_rd,
  input logic              i_set_fp,
  input logic [LATE_W-1:0] i_set_src,

  input logic       i_clear,
  input logic [4:0] i_clear_rd,
  input logic       i_clear_fp,

  input  logic [QUERIES-1:0][       4:0] i_query_reg,
  input  logic [QUERIES-1:0]             i_query_fp,
  output logic [QUERIES-1:0]             o_pending,
  output logic [QUERIES-1:0][LATE_W-1:0] o_src
);

  localparam int unsigned ENTRIES = 64;

  logic [ENTRIES-1:0] pending_r;
  logic [ENTRIES-1:0][LATE_W-1:0] src_r;
  logic [5:0] set_index;
  logic [5:0] clear_index;

  assign set_index   = {i_set_fp, i_set_rd};
  assign clear_index = {i_clear_fp, i_clear_rd};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_r <= '0;
      src_r <= '0;
    end else begin
      if (i_clear) begin
        pending_r[clear_index] <= 1'b0;
      end
      if (i_set) begin
        pending_r[set_index] <= 1'b1;
        src_r[set_index] <= i_set_src;
      end
    end
  end

  always_comb begin
    for (int q = 0; q < QUERIES; q++) begin
      o_pending[q] = pending_r[{i_query_fp[q], i_query_reg[q]}];
      o_src[q] = src_r[{i_query_fp[q], i_query_reg[q]}];
    end
  end

  // one writer at a time per register
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_set |-> !pending_r[set_index]);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   !(i_set && i_clear && (set_index == clear_index)));

endmodule
