module alp_reset_pipe #(
  parameter int unsigned LEAVES = 1
) (
  input  logic              i_clk,
  input  logic              i_rst_n,
  output logic [LEAVES-1:0] o_rst_n
);

  // port to root
  logic root_r;

  always_ff @(posedge i_clk) begin
    root_r <= i_rst_n;
  end

  // One register per leaf, each driving only its own unit. The leaves hold equal values, so
  // they are kept apart to stop synthesis from merging them into one net across the die.
  for (genvar l = 0; l < LEAVES; l++) begin : g_leaf
    (* keep *) logic leaf_r;

    always_ff @(posedge i_clk) begin
      leaf_r <= root_r;
    end

    assign o_rst_n[l] = leaf_r;
  end

  // the leaves hold power-up values until the port's reset has passed the root
  a_leaves_agree :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_rst_n == '0) || (o_rst_n == '1));

endmodule
