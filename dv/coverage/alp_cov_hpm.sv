module alp_cov_hpm (
    input logic        i_clk,
    input logic        i_rst_n,
    // bit 0 carries no event
    // verilator lint_off UNUSEDSIGNAL
    input logic [15:0] i_hpm_events
    // verilator lint_on UNUSEDSIGNAL
);
  // every event of the counters, in some thread
  c_hpm_load :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_hpm_events[1]);
  c_hpm_store :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_hpm_events[2]);
  c_hpm_atomic :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_hpm_events[3]);
  c_hpm_remote :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_hpm_events[4]);
  c_hpm_miss :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_hpm_events[5]);
  c_hpm_stall_load :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_hpm_events[6]);
  c_hpm_stall_fpu :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_hpm_events[7]);
  c_hpm_mem_wait :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_hpm_events[8]);
  c_hpm_fetch_empty :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_hpm_events[9]);
  c_hpm_taken :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_hpm_events[10]);
  c_hpm_trap :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_hpm_events[11]);
  c_hpm_wfi :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_hpm_events[12]);
  c_hpm_order :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_hpm_events[13]);
  c_hpm_fp :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_hpm_events[14]);
  c_hpm_muldiv :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_hpm_events[15]);
  // a load answer with the missed bit beside a retiring load, and a miss together with a stall
  c_hpm_miss_and_load :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_hpm_events[5] && i_hpm_events[1]);
  c_hpm_miss_and_stall :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_hpm_events[5] && i_hpm_events[6]);
endmodule
