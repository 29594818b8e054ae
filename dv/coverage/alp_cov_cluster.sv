module alp_cov_cluster
  import alp_pkg::*, alp_cfg_pkg::*;
#(
    parameter int unsigned ERR_SOURCES = NUM_SLICES + NUM_ICACHES
) (
    input logic                    i_clk,
    input logic                    i_rst_n,
    input logic  [NUM_THREADS-1:0] i_req_valid,
    input creq_t [NUM_THREADS-1:0] i_req,
    input logic  [NUM_THREADS-1:0] i_req_ready,
    input logic  [NUM_THREADS-1:0] i_req_kill,
    input logic  [NUM_THREADS-1:0] i_lrsp_valid,
    input crsp_t [NUM_THREADS-1:0] i_lrsp,
    input logic  [NUM_THREADS-1:0] i_rsp_valid,
    input crsp_t [NUM_THREADS-1:0] i_rsp,
    input logic  [ NUM_SLICES-1:0] i_slice_req_valid,
    input logic  [ NUM_SLICES-1:0] i_slice_req_ready,
    input logic  [   NUM_MREQ-1:0] i_mreq_valid,
    input logic  [   NUM_MREQ-1:0] i_mreq_ready,
    input logic  [  NUM_BANKS-1:0] i_bank_rsp_valid,
    input logic  [  NUM_BANKS-1:0] i_bank_rsp_ack,
    input logic  [     MBAR_W-1:0] i_cluster_or,
    input logic  [ERR_SOURCES-1:0] i_err_corrected,
    input logic  [ERR_SOURCES-1:0] i_err_uncorrected,
    input logic  [ERR_SOURCES-1:0] i_err_tag,
    input logic                    i_mem_ready,
    input logic                    i_tick
);
  // accepted thread requests by kind
  logic [NUM_THREADS-1:0] accepted;
  logic [NUM_THREADS-1:0] accepted_ever_r;
  // indexed by the whole field, so that a code past the last enum value cannot write out of range
  // verilator lint_off UNUSEDSIGNAL
  logic [15:0] op_seen;
  logic [15:0] amo_seen;
  logic [7:0] space_seen;
  // verilator lint_on UNUSEDSIGNAL
  logic [3:0] load_size_seen;
  logic [3:0] store_size_seen;
  logic [4:0] class_seen;

  assign accepted = i_req_valid & i_req_ready;

  always_comb begin
    op_seen = '0;
    amo_seen = '0;
    space_seen = '0;
    load_size_seen = '0;
    store_size_seen = '0;
    class_seen = '0;
    for (int t = 0; t < NUM_THREADS; t++) begin
      if (accepted[t]) begin
        op_seen[i_req[t].op] = 1'b1;
        space_seen[i_req[t].space] = 1'b1;
        if (i_req[t].op == MOP_AMO) amo_seen[i_req[t].amo] = 1'b1;
        if (i_req[t].op == MOP_LOAD) load_size_seen[i_req[t].size] = 1'b1;
        if (i_req[t].op == MOP_STORE) store_size_seen[i_req[t].size] = 1'b1;
        if (i_req[t].space == SPACE_MEM) begin
          casez (i_req[t].addr[PTAG_LSB+:PTAG_W])
            5'b00000: class_seen[0] = 1'b1;
            5'b00001: class_seen[1] = 1'b1;
            5'b0001?: class_seen[2] = 1'b1;
            5'b001??: class_seen[3] = 1'b1;
            5'b01???: class_seen[4] = 1'b1;
            default:  ;
          endcase
        end
      end
    end
  end

  // every thread of the build has issued since reset
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) accepted_ever_r <= '0;
    else accepted_ever_r <= accepted_ever_r | accepted;
  end

  // responses with poison or error
  logic load_poison_seen;
  logic load_err_seen;
  logic ack_err_seen;
  logic late_load_seen;
  logic late_poison_seen;

  always_comb begin
    load_poison_seen = 1'b0;
    load_err_seen = 1'b0;
    ack_err_seen = 1'b0;
    late_load_seen = 1'b0;
    late_poison_seen = 1'b0;
    for (int t = 0; t < NUM_THREADS; t++) begin
      if (i_rsp_valid[t] && !i_rsp[t].ack && i_rsp[t].poison) load_poison_seen = 1'b1;
      if (i_rsp_valid[t] && !i_rsp[t].ack && i_rsp[t].err) load_err_seen = 1'b1;
      if (i_rsp_valid[t] && i_rsp[t].ack && i_rsp[t].err) ack_err_seen = 1'b1;
      if (i_lrsp_valid[t]) late_load_seen = 1'b1;
      if (i_lrsp_valid[t] && i_lrsp[t].poison) late_poison_seen = 1'b1;
    end
  end

  // slices, memory requesters and banks
  logic slice_backpressure;
  logic mreq_backpressure;
  logic [NUM_MREQ-1:0] mreq_ever_r;
  logic bank_read_seen;
  logic bank_ack_seen;

  assign slice_backpressure = |(i_slice_req_valid & ~i_slice_req_ready);
  assign mreq_backpressure = |(i_mreq_valid & ~i_mreq_ready);
  assign bank_read_seen = |(i_bank_rsp_valid & ~i_bank_rsp_ack);
  assign bank_ack_seen = |(i_bank_rsp_valid & i_bank_rsp_ack);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) mreq_ever_r <= '0;
    else mreq_ever_r <= mreq_ever_r | (i_mreq_valid & i_mreq_ready);
  end

  // Each statement stands alone, because the simulator merges the cover points of one
  // statement in a generate loop into a single point.
  // requests
  c_every_thread :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) &accepted_ever_r);
  c_kill :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) |i_req_kill);
  c_thread_stalled :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) |(i_req_valid & ~i_req_ready));
  c_op_load :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) op_seen[MOP_LOAD]);
  c_op_store :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) op_seen[MOP_STORE]);
  c_op_lr :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) op_seen[MOP_LR]);
  c_op_sc :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) op_seen[MOP_SC]);
  c_op_amo :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) op_seen[MOP_AMO]);
  c_op_cbo_clean :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) op_seen[MOP_CBO_CLEAN]);
  c_op_cbo_flush :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) op_seen[MOP_CBO_FLUSH]);
  c_op_cbo_inval :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) op_seen[MOP_CBO_INVAL]);
  c_amo_swap :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) amo_seen[AMO_SWAP]);
  c_amo_add :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) amo_seen[AMO_ADD]);
  c_amo_xor :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) amo_seen[AMO_XOR]);
  c_amo_and :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) amo_seen[AMO_AND]);
  c_amo_or :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) amo_seen[AMO_OR]);
  c_amo_min :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) amo_seen[AMO_MIN]);
  c_amo_max :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) amo_seen[AMO_MAX]);
  c_amo_minu :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) amo_seen[AMO_MINU]);
  c_amo_maxu :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) amo_seen[AMO_MAXU]);
  c_space_mem :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) space_seen[SPACE_MEM]);
  c_space_scratch :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) space_seen[SPACE_SCRATCH]);
  c_space_slice_reg :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) space_seen[SPACE_SLICE_REG]);
  c_space_ctrl :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) space_seen[SPACE_CTRL]);
  c_space_remote :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) space_seen[SPACE_REMOTE]);
  c_load_b :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) load_size_seen[SIZE_B]);
  c_load_h :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) load_size_seen[SIZE_H]);
  c_load_w :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) load_size_seen[SIZE_W]);
  c_load_d :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) load_size_seen[SIZE_D]);
  c_store_b :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) store_size_seen[SIZE_B]);
  c_store_h :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) store_size_seen[SIZE_H]);
  c_store_w :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) store_size_seen[SIZE_W]);
  c_store_d :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) store_size_seen[SIZE_D]);
  c_place_private :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) class_seen[0]);
  c_place_all :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) class_seen[1]);
  c_place_four :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) class_seen[2]);
  c_place_pair :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) class_seen[3]);
  c_place_slice :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) class_seen[4]);

  // responses
  c_load_poison :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) load_poison_seen);
  c_load_err :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) load_err_seen);
  c_ack_err :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) ack_err_seen);
  c_late_load :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) late_load_seen);
  c_late_poison :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) late_poison_seen);

  // slices and memory
  c_slice_backpressure :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) slice_backpressure);
  c_mreq_backpressure :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) mreq_backpressure);
  c_mreq_slices :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) &mreq_ever_r[NUM_SLICES-1:0]);
  c_mreq_icaches :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) &mreq_ever_r[NUM_SLICES+:NUM_ICACHES]);
  c_mreq_window :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) mreq_ever_r[MREQ_CTRL]);
  c_bank_read :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) bank_read_seen);
  c_bank_write_ack :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) bank_ack_seen);
  c_mem_ready :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) !i_mem_ready ##1 i_mem_ready);

  // barrier phases: an OR bit rises with the first arrival and falls on release
  c_bar0_current_rise :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) !i_cluster_or[0] ##1 i_cluster_or[0]);
  c_bar0_current_fall :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_cluster_or[0] ##1 !i_cluster_or[0]);
  c_bar0_next_rise :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) !i_cluster_or[1] ##1 i_cluster_or[1]);
  c_bar0_next_fall :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_cluster_or[1] ##1 !i_cluster_or[1]);
  c_bar1_current_rise :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) !i_cluster_or[2] ##1 i_cluster_or[2]);
  c_bar1_current_fall :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_cluster_or[2] ##1 !i_cluster_or[2]);
  c_bar1_next_rise :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) !i_cluster_or[3] ##1 i_cluster_or[3]);
  c_bar1_next_fall :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_cluster_or[3] ##1 !i_cluster_or[3]);
  c_bar2_current_rise :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) !i_cluster_or[4] ##1 i_cluster_or[4]);
  c_bar2_current_fall :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_cluster_or[4] ##1 !i_cluster_or[4]);
  c_bar2_next_rise :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) !i_cluster_or[5] ##1 i_cluster_or[5]);
  c_bar2_next_fall :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_cluster_or[5] ##1 !i_cluster_or[5]);
  c_bar3_current_rise :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) !i_cluster_or[6] ##1 i_cluster_or[6]);
  c_bar3_current_fall :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_cluster_or[6] ##1 !i_cluster_or[6]);
  c_bar3_next_rise :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) !i_cluster_or[7] ##1 i_cluster_or[7]);
  c_bar3_next_fall :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_cluster_or[7] ##1 !i_cluster_or[7]);

  // errors and the timeout tick
  c_err_corrected :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) |i_err_corrected);
  c_err_uncorrected :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) |i_err_uncorrected);
  c_err_tag :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) |i_err_tag);
  c_tick :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_tick);
endmodule
