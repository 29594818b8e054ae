module alp_thread_lsu
  import alp_pkg::*;
  import alp_thread_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,

  input logic      [CLUSTER_W-1:0] i_cluster_id,
  input tid_t                      i_thread_id,
  input mem_size_t                 i_mem_size,
  input subst_t                    i_slice_subst,
  input logic                      i_clear,

  input logic             i_priv_m,
  input logic [7:0][ 7:0] i_pmp_cfg,
  input logic [7:0][29:0] i_pmp_addr,

  // memory instruction in MEM
  input  mop_e                i_op,
  input  amo_e                i_amo,
  input  size_e               i_size,
  input  logic                i_aq,
  input  logic                i_rl,
  input  logic  [   XLEN-1:0] i_addr,
  input  logic  [SLICE_W-1:0] i_hash,
  input  logic  [   XLEN-1:0] i_wdata,
  input  logic                i_wpoison,
  input  logic                i_go,
  output logic                o_stall,
  output logic                o_fault,
  output logic  [        5:0] o_cause,
  output logic                o_pmp_fault,
  output logic                o_sc_fail,
  output logic                o_noop,
  output logic                o_drained,

  // load slots
  input  logic [LOAD_SLOTS-1:0] i_slot_free,
  input  logic [LOAD_SLOTS-1:0] i_slot_busy,
  input  logic                  i_slots_lost,
  input  logic [     GEN_W-1:0] i_alloc_gen,
  output logic                  o_alloc,
  output logic [    SLOT_W-1:0] o_alloc_slot,
  output logic                  o_alloc_remote,

  output logic  o_req_valid,
  output creq_t o_req,
  output tgt_t  o_req_tgt,
  input  logic  i_req_ready,
  output logic  o_req_kill,

  // only acknowledgments are seen here
  // verilator lint_off UNUSEDSIGNAL
  input  logic  i_lrsp_valid,
  input  crsp_t i_lrsp,
  input  logic  i_rsp_valid,
  input  crsp_t i_rsp,
  // verilator lint_on UNUSEDSIGNAL
  input  logic  i_tick,
  output logic  o_store_err,
  output logic  o_ack_stale_local,
  output logic  o_ack_stale_switch,

  // an access held in MEM by .rl or behind .aq
  output logic o_order_wait
);

  localparam int unsigned COUNT_W = 6;
  localparam int unsigned STORE_TICKS = 3;

  logic [QID_W-1:0] own_quad;
  logic [31:0] addr;
  ptag_t tag;
  logic hi_ok;
  logic is_local;
  logic is_remote;
  logic is_own_remote;
  logic is_scratch;
  logic is_own_scratch;
  logic is_slice_reg;
  logic is_ctrl;
  logic mem_like;
  logic [SLICE_W-1:0] home;
  logic [SLICE_W-1:0] window_slice;
  logic window_enabled;
  logic map_fault;
  logic lost_fault;
  logic misaligned;
  logic is_load_type;
  logic is_store_type;
  logic is_atomic;
  logic is_cbo;
  logic needs_slot;
  logic to_mesh;
  logic send;
  logic send_remote;
  logic send_local;
  logic pmp_read;
  logic pmp_write;
  logic pmp_fault;
  space_e space;
  tgt_t tgt;
  creq_t req;

  logic launch_valid_r;
  logic launch_fault_r;
  creq_t launch_req_r;
  tgt_t launch_tgt_r;
  logic direct_valid;
  logic handshake_direct;
  logic kill_r;
  logic last_remote_r;
  logic last_local_r;
  logic last_fault_r;

  // remote stores, counted by epoch
  logic [COUNT_W-1:0] count_r;
  logic [COUNT_W-1:0] count_sum;
  logic [STORE_EPOCH_W-1:0] epoch_r;
  logic stores_lost_r;
  logic [1:0] store_ticks_r;
  logic store_expire_r;
  logic [1:0] acks;
  logic lrsp_counted;
  logic rsp_counted;
  logic lrsp_ack;
  logic rsp_ack;
  logic lrsp_remote;
  logic rsp_remote;
  logic [STORE_EPOCH_W-1:0] lrsp_epoch;
  logic [STORE_EPOCH_W-1:0] rsp_epoch;

  // acknowledgments that expired epochs still owe
  logic [STORE_EPOCHS-1:0][COUNT_W-1:0] owed_r;
  logic [STORE_EPOCHS-1:0][COUNT_W-1:0] owed_nxt;
  logic [STORE_EPOCHS-1:0] owed_any;
  logic [STORE_EPOCHS-1:0][1:0] paid;
  logic [STORE_EPOCHS-1:0] closed;
  logic [STORE_EPOCHS-1:0] open_above;
  logic free_found;
  logic [STORE_EPOCH_W-1:0] free_epoch;
  logic free_found_r;
  logic [STORE_EPOCH_W-1:0] free_epoch_r;

  // stores to the own cluster
  logic [COUNT_W-1:0] local_count_r;
  logic [1:0] local_acks;
  logic stores_idle;

  logic resv_valid_r;
  logic [31:0] resv_addr_r;
  logic aq_valid_r;
  logic [SLOT_W-1:0] aq_slot_r;

  assign own_quad = i_thread_id[TID_W-1:2];
  assign addr = i_addr[31:0];
  assign tag = addr[PTAG_LSB+:PTAG_W];

  assign is_load_type = (i_op == MOP_LOAD) || (i_op == MOP_LR);
  assign is_cbo = (i_op == MOP_CBO_CLEAN) || (i_op == MOP_CBO_FLUSH) || (i_op == MOP_CBO_INVAL);
  assign is_store_type = (i_op == MOP_STORE) || is_cbo;
  assign is_atomic = (i_op == MOP_LR) || (i_op == MOP_SC) || (i_op == MOP_AMO);
  assign needs_slot = !is_store_type;

  // address map
  assign hi_ok = (i_addr[XLEN-1:32] == '0);
  assign is_local = (addr & LOCAL_MASK) == LOCAL_BASE;
  assign is_remote = (addr & REMOTE_MASK) == REMOTE_BASE;
  assign is_own_remote = is_remote && (addr[CLUSTER_LSB+:CLUSTER_W] == i_cluster_id);
  assign is_scratch = (addr & SCRATCH_MASK) == SCRATCH_BASE;
  assign is_own_scratch = (addr & OWN_SCRATCH_MASK) == OWN_SCRATCH_BASE;
  assign is_slice_reg = (addr & SLICE_REG_MASK) == SLICE_REG_BASE;
  assign is_ctrl = (addr & CTRL_MASK) == CTRL_BASE;
  assign mem_like = is_local || is_own_remote;

  always_comb begin
    unique casez (tag)
      5'b00000: home = own_quad;
      5'b00001: home = i_hash;
      5'b0001?: home = {tag[0], i_hash[1:0]};
      5'b001??: home = {tag[1:0], i_hash[0]};
      default:  home = tag[2:0];
    endcase
  end

  always_comb begin
    if (is_own_scratch) begin
      window_slice = own_quad;
    end else if (is_scratch) begin
      window_slice = addr[SCRATCH_OFFSET_W+:SLICE_W];
    end else begin
      window_slice = addr[SLICE_REG_OFFSET_W+:SLICE_W];
    end
    window_enabled = (i_slice_subst[window_slice] == window_slice);
  end

  always_comb begin
    space = SPACE_MEM;
    tgt = {1'b0, i_slice_subst[home]};
    map_fault = !hi_ok;
    o_noop = 1'b0;
    if (mem_like) begin
      map_fault = map_fault || ptag_reserved(tag) || ({1'b0, addr[OFFSET_W-1:0]} >= i_mem_size);
    end else if (is_remote) begin
      space = SPACE_REMOTE;
      tgt = TGT_MESH;
      map_fault = map_fault || ptag_reserved(tag) || (tag == PTAG_PRIVATE);
      o_noop = is_cbo;
    end else if (is_scratch || is_own_scratch) begin
      space = SPACE_SCRATCH;
      tgt = {1'b0, window_slice};
      map_fault = map_fault || !window_enabled;
      o_noop = is_cbo;
    end else if (is_slice_reg) begin
      space = SPACE_SLICE_REG;
      tgt = {1'b0, window_slice};
      map_fault = map_fault || !window_enabled || is_atomic;
      o_noop = is_cbo;
    end else if (is_ctrl) begin
      space = SPACE_CTRL;
      tgt = TGT_CTRL;
      map_fault = map_fault || ((i_size != SIZE_W) && !is_cbo) || is_atomic;
      o_noop = is_cbo;
    end else begin
      map_fault = 1'b1;
    end
  end

  always_comb begin
    unique case (i_size)
      SIZE_B:  misaligned = 1'b0;
      SIZE_H:  misaligned = addr[0];
      SIZE_W:  misaligned = addr[1:0] != 2'd0;
      default: misaligned = addr[2:0] != 3'd0;
    endcase
    misaligned = misaligned && !is_cbo;
  end

  // With every slot out of use, or every store epoch owed, the access faults instead of
  // waiting for answers that may never come. Only stores to another cluster need an epoch.
  assign to_mesh = (tgt == TGT_MESH);
  assign lost_fault = needs_slot ? i_slots_lost : (stores_lost_r && to_mesh && !o_noop);
  assign o_fault = misaligned || map_fault || lost_fault;
  always_comb begin
    if (misaligned) begin
      o_cause = is_load_type ? CAUSE_LOAD_MISALIGNED : CAUSE_STORE_MISALIGNED;
    end else begin
      o_cause = is_load_type ? CAUSE_LOAD_FAULT : CAUSE_STORE_FAULT;
    end
  end

  // PMP runs beside the launch; its registered result cancels the request
  assign pmp_read = is_load_type || (i_op == MOP_AMO) || (i_op == MOP_CBO_CLEAN)
                 || (i_op == MOP_CBO_FLUSH);
  assign pmp_write = !is_load_type && (i_op != MOP_CBO_CLEAN) && (i_op != MOP_CBO_FLUSH);

  alp_pmp u_pmp (
    .i_cfg        (i_pmp_cfg),
    .i_addr       (i_pmp_addr),
    .i_priv_m     (i_priv_m),
    .i_access_addr(addr),
    .i_read       (pmp_read),
    .i_write      (pmp_write),
    .i_exec       (1'b0),
    .o_fault      (pmp_fault)
  );

  assign o_pmp_fault = pmp_fault;

  // reservation and local SC failure
  assign o_sc_fail = (i_op == MOP_SC) && !(resv_valid_r && (resv_addr_r == addr));
  assign send = i_go && !o_sc_fail && !o_noop;
  assign send_remote = send && is_store_type && to_mesh;
  assign send_local = send && is_store_type && !to_mesh;

  // waits, all from flops
  always_comb begin
    o_stall = launch_valid_r || store_expire_r;
    if (needs_slot && (i_slot_free == '0)) begin
      o_stall = 1'b1;
    end
    if (is_store_type && ((count_r == '1) || (local_count_r == '1))) begin
      o_stall = 1'b1;
    end
    if (aq_valid_r && i_slot_busy[aq_slot_r]) begin
      o_stall = 1'b1;
    end
    if (i_rl && ((i_slot_busy != '0) || !stores_idle)) begin
      o_stall = 1'b1;
    end
  end

  assign stores_idle = (count_r == '0) && (local_count_r == '0);

  assign o_order_wait = (aq_valid_r && i_slot_busy[aq_slot_r])
                     || (i_rl && ((i_slot_busy != '0) || !stores_idle));

  assign o_drained = !launch_valid_r && (i_slot_busy == '0) && stores_idle;

  always_comb begin
    o_alloc_slot = '0;
    for (int s = LOAD_SLOTS - 1; s >= 0; s--) begin
      if (i_slot_free[s]) begin
        o_alloc_slot = SLOT_W'(s);
      end
    end
  end

  assign o_alloc = send && needs_slot;
  assign o_alloc_remote = (tgt == TGT_MESH);

  always_comb begin
    req.op = i_op;
    req.amo = i_amo;
    req.size = i_size;
    req.space = space;
    req.addr = addr;
    req.wdata = i_wdata;
    req.wpoison = i_wpoison;
    req.src.mesh = 1'b0;
    req.src.cluster = '0;
    req.src.id = i_thread_id;
    req.slot = needs_slot ? o_alloc_slot : epoch_r[STORE_EPOCH_W-1:EPOCH_W];
    if (needs_slot) begin
      req.gen = i_alloc_gen;
    end else begin
      req.gen = to_mesh ? GEN_STORE_REMOTE : GEN_STORE_LOCAL;
    end
    req.epoch = epoch_r[EPOCH_W-1:0];
  end

  // launch: direct, or from the launch register after a lost arbitration
  assign direct_valid = send && !launch_valid_r;
  assign o_req_valid = launch_valid_r ? !launch_fault_r : direct_valid;
  assign o_req = launch_valid_r ? launch_req_r : req;
  assign o_req_tgt = launch_valid_r ? launch_tgt_r : tgt;
  assign handshake_direct = direct_valid && i_req_ready;
  assign o_req_kill = kill_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      launch_valid_r <= 1'b0;
      launch_fault_r <= 1'b0;
      kill_r <= 1'b0;
      last_remote_r <= 1'b0;
      last_local_r <= 1'b0;
      last_fault_r <= 1'b0;
    end else begin
      kill_r <= handshake_direct && pmp_fault;
      last_remote_r <= send_remote;
      last_local_r <= send_local;
      last_fault_r <= send && pmp_fault;
      if (launch_valid_r) begin
        if (launch_fault_r || i_req_ready) begin
          launch_valid_r <= 1'b0;
        end
      end else if (direct_valid && !i_req_ready) begin
        launch_valid_r <= 1'b1;
        launch_fault_r <= pmp_fault;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!launch_valid_r && direct_valid) begin
      launch_req_r <= req;
      launch_tgt_r <= tgt;
    end
  end

  // Store acknowledgments. A remote one of the current epoch is counted, and every other
  // remote one is dropped. Local ones are always counted.
  assign lrsp_ack = i_lrsp_valid && i_lrsp.ack;
  assign rsp_ack = i_rsp_valid && i_rsp.ack;
  assign lrsp_remote = lrsp_ack && (i_lrsp.gen == GEN_STORE_REMOTE);
  assign rsp_remote = rsp_ack && (i_rsp.gen == GEN_STORE_REMOTE);
  assign lrsp_epoch = {i_lrsp.slot, i_lrsp.epoch};
  assign rsp_epoch = {i_rsp.slot, i_rsp.epoch};
  assign lrsp_counted = lrsp_remote && !stores_lost_r && (lrsp_epoch == epoch_r);
  assign rsp_counted = rsp_remote && !stores_lost_r && (rsp_epoch == epoch_r);
  assign acks = {1'b0, lrsp_counted} + {1'b0, rsp_counted};
  assign local_acks = {1'b0, lrsp_ack && !lrsp_remote} + {1'b0, rsp_ack && !rsp_remote};
  assign o_store_err = store_expire_r
                    || (lrsp_ack && (lrsp_counted || !lrsp_remote) && i_lrsp.err)
                    || (rsp_ack && (rsp_counted || !rsp_remote) && i_rsp.err);
  assign o_ack_stale_local = lrsp_remote && !lrsp_counted;
  assign o_ack_stale_switch = rsp_remote && !rsp_counted;

  assign count_sum = count_r + COUNT_W'(send_remote) - COUNT_W'(acks)
                   - COUNT_W'(last_remote_r && last_fault_r);

  // Dropped acknowledgments of an owed epoch pay off its debt. An expiry leaves its count,
  // less the acknowledgments absorbed in the same cycle, owed to the expiring epoch.
  always_comb begin
    for (int e = 0; e < STORE_EPOCHS; e++) begin
      owed_any[e] = (owed_r[e] != '0);
      paid[e] = 2'(lrsp_remote && owed_any[e] && (lrsp_epoch == STORE_EPOCH_W'(e)))
              + 2'(rsp_remote && owed_any[e] && (rsp_epoch == STORE_EPOCH_W'(e)));
      owed_nxt[e] = owed_r[e] - COUNT_W'(paid[e]);
    end
    if (store_expire_r) begin
      owed_nxt[epoch_r] = count_sum;
    end
  end

  // The next epoch after the current one, wrapping, that owes nothing. An expiry passes over
  // the current epoch, and with every epoch owed the current one may be taken back. The search
  // is registered. Its state is at most one cycle old when used, because two expiries, or an
  // expiry and a return from the lost state, are never in adjacent cycles, and an epoch that
  // drained in the last cycle is only found a cycle later.
  always_comb begin
    closed = owed_any;
    if (!stores_lost_r) begin
      closed[epoch_r] = 1'b1;
    end
    for (int e = 0; e < STORE_EPOCHS; e++) begin
      open_above[e] = !closed[e] && (STORE_EPOCH_W'(e) > epoch_r);
    end
    free_found = (closed != '1);
    free_epoch = '0;
    for (int e = STORE_EPOCHS - 1; e >= 0; e--) begin
      if ((open_above != '0) ? open_above[e] : !closed[e]) begin
        free_epoch = STORE_EPOCH_W'(e);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      free_found_r <= 1'b0;
    end else begin
      free_found_r <= free_found;
    end
  end

  always_ff @(posedge i_clk) begin
    free_epoch_r <= free_epoch;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
      epoch_r <= '0;
      stores_lost_r <= 1'b0;
      owed_r <= '0;
      store_ticks_r <= '0;
      store_expire_r <= 1'b0;
    end else begin
      logic [COUNT_W-1:0] count_nxt;
      count_nxt = count_sum;
      store_expire_r <= 1'b0;
      if (store_expire_r) begin
        // stores are held at MEM in this cycle, so nothing new carries the old epoch
        count_nxt = '0;
        if (free_found_r) begin
          epoch_r <= free_epoch_r;
        end else if (count_sum != '0) begin
          stores_lost_r <= 1'b1;
        end
      end else if (stores_lost_r && free_found_r) begin
        epoch_r <= free_epoch_r;
        stores_lost_r <= 1'b0;
      end
      count_r <= count_nxt;
      owed_r <= owed_nxt;

      if ((acks != '0) || (count_r == '0) || store_expire_r) begin
        store_ticks_r <= '0;
      end else if (i_tick) begin
        store_ticks_r <= store_ticks_r + 1'b1;
        if (store_ticks_r == 2'(STORE_TICKS - 1)) begin
          store_expire_r <= 1'b1;
        end
      end
    end
  end

  // Local stores are never timed out, because every target in the cluster answers.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      local_count_r <= '0;
    end else begin
      local_count_r <= local_count_r + COUNT_W'(send_local) - COUNT_W'(local_acks)
                     - COUNT_W'(last_local_r && last_fault_r);
    end
  end

  // LR reservation and acquire ordering
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      resv_valid_r <= 1'b0;
      resv_addr_r <= '0;
      aq_valid_r <= 1'b0;
      aq_slot_r <= '0;
    end else begin
      if (i_clear) begin
        resv_valid_r <= 1'b0;
      end else if (i_go && (i_op == MOP_LR) && !o_fault) begin
        resv_valid_r <= 1'b1;
        resv_addr_r  <= addr;
      end else if (i_go && (i_op == MOP_SC)) begin
        resv_valid_r <= 1'b0;
      end

      if (i_clear) begin
        aq_valid_r <= 1'b0;
      end else if (o_alloc && i_aq) begin
        aq_valid_r <= 1'b1;
        aq_slot_r  <= o_alloc_slot;
      end else if (aq_valid_r && !i_slot_busy[aq_slot_r]) begin
        aq_valid_r <= 1'b0;
      end
    end
  end

  // assertions
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_req_kill |-> $past(
      o_req_valid && i_req_ready
  ));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   launch_valid_r && !launch_fault_r && !i_req_ready |=> launch_valid_r);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   launch_valid_r && !launch_fault_r && !i_req_ready |=> $stable(
      o_req
  ));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (acks != '0) |-> ({1'b0, count_r} >= (COUNT_W + 1)'(acks)));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (local_acks != '0) |-> ({1'b0, local_count_r} >= (COUNT_W + 1)'(local_acks)));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_go |-> !o_stall && !o_fault);
  // nothing new carries the old epoch once the count is cleared
  assert property (@(posedge i_clk) disable iff (!i_rst_n) store_expire_r |-> !send);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) store_expire_r |=> (count_r == '0));
  // the counted epoch owes nothing, and without one nothing is counted
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !stores_lost_r |-> !owed_any[epoch_r]);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stores_lost_r |-> (count_r == '0));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stores_lost_r |-> !send_remote);
  // the registered search is never stale where it is used
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (store_expire_r || stores_lost_r) && free_found_r |->
                   !owed_any[free_epoch_r] && (stores_lost_r || (free_epoch_r != epoch_r)));
  for (genvar e = 0; e < STORE_EPOCHS; e++) begin : g_owed_check
    assert property (@(posedge i_clk) disable iff (!i_rst_n) owed_r[e] >= COUNT_W'(paid[e]));
  end

endmodule
