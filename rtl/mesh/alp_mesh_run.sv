module alp_mesh_run
  import alp_pkg::*;
(
  input logic i_clk,
  input logic i_axi_rst_n,
  input logic i_rst_n,

  output logic [RUN_W-1:0] o_run
);

  // Only a reset of both domains clears the run. A cluster reset alone starts a new run, so
  // answers to requests of the old one can be told apart from those of the new.
  logic power_up;
  logic [RUN_W-1:0] run_r;
  logic in_reset_r;

  assign power_up = !i_axi_rst_n && !i_rst_n;

  always_ff @(posedge i_clk) begin
    if (power_up) begin
      run_r <= '0;
      in_reset_r <= 1'b1;
    end else begin
      if (!i_rst_n && !in_reset_r) begin
        run_r <= run_r + 1'b1;
      end
      in_reset_r <= !i_rst_n;
    end
  end

  assign o_run = run_r;

  a_run_advances :
  assert property (@(posedge i_clk) disable iff (power_up)
    !i_rst_n && !in_reset_r |=> run_r == $past(
      run_r
  ) + 1'b1);
  a_run_held :
  assert property (@(posedge i_clk) disable iff (power_up) i_rst_n || in_reset_r |=> $stable(
      run_r
  ));

endmodule
