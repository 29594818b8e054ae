module alp_cov_slice
  import alp_slice_pkg::*;
(
    input logic            i_clk,
    input logic            i_rst_n,
    input logic            i_rq_issue,
    input logic [RQ_W:0]   i_rq_inflight,
    input logic [RQ_W:0]   i_rq_count,
    input logic            i_rq_push,
    input logic            i_rq_pop,
    input logic            i_rq_fail,
    input logic            i_s2_valid,
    input logic            i_rq_stale,
    input logic            i_drained_hit
);
  // a pass that started on a full queue, and one in which a retry has succeeded
  logic pass_full_r;
  logic pass_popped_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pass_full_r   <= 1'b0;
      pass_popped_r <= 1'b0;
    end else begin
      if (i_rq_issue && (i_rq_inflight == '0)) begin
        pass_full_r   <= (i_rq_count == (RQ_W + 1)'(RQ_DEPTH));
        pass_popped_r <= 1'b0;
      end
      if (i_rq_pop) pass_popped_r <= 1'b1;
      if (i_rq_fail) pass_full_r <= 1'b0;
    end
  end

  // retries of the replay queue issued back to back
  c_rq_follower_issued :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_rq_issue && (i_rq_inflight != '0));
  c_rq_stale_dropped :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_s2_valid && i_rq_stale);
  c_rq_pass_empties_full_queue :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    pass_full_r && i_rq_pop && !i_rq_push && (i_rq_count == (RQ_W + 1)'(1)));
  // a retry fails behind one of its pass that succeeded, with another in flight behind it
  c_rq_fail_inside_pass :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rq_fail && pass_popped_r && (i_rq_inflight > (RQ_W + 1)'(1)));
  // a request hits its line in the cycle its MSHR is released
  c_mshr_drained_hit :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_drained_hit);
endmodule
