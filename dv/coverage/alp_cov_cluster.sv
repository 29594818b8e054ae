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
    input logic                    i_tick,
    input logic                    i_lite_aw_fire,
    input logic [ LITE_ADDR_W-1:0] i_lite_awaddr,
    input logic                    i_lite_w_fire,
    input logic [            31:0] i_lite_wdata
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

  // sub-word accesses by position in the word
  logic [7:0] load_b_at;
  logic [3:0] load_h_at;
  logic [7:0] store_b_at;
  logic [3:0] store_h_at;
  logic partition_raise;
  logic partition_lower;

  always_comb begin
    load_b_at = '0;
    load_h_at = '0;
    store_b_at = '0;
    store_h_at = '0;
    partition_raise = 1'b0;
    partition_lower = 1'b0;
    for (int t = 0; t < NUM_THREADS; t++) begin
      if (accepted[t] && i_req[t].op == MOP_LOAD && i_req[t].size == SIZE_B)
        load_b_at[i_req[t].addr[2:0]] = 1'b1;
      if (accepted[t] && i_req[t].op == MOP_LOAD && i_req[t].size == SIZE_H)
        load_h_at[i_req[t].addr[2:1]] = 1'b1;
      if (accepted[t] && i_req[t].op == MOP_STORE && i_req[t].size == SIZE_B)
        store_b_at[i_req[t].addr[2:0]] = 1'b1;
      if (accepted[t] && i_req[t].op == MOP_STORE && i_req[t].size == SIZE_H)
        store_h_at[i_req[t].addr[2:1]] = 1'b1;
      if (accepted[t] && i_req[t].op == MOP_STORE && i_req[t].space == SPACE_SLICE_REG &&
          i_req[t].addr[SLICE_REG_OFFSET_W-1:0] == '0) begin
        if (i_req[t].wdata[2:0] != 3'd0) partition_raise = 1'b1;
        else partition_lower = 1'b1;
      end
    end
  end

  // the last accepted request of each thread, for the kill in the cycle after it
  logic [NUM_THREADS-1:0] store_other_slice;
  logic [NUM_THREADS-1:0] store_ctrl;
  logic [NUM_THREADS-1:0] store_other_slice_r;
  logic [NUM_THREADS-1:0] store_ctrl_r;
  logic kill_store_other_slice;
  logic kill_store_ctrl;

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      store_other_slice[t] = i_req[t].op == MOP_STORE && i_req[t].space == SPACE_MEM &&
          home_slice(i_req[t].addr[PTAG_LSB+:PTAG_W], i_req[t].addr[OFFSET_W-1:6], QID_W'(t / 4)) !=
          SLICE_W'(t / 4);
      store_ctrl[t] = i_req[t].op == MOP_STORE && i_req[t].space == SPACE_CTRL;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      store_other_slice_r <= '0;
      store_ctrl_r <= '0;
    end else begin
      for (int t = 0; t < NUM_THREADS; t++) begin
        if (accepted[t]) begin
          store_other_slice_r[t] <= store_other_slice[t];
          store_ctrl_r[t] <= store_ctrl[t];
        end
      end
    end
  end

  assign kill_store_other_slice = |(i_req_kill & store_other_slice_r);
  assign kill_store_ctrl = |(i_req_kill & store_ctrl_r);

  // BAR_SCOPE as the host writes it
  logic aw_held_r;
  logic w_held_r;
  logic [LITE_ADDR_W-1:0] aw_addr_r;
  logic [31:0] w_data_r;
  logic [NUM_BARRIERS-1:0] bar_scope_r;
  logic lite_write_done;
  logic [LITE_ADDR_W-1:0] lite_write_addr;
  logic [31:0] lite_write_data;

  assign lite_write_done = (aw_held_r || i_lite_aw_fire) && (w_held_r || i_lite_w_fire);
  assign lite_write_addr = aw_held_r ? aw_addr_r : i_lite_awaddr;
  assign lite_write_data = w_held_r ? w_data_r : i_lite_wdata;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_held_r <= 1'b0;
      w_held_r <= 1'b0;
      aw_addr_r <= '0;
      w_data_r <= '0;
      bar_scope_r <= '0;
    end else begin
      if (lite_write_done) begin
        aw_held_r <= 1'b0;
        w_held_r <= 1'b0;
        if (!lite_write_addr[LITE_WINDOW_BIT] && lite_write_addr[11:0] == REG_BAR_SCOPE)
          bar_scope_r <= lite_write_data[NUM_BARRIERS-1:0];
      end else begin
        if (i_lite_aw_fire) begin
          aw_held_r <= 1'b1;
          aw_addr_r <= i_lite_awaddr;
        end
        if (i_lite_w_fire) begin
          w_held_r <= 1'b1;
          w_data_r <= i_lite_wdata;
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
  c_kill_store_other_slice :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) kill_store_other_slice);
  c_kill_store_ctrl :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) kill_store_ctrl);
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
  // sub-word positions
  c_load_b_at0 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) load_b_at[0]);
  c_load_b_at1 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) load_b_at[1]);
  c_load_b_at2 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) load_b_at[2]);
  c_load_b_at3 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) load_b_at[3]);
  c_load_b_at4 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) load_b_at[4]);
  c_load_b_at5 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) load_b_at[5]);
  c_load_b_at6 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) load_b_at[6]);
  c_load_b_at7 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) load_b_at[7]);
  c_load_h_at0 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) load_h_at[0]);
  c_load_h_at2 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) load_h_at[1]);
  c_load_h_at4 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) load_h_at[2]);
  c_load_h_at6 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) load_h_at[3]);
  c_store_b_at0 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) store_b_at[0]);
  c_store_b_at1 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) store_b_at[1]);
  c_store_b_at2 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) store_b_at[2]);
  c_store_b_at3 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) store_b_at[3]);
  c_store_b_at4 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) store_b_at[4]);
  c_store_b_at5 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) store_b_at[5]);
  c_store_b_at6 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) store_b_at[6]);
  c_store_b_at7 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) store_b_at[7]);
  c_store_h_at0 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) store_h_at[0]);
  c_store_h_at2 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) store_h_at[1]);
  c_store_h_at4 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) store_h_at[2]);
  c_store_h_at6 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) store_h_at[3]);
  c_partition_raise :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) partition_raise);
  c_partition_lower :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) partition_lower);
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

  // releases of barriers that use the global OR
  c_bar0_scoped_release :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    bar_scope_r[0] && i_cluster_or[0] ##1 !i_cluster_or[0]);
  c_bar1_scoped_release :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    bar_scope_r[1] && i_cluster_or[2] ##1 !i_cluster_or[2]);
  c_bar2_scoped_release :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    bar_scope_r[2] && i_cluster_or[4] ##1 !i_cluster_or[4]);
  c_bar3_scoped_release :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    bar_scope_r[3] && i_cluster_or[6] ##1 !i_cluster_or[6]);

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
