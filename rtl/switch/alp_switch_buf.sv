module alp_switch_buf #(
  parameter  int unsigned WIDTH = 8,
  parameter  int unsigned DEPTH = 2,
  localparam int unsigned CNT_W = $clog2(DEPTH + 1)
) (
  input logic i_clk,
  input logic i_rst_n,

  input  logic             i_push,
  input  logic [WIDTH-1:0] i_data,

  output logic             o_valid,
  output logic [WIDTH-1:0] o_data,
  input  logic             i_pop,

  output logic             o_full,
  output logic [CNT_W-1:0] o_count
);

  // entries shift toward 0, so the head always comes straight from a flop
  logic [DEPTH-1:0][WIDTH-1:0] entry_r;
  logic [CNT_W-1:0] count_r;
  logic [CNT_W-1:0] slot;

  assign o_valid = (count_r != '0);
  assign o_data = entry_r[0];
  assign o_full = (count_r == CNT_W'(DEPTH));
  assign o_count = count_r;
  assign slot = count_r - CNT_W'(i_pop);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
    end else begin
      count_r <= count_r + CNT_W'(i_push) - CNT_W'(i_pop);
    end
  end

  // storage is not reset
  always_ff @(posedge i_clk) begin
    for (int i = 0; i < DEPTH; i++) begin
      if (i_push && (slot == CNT_W'(i))) begin
        entry_r[i] <= i_data;
      end else if (i_pop && (i + 1 < DEPTH)) begin
        entry_r[i] <= entry_r[(i+1)%DEPTH];
      end
    end
  end

  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> !o_full || i_pop);
  a_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> o_valid);
  a_head_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid && !i_pop |=> o_valid && $stable(
      o_data
  ));

endmodule
