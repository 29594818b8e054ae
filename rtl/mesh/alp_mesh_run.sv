module alp_mesh_run
  import alp_pkg::*;
(
  input logic i_clk,
  // mesh fabric reset, which takes a reset of both ports
  input logic i_rst_n,
  input logic i_cluster_rst_n,

  // heads of this cluster's requests and line writes entering the router
  input logic             i_sent_valid,
  input logic [RUN_W-1:0] i_sent_run,

  // answers reaching the interface with good return parity and the own cluster as source
  input logic             i_answered_valid,
  input logic [RUN_W-1:0] i_answered_run,

  output logic                    o_run_valid,
  output logic [     RUN_W-1:0]   o_run,
  // runs that owe no answer, before the answers of this cycle
  output logic [(1<<RUN_W)-1:0] o_run_idle
);

  // Sized for the most answers a cluster can owe: four load slots and 16 store epochs of 63
  // remote stores for every thread, and the block engine's line slots.
  localparam int unsigned STORE_EPOCHS = 16;
  localparam int unsigned EPOCH_STORES = 63;
  localparam int unsigned OWED_MAX = MAX_THREADS * (LOAD_SLOTS + STORE_EPOCHS * EPOCH_STORES)
      + BLK_LINES;
  localparam int unsigned COUNT_W = $clog2(OWED_MAX + 1);
  localparam int unsigned RUNS = 1 << RUN_W;

  logic [RUNS-1:0][COUNT_W-1:0] count_r;
  logic [RUNS-1:0] zero_r;
  logic [RUNS-1:0] one_r;
  logic [RUN_W-1:0] run_r;
  logic valid_r;
  logic in_reset_r;

  logic [RUNS-1:0] inc;
  logic [RUNS-1:0] dec;
  logic [RUNS-1:0][COUNT_W-1:0] count_nxt;
  logic [RUNS-1:0] zero_nxt;
  logic reset_start;
  logic choose;
  logic found;
  logic [RUN_W-1:0] pick;

  // counts, with the answers of this cycle taken first
  always_comb begin
    for (int r = 0; r < RUNS; r++) begin
      inc[r] = i_sent_valid && (i_sent_run == RUN_W'(r));
      dec[r] = i_answered_valid && (i_answered_run == RUN_W'(r)) && !zero_r[r];
      count_nxt[r] = count_r[r] + COUNT_W'(inc[r]) - COUNT_W'(dec[r]);
      // from the flags, to keep the adders off the choice of the run
      zero_nxt[r] = (inc[r] == dec[r]) ? zero_r[r] : (dec[r] && one_r[r]);
    end
  end

  // first run from the current one, counting up, that owes no answer
  always_comb begin
    found = 1'b0;
    pick  = run_r;
    for (int i = RUNS - 1; i >= 0; i--) begin
      if (zero_nxt[RUN_W'(run_r+RUN_W'(i))]) begin
        found = 1'b1;
        pick  = RUN_W'(run_r + RUN_W'(i));
      end
    end
  end

  assign reset_start = !i_cluster_rst_n && !in_reset_r;
  assign choose = reset_start || !valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
      zero_r <= '1;
      one_r <= '0;
      run_r <= '0;
      valid_r <= 1'b1;
      in_reset_r <= 1'b1;
    end else begin
      count_r <= count_nxt;
      zero_r <= zero_nxt;
      for (int r = 0; r < RUNS; r++) begin
        one_r[r] <= (count_nxt[r] == COUNT_W'(1));
      end
      in_reset_r <= !i_cluster_rst_n;
      if (choose) begin
        valid_r <= found;
        run_r   <= pick;
      end
    end
  end

  assign o_run_valid = valid_r;
  assign o_run = run_r;
  assign o_run_idle = zero_r;

  for (genvar r = 0; r < RUNS; r++) begin : g_checks
    a_zero_flag :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) zero_r[r] == (count_r[r] == '0));
    a_one_flag :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      one_r[r] == (count_r[r] == COUNT_W'(1)));
    a_count_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r[r] <= COUNT_W'(OWED_MAX));
  end

  a_sent_on_run :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_sent_valid |-> valid_r && (i_sent_run == run_r));
  a_new_run_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) choose && found |=> zero_r[run_r]);
  a_run_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !choose |=> $stable(run_r) && valid_r);

endmodule
