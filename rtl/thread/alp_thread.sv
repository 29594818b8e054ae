module alp_thread
  import alp_pkg::*;
  import alp_thread_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,

  // identity and cluster configuration (static while the thread runs)
  input logic      [CLUSTER_W-1:0] i_cluster_id,
  input tid_t                      i_thread_id,
  input mem_size_t                 i_mem_size,
  input subst_t                    i_slice_subst,

  // run control from the control block
  input  logic              i_start,
  input  logic              i_stop,
  input  logic [      31:0] i_boot_pc,
  output logic              o_running,
  output logic              o_stopped,
  input  logic              i_msip,
  input  logic              i_tick,
  input  logic              i_mbar_preset_valid,
  input  logic [MBAR_W-1:0] i_mbar_preset,

  // instruction fetch from the pair's I-cache
  output logic               o_fetch_valid,
  output row_t               o_fetch_addr,
  input  logic               i_fetch_ready,
  input  logic               i_fetch_rsp_valid,
  input  logic [FETCH_W-1:0] i_fetch_rsp_data,
  input  logic               i_fetch_rsp_err,
  output logic               o_icache_inval,

  // memory requests to the cache switch
  output logic  o_req_valid,
  output creq_t o_req,
  output tgt_t  o_req_tgt,
  input  logic  i_req_ready,
  output logic  o_req_kill,

  // responses: own slice direct, and through the switch
  input logic  i_lrsp_valid,
  input crsp_t i_lrsp,
  input logic  i_rsp_valid,
  input crsp_t i_rsp,

  // quad FPU
  output logic  o_fpu_req_valid,
  output freq_t o_fpu_req,
  input  logic  i_fpu_req_ready,
  input  logic  i_fpu_rsp_valid,
  input  frsp_t i_fpu_rsp,
  output logic  o_fpu_rsp_ready,

  // barrier
  output logic [MBAR_W-1:0] o_mbar,
  input  logic [MBAR_W-1:0] i_mbar_view,

  // a response dropped because its slot, generation or epoch is stale
  output logic o_rsp_stale,

  // trace events, registered after WB, and the trace unit's issue hold
  output trc_evt_t o_trace_evt,
  input  logic     i_trace_hold
);

  localparam int unsigned OPNDS = 3;
  localparam int unsigned FPU_COUNT_W = 4;
  // operand sources in EX: register read, MEM result, WB result, four slots, FPU register
  localparam int unsigned SOURCES = 3 + LATE_SRCS;
  localparam int unsigned SOURCE_LATE = 3;

  typedef enum logic [1:0] {
    RUN_STOPPED  = 2'd0,
    RUN_ACTIVE   = 2'd1,
    RUN_STOPPING = 2'd2
  } run_e;

  // static configuration, registered so that no port reaches another port
  logic [CLUSTER_W-1:0] cluster_id_r;
  tid_t thread_id_r;
  mem_size_t mem_size_r;
  subst_t slice_subst_r;

  // run control
  run_e run_r;
  logic start;
  logic stop_done;

  // pipeline control
  logic wb_flush;
  logic ex_redirect;
  logic mem_hold;
  logic mem_stall;
  logic id_issue;
  logic trace_hold_r;
  logic id_hazard;
  logic id_late_wait;
  logic [LOAD_SLOTS-1:0] id_fill_need;
  logic [LOAD_SLOTS-1:0] id_through_need;
  logic fetch_take;
  logic fetch_flush;
  logic fetch_redirect;
  logic fetch_backward;
  logic fetch_transfer;
  logic [XLEN-1:0] fetch_redirect_pc;
  logic [XLEN-1:0] wb_redirect_pc;

  // IF
  logic if_valid;
  logic [XLEN-1:0] if_pc;
  logic [31:0] if_insn;
  logic if_fault;

  // ID
  logic id_valid_r;
  logic [XLEN-1:0] id_pc_r;
  logic [31:0] id_insn_r;
  logic id_fault_r;
  dec_t id_dec;
  dec_t id_dec_raw;
  logic [OPNDS-1:0][4:0] id_src;
  logic [OPNDS-1:0] id_src_fp;
  logic [OPNDS-1:0] id_src_used;
  logic [OPNDS-1:0][XLEN-1:0] id_value;
  logic [OPNDS-1:0] id_poison;
  opnd_e [OPNDS-1:0] id_sel;
  logic [OPNDS-1:0][LATE_W-1:0] id_late_src;
  logic [4:0] id_rd;
  logic [XLEN-1:0] id_target;
  logic id_predict;
  logic id_redirect;
  logic id_redirected_r;

  // EX
  logic ex_valid_r;
  logic [XLEN-1:0] ex_pc_r;
  logic [XLEN-1:0] ex_pc_target_r;
  logic ex_predict_r;
  logic [31:0] ex_insn_r;
  dec_t ex_dec_r;
  logic [OPNDS-1:0][XLEN-1:0] ex_value_r;
  logic [OPNDS-1:0] ex_poison_r;
  logic [OPNDS-1:0][SOURCES-1:0] ex_source_r;
  logic [OPNDS-1:0][SOURCES-1:0] id_source;
  logic ex_exc_r;
  logic [5:0] ex_cause_r;
  logic [XLEN-1:0] ex_tval_r;
  logic [OPNDS-1:0][XLEN-1:0] ex_opnd;
  logic [OPNDS-1:0][SOURCES-1:0][XLEN-1:0] source_data;
  logic [OPNDS-1:0][SOURCES-1:0] source_poison;
  logic [OPNDS-1:0] ex_opnd_poison;
  logic [XLEN-1:0] ex_result;
  logic [XLEN-1:0] ex_addr;
  logic [SLICE_W-1:0] ex_hash;
  logic ex_taken;
  logic [XLEN-1:0] ex_target;
  logic ex_jalr;
  logic jalr_redirect_r;
  logic [XLEN-1:0] jalr_target_r;
  logic ex_poison_fault;
  logic ex_exc;
  logic [5:0] ex_cause;
  logic [XLEN-1:0] ex_tval;
  logic ex_full_store;
  logic ex_swap_scratch;

  // MEM
  logic mem_valid_r;
  logic [XLEN-1:0] mem_pc_r;
  logic [31:0] mem_insn_r;
  // MEM uses only part of the decoded fields
  // verilator lint_off UNUSEDSIGNAL
  dec_t mem_dec_r;
  // verilator lint_on UNUSEDSIGNAL
  logic [XLEN-1:0] mem_result_r;
  logic [XLEN-1:0] mem_addr_r;
  logic [SLICE_W-1:0] mem_hash_r;
  logic [OPNDS-1:0][XLEN-1:0] mem_opnd_r;
  logic mem_wpoison_r;
  logic mem_exc_r;
  logic [5:0] mem_cause_r;
  logic [XLEN-1:0] mem_tval_r;
  logic mem_live;
  logic mem_irq;
  logic mem_exc;
  logic [5:0] mem_cause;
  logic [XLEN-1:0] mem_tval;
  logic mem_fp_off;
  logic [2:0] mem_rm;
  logic mem_rm_bad;
  logic mem_cbo_denied;
  mop_e mem_mop;
  logic mem_go;
  logic mem_late;
  logic [LATE_W-1:0] mem_late_src;
  logic [XLEN-1:0] mem_wb_result;
  logic mem_wb_poison;
  logic mem_serialize;
  logic mem_buffer_flush;
  logic mem_is_mem;
  logic mem_is_fpu;
  logic mem_is_csr;
  logic mem_csr_wait;
  logic mem_csr_hpm;
  logic mem_load_type;
  logic fpu_offered_r;

  // WB
  logic wb_valid_r;
  logic [XLEN-1:0] wb_pc_r;
  logic [XLEN-1:0] wb_pc_next_r;
  logic [31:0] wb_insn_r;
  logic [4:0] wb_rd_r;
  logic wb_rd_wr_r;
  logic wb_rd_fp_r;
  logic wb_late_r;
  logic [LATE_W-1:0] wb_late_src_r;
  logic wb_slot_r;
  logic wb_mul_r;
  logic [XLEN-1:0] wb_result_r;
  logic wb_poison_r;
  logic wb_exc_r;
  logic [XLEN-1:0] wb_cause_r;
  logic [XLEN-1:0] wb_tval_r;
  logic wb_mret_r;
  logic wb_serialize_r;
  logic wb_fence_i_r;
  logic wb_buffer_flush_r;
  logic wb_pmp_fault_r;
  logic wb_trap;
  logic [XLEN-1:0] wb_cause;
  logic [XLEN-1:0] wb_tval;
  logic [XLEN-1:0] wb_data;
  logic wb_retire;

  // register files
  logic [1:0][4:0] int_raddr;
  logic [1:0][XLEN-1:0] int_rdata;
  logic [1:0] int_rpoison;
  logic [2:0][4:0] fp_raddr;
  logic [2:0][XLEN-1:0] fp_rdata;
  logic [2:0] fp_rpoison;
  logic [1:0] int_we;
  logic [1:0] fp_we;
  logic [1:0][4:0] rf_waddr;
  logic [1:0][XLEN-1:0] rf_wdata;
  logic [1:0] rf_wpoison;
  logic port0_we;
  logic port1_we;

  // scoreboard and late results
  logic [3:0] sb_pending;
  logic [3:0][LATE_W-1:0] sb_src;
  logic [3:0][4:0] sb_query_reg;
  logic [3:0] sb_query_fp;
  logic [LOAD_SLOTS-1:0] slot_free;
  logic [LOAD_SLOTS-1:0] slot_busy;
  logic slots_lost;
  logic [LATE_SRCS-1:0][XLEN-1:0] late_data;
  logic [LOAD_SLOTS-1:0] slot_full;
  logic [LOAD_SLOTS-1:0] slot_answer;
  logic [LOAD_SLOTS-1:0] slot_through_open;
  logic [LOAD_SLOTS-1:0] slot_through;
  logic two_answers;
  logic [LOAD_SLOTS-1:0] slot_written;
  logic [LATE_SRCS-1:0] late_grant;
  logic [LOAD_SLOTS-1:0][XLEN-1:0] slot_data;
  logic [LOAD_SLOTS-1:0] slot_poison;
  logic late_fpu_valid;
  logic [4:0] late_fpu_rd;
  logic late_fpu_rd_fp;
  logic late_empty;
  logic late_wb_valid;
  logic [4:0] late_wb_rd;
  logic late_wb_fp;
  logic [XLEN-1:0] late_wb_data;
  logic late_wb_poison;
  logic drop_local;
  logic drop_switch;
  logic [1:0] stale_pending_r;
  logic [GEN_W-1:0] alloc_gen;
  logic fflags_valid;
  logic [4:0] fflags;
  logic [FPU_COUNT_W-1:0] fpu_count_r;
  logic fpu_handshake;

  // load/store unit
  logic lsu_stall;
  logic lsu_fault;
  logic [5:0] lsu_cause;
  logic lsu_pmp_fault;
  logic lsu_sc_fail;
  logic lsu_noop;
  logic lsu_drained;
  logic lsu_alloc;
  logic [SLOT_W-1:0] lsu_alloc_slot;
  logic lsu_alloc_remote;
  logic store_err;
  logic ack_stale_local;
  logic ack_stale_switch;
  logic lsu_order_wait;

  // CSR file
  logic csr_valid;
  logic csr_commit;
  logic [XLEN-1:0] csr_rdata;
  logic csr_rpoison;
  logic csr_illegal;
  logic [XLEN-1:0] trap_pc;
  logic [XLEN-1:0] mepc;
  logic irq_take;
  logic [XLEN-1:0] irq_cause;
  logic wfi_wake;
  logic priv_m;
  logic ld_priv_m;
  logic tw;
  logic [1:0] fs;
  logic [2:0] frm;
  // counter access is checked inside the CSR file
  // verilator lint_off UNUSEDSIGNAL
  logic [6:0] mcounteren;
  // verilator lint_on UNUSEDSIGNAL
  logic [1:0] cbie;
  logic cbcfe;
  logic [7:0][7:0] pmp_cfg;
  logic [7:0][29:0] pmp_addr;
  logic [XLEN-1:0] mul_result;
  logic mul_write_r;
  logic [4:0] mul_rd_r;
  logic mul_hold;
  logic fs_dirty;

  // performance events and trace events
  logic mem_taken_r;
  logic [TRACE_TARGET_W-1:0] mem_target_r;
  logic [HPM_EVENTS-1:0] mem_retire_events;
  logic [HPM_EVENTS-1:0] wb_retire_events_r;
  logic wb_taken_r;
  logic [TRACE_TARGET_W-1:0] wb_target_r;
  logic wait_load;
  logic wait_fpu;
  logic wfi_wait;
  logic late_missed;
  logic [HPM_EVENTS-1:0] hpm_events;
  trc_evt_t trace_evt_nxt;
  trc_evt_t trace_evt_r;

  // verification trace
  logic trace_retire_valid  /* verilator public_flat_rd */;
  logic [63:0] trace_retire_pc  /* verilator public_flat_rd */;
  logic [31:0] trace_retire_insn  /* verilator public_flat_rd */;
  logic trace_retire_trap  /* verilator public_flat_rd */;
  logic [1:0] trace_wb_valid  /* verilator public_flat_rd */;
  logic [1:0][4:0] trace_wb_rd  /* verilator public_flat_rd */;
  logic [1:0] trace_wb_fp  /* verilator public_flat_rd */;
  logic [1:0][63:0] trace_wb_data  /* verilator public_flat_rd */;
  logic [1:0] trace_wb_poison  /* verilator public_flat_rd */;

  // run control

  // loaded in reset too, so that they hold in the first cycle after it
  always_ff @(posedge i_clk) begin
    cluster_id_r <= i_cluster_id;
    thread_id_r <= i_thread_id;
    mem_size_r <= i_mem_size;
    slice_subst_r <= i_slice_subst;
  end

  assign start = i_start && (run_r == RUN_STOPPED);
  assign stop_done = (run_r == RUN_STOPPING) && !ex_valid_r && !mem_valid_r && !wb_valid_r
                  && late_empty && lsu_drained && (fpu_count_r == '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_r <= RUN_STOPPED;
    end else begin
      unique case (run_r)
        RUN_STOPPED: begin
          if (i_start) begin
            run_r <= RUN_ACTIVE;
          end
        end
        RUN_ACTIVE: begin
          if (i_stop) begin
            run_r <= RUN_STOPPING;
          end
        end
        default: begin
          if (stop_done) begin
            run_r <= RUN_STOPPED;
          end
        end
      endcase
    end
  end

  assign o_running = (run_r != RUN_STOPPED);
  assign o_stopped = (run_r == RUN_STOPPED);

  // IF

  always_comb begin
    fetch_redirect = 1'b1;
    fetch_redirect_pc = wb_redirect_pc;
    if (start) begin
      fetch_redirect_pc = {32'd0, i_boot_pc};
    end else if (wb_flush) begin
      fetch_redirect_pc = wb_redirect_pc;
    end else if (jalr_redirect_r) begin
      fetch_redirect_pc = jalr_target_r;
    end else if (ex_redirect) begin
      fetch_redirect_pc = ex_predict_r ? ex_pc_r + 64'd4 : ex_target;
    end else if (id_redirect) begin
      fetch_redirect_pc = id_target;
    end else begin
      fetch_redirect = 1'b0;
    end
  end

  assign fetch_flush = start || (wb_valid_r && !wb_trap && wb_buffer_flush_r);
  assign fetch_backward = !start && !wb_flush && !ex_redirect && id_redirect && id_dec.imm[XLEN-1];
  assign fetch_take = !id_valid_r || id_issue;
  assign fetch_transfer = (id_valid_r && ((id_dec.unit == UNIT_BRANCH) || (id_dec.unit == UNIT_JAL)
                                          || (id_dec.unit == UNIT_JALR)))
                       || (ex_valid_r && ((ex_dec_r.unit == UNIT_BRANCH)
                                          || (ex_dec_r.unit == UNIT_JAL)
                                          || (ex_dec_r.unit == UNIT_JALR)))
                       || jalr_redirect_r;

  alp_thread_fetch u_fetch (
    .i_clk            (i_clk),
    .i_rst_n          (i_rst_n),
    .i_enable         (run_r == RUN_ACTIVE),
    .i_redirect       (fetch_redirect),
    .i_backward       (fetch_backward),
    .i_redirect_pc    (fetch_redirect_pc),
    .i_flush          (fetch_flush),
    .i_transfer       (fetch_transfer),
    .i_take           (fetch_take),
    .i_mem_size       (mem_size_r),
    .i_priv_m         (priv_m),
    .i_pmp_cfg        (pmp_cfg),
    .i_pmp_addr       (pmp_addr),
    .o_valid          (if_valid),
    .o_pc             (if_pc),
    .o_insn           (if_insn),
    .o_fault          (if_fault),
    .o_fetch_valid    (o_fetch_valid),
    .o_fetch_addr     (o_fetch_addr),
    .i_fetch_ready    (i_fetch_ready),
    .i_fetch_rsp_valid(i_fetch_rsp_valid),
    .i_fetch_rsp_data (i_fetch_rsp_data),
    .i_fetch_rsp_err  (i_fetch_rsp_err)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      id_valid_r <= 1'b0;
    end else if (start || wb_flush || ex_redirect) begin
      id_valid_r <= 1'b0;
    end else if (fetch_take) begin
      id_valid_r <= if_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (fetch_take && if_valid) begin
      id_pc_r <= if_pc;
      id_insn_r <= if_insn;
      id_fault_r <= if_fault;
    end
  end

  // ID

  // JAL and backward branches are predicted taken. The redirect comes from ID once for
  // each instruction, whether or not it issues, so it depends on no hazard. A target that
  // is not word aligned is left to EX, which raises the fault.
  assign id_target = id_pc_r + id_dec.imm;
  assign id_predict = !id_dec.imm[1] && ((id_dec.unit == UNIT_JAL)
                                         || ((id_dec.unit == UNIT_BRANCH) && id_dec.imm[XLEN-1]));
  assign id_redirect = id_valid_r && id_predict && !id_redirected_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      id_redirected_r <= 1'b0;
    end else if (start || wb_flush || ex_redirect || fetch_take) begin
      id_redirected_r <= 1'b0;
    end else if (id_redirect) begin
      id_redirected_r <= 1'b1;
    end
  end

  alp_thread_decode u_decode (
    .i_insn(id_insn_r),
    .o_dec (id_dec_raw)
  );

  // a fetch fault carries no instruction
  always_comb begin
    id_dec = id_dec_raw;
    if (id_fault_r) begin
      id_dec = '0;
      id_dec.unit = UNIT_ALU;
    end
  end

  assign id_rd = id_insn_r[11:7];
  assign id_src[0] = id_insn_r[19:15];
  assign id_src[1] = id_insn_r[24:20];
  assign id_src[2] = id_insn_r[31:27];
  assign id_src_fp = {1'b1, id_dec.rs2_fp, id_dec.rs1_fp};
  assign id_src_used = {id_dec.rs3_used, id_dec.rs2_used, id_dec.rs1_used};

  assign int_raddr[0] = id_src[0];
  assign int_raddr[1] = id_src[1];
  assign fp_raddr = id_src;

  alp_thread_regfile #(
    .ZERO_REG  (1'b1),
    .READ_PORTS(2)
  ) u_int_regs (
    .i_clk    (i_clk),
    .i_rst_n  (i_rst_n),
    .i_raddr  (int_raddr),
    .o_rdata  (int_rdata),
    .o_rpoison(int_rpoison),
    .i_we     (int_we),
    .i_waddr  (rf_waddr),
    .i_wdata  (rf_wdata),
    .i_wpoison(rf_wpoison)
  );

  alp_thread_regfile #(
    .ZERO_REG  (1'b0),
    .READ_PORTS(3)
  ) u_fp_regs (
    .i_clk    (i_clk),
    .i_rst_n  (i_rst_n),
    .i_raddr  (fp_raddr),
    .o_rdata  (fp_rdata),
    .o_rpoison(fp_rpoison),
    .i_we     (fp_we),
    .i_waddr  (rf_waddr),
    .i_wdata  (rf_wdata),
    .i_wpoison(rf_wpoison)
  );

  // the register files do not forward port 1, but a product written now is taken here
  always_comb begin
    for (int k = 0; k < 2; k++) begin
      id_value[k]  = id_src_fp[k] ? fp_rdata[k] : int_rdata[k];
      id_poison[k] = id_src_fp[k] ? fp_rpoison[k] : int_rpoison[k];
      if (mul_write_r && !id_src_fp[k] && (id_src[k] == mul_rd_r)) begin
        id_value[k]  = mul_result;
        id_poison[k] = 1'b0;
      end
    end
    id_value[2]  = fp_rdata[2];
    id_poison[2] = fp_rpoison[2];
  end

  assign sb_query_reg = {id_rd, id_src};
  assign sb_query_fp  = {id_dec.rd_fp, id_src_fp};

  alp_thread_scoreboard #(
    .QUERIES(4)
  ) u_scoreboard (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_set      (wb_valid_r && !wb_trap && wb_late_r && wb_rd_wr_r),
    .i_set_rd   (wb_rd_r),
    .i_set_fp   (wb_rd_fp_r),
    .i_set_src  (wb_late_src_r),
    .i_clear    (port1_we && !mul_write_r),
    .i_clear_rd (late_wb_rd),
    .i_clear_fp (late_wb_fp),
    .i_query_reg(sb_query_reg),
    .i_query_fp (sb_query_fp),
    .o_pending  (sb_pending),
    .o_src      (sb_src)
  );

  // Hazards: results still to come stall, results in flight are forwarded. Everything here
  // is taken from flops except the answers arriving in this cycle, which only release the
  // slots named in id_fill_need and id_through_need. This keeps the answer a few gates away
  // from the issue.
  always_comb begin
    logic ex_long;
    logic mem_long;
    logic ex_late_write;
    logic mem_late_write;
    logic wb_long;
    logic in_ex;
    logic in_mem;
    logic in_wb;
    logic [SLOT_W-1:0] slot;
    logic rd_written;

    ex_long = (ex_dec_r.unit == UNIT_MEM) || (ex_dec_r.unit == UNIT_FPU)
           || (ex_dec_r.unit == UNIT_MUL) || (ex_dec_r.unit == UNIT_CSR);
    mem_long = (mem_dec_r.unit == UNIT_MEM) || (mem_dec_r.unit == UNIT_FPU)
            || (mem_dec_r.unit == UNIT_MUL);
    ex_late_write = (ex_dec_r.unit == UNIT_MEM) || (ex_dec_r.unit == UNIT_FPU);
    mem_late_write = (mem_dec_r.unit == UNIT_MEM) || (mem_dec_r.unit == UNIT_FPU);
    wb_long = wb_late_r;
    id_hazard = 1'b0;
    id_fill_need = '0;
    id_through_need = '0;
    rd_written = 1'b0;

    for (int k = 0; k < OPNDS; k++) begin
      in_ex = ex_valid_r && ex_dec_r.rd_wr && (ex_insn_r[11:7] == id_src[k])
           && (ex_dec_r.rd_fp == id_src_fp[k]);
      in_mem = mem_valid_r && mem_dec_r.rd_wr && (mem_insn_r[11:7] == id_src[k])
            && (mem_dec_r.rd_fp == id_src_fp[k]);
      in_wb = wb_valid_r && wb_rd_wr_r && (wb_rd_r == id_src[k]) && (wb_rd_fp_r == id_src_fp[k]);
      slot = sb_src[k][SLOT_W-1:0];

      id_sel[k] = OPND_REG;
      id_late_src[k] = sb_src[k];
      if (in_ex) begin
        id_sel[k] = OPND_MEM;
        id_hazard = id_hazard || (id_src_used[k] && ex_long);
      end else if (in_mem) begin
        id_sel[k] = OPND_WB;
        id_hazard = id_hazard || (id_src_used[k] && mem_long);
      end else if (in_wb && (wb_long || wb_mul_r)) begin
        id_hazard = id_hazard || id_src_used[k];
      end else if (sb_pending[k]) begin
        id_sel[k] = OPND_LATE;
        if (sb_src[k] == LATE_FPU) begin
          id_hazard = id_hazard || (id_src_used[k] && !(late_fpu_valid
                                                         && (late_fpu_rd == id_src[k])
                                                         && (late_fpu_rd_fp == id_src_fp[k])));
        end else if (id_src_used[k] && !slot_full[slot] && !slot_written[slot]) begin
          // a busy slot may fill in this cycle, any other state does not hold the result
          id_hazard = id_hazard || !slot_busy[slot];
          id_fill_need[slot] = 1'b1;
        end
      end
      if (!id_src_used[k]) begin
        id_sel[k] = OPND_REG;
      end
    end

    // A later writer waits for every earlier late result to the same register. CSR reads
    // write in order at WB, so a run of them to one register issues back to back. An
    // instruction right behind a multiply to its register would write it in the cycle of
    // the product, so only a further multiply follows without a gap.
    if (id_dec.rd_wr) begin
      if (ex_valid_r && ex_dec_r.rd_wr && (ex_dec_r.unit == UNIT_MUL) && (ex_insn_r[11:7] == id_rd)
          && !id_dec.rd_fp && (id_dec.unit != UNIT_MUL)) begin
        id_hazard = 1'b1;
      end
      if (ex_valid_r && ex_dec_r.rd_wr && ex_late_write && (ex_insn_r[11:7] == id_rd)
          && (ex_dec_r.rd_fp == id_dec.rd_fp)) begin
        id_hazard = 1'b1;
      end
      if (mem_valid_r && mem_dec_r.rd_wr && mem_late_write && (mem_insn_r[11:7] == id_rd)
          && (mem_dec_r.rd_fp == id_dec.rd_fp)) begin
        id_hazard = 1'b1;
      end
      if (wb_valid_r && wb_rd_wr_r && wb_long && (wb_rd_r == id_rd)
          && (wb_rd_fp_r == id_dec.rd_fp)) begin
        id_hazard = 1'b1;
      end
      // unless that result is written in this very cycle, by a grant or straight through
      slot = sb_src[3][SLOT_W-1:0];
      rd_written = (sb_src[3] == LATE_FPU)
                 ? (late_grant[LOAD_SLOTS] && (late_fpu_rd == id_rd) && (late_fpu_rd_fp == id_dec.rd_fp))
                 : (late_grant[{1'b0, slot}] || slot_written[slot]);
      if (sb_pending[3] && !rd_written) begin
        if ((sb_src[3] != LATE_FPU) && slot_busy[slot]) begin
          id_through_need[slot] = 1'b1;
        end else begin
          id_hazard = 1'b1;
        end
      end
    end
  end

  // A single answer on the two ports releases a later writer as it goes through. Two
  // answers in one cycle never do, which is safe, because then neither is sure to go
  // through.
  assign two_answers = i_lrsp_valid && !i_lrsp.ack && i_rsp_valid && !i_rsp.ack;
  assign id_late_wait = ((id_fill_need & ~slot_answer) != '0)
                     || ((id_through_need & ~(slot_answer & slot_through_open
                                              & {LOAD_SLOTS{!two_answers}})) != '0);

  always_comb begin
    for (int k = 0; k < OPNDS; k++) begin
      id_source[k] = '0;
      unique case (id_sel[k])
        OPND_MEM:  id_source[k][1] = 1'b1;
        OPND_WB:   id_source[k][2] = 1'b1;
        OPND_LATE: id_source[k][SOURCE_LATE+int'(id_late_src[k])] = 1'b1;
        default:   id_source[k][0] = 1'b1;
      endcase
    end
  end

  // The trace hold comes from the trace unit across the cluster and is registered here, so
  // ID can issue once more after the unit raises it. The unit's hold room counts that issue.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      trace_hold_r <= 1'b0;
    end else begin
      trace_hold_r <= i_trace_hold;
    end
  end

  // forwarding assumes that the whole back end advances with the issue
  assign id_issue = id_valid_r && (run_r == RUN_ACTIVE) && !id_hazard && !mem_hold && !wb_flush
                 && !ex_redirect && !(ex_valid_r && ex_jalr) && !id_late_wait && !trace_hold_r
                 && !(mul_hold && (id_dec.unit == UNIT_MUL));

  // EX

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ex_valid_r <= 1'b0;
    end else if (start || wb_flush) begin
      ex_valid_r <= 1'b0;
    end else if (!(ex_valid_r && mem_hold)) begin
      ex_valid_r <= id_issue;
    end
  end

  // EX loads from ID whenever it does not hold, and ex_valid_r alone tells whether that
  // was an issue. This keeps the late answers, which decide the issue, off the enables of
  // these registers.
  always_ff @(posedge i_clk) begin
    if (ex_valid_r && mem_hold) begin
      // hold: keep the forwarded operands, whose sources may move on
      ex_value_r  <= ex_opnd;
      ex_poison_r <= ex_opnd_poison;
      ex_source_r <= '{default: SOURCES'(1)};
    end else begin
      ex_pc_r <= id_pc_r;
      ex_pc_target_r <= id_target;
      ex_predict_r <= id_predict;
      ex_insn_r <= id_insn_r;
      ex_dec_r <= id_dec;
      ex_value_r <= id_value;
      ex_poison_r <= id_poison;
      ex_source_r <= id_source;
      ex_exc_r <= id_fault_r || id_dec_raw.illegal;
      ex_cause_r <= id_fault_r ? CAUSE_FETCH_FAULT : CAUSE_ILLEGAL;
      ex_tval_r <= id_fault_r ? id_pc_r : {32'd0, id_insn_r};
    end
  end

  // the sources are combined by a one-hot AND-OR, which keeps the multiplier and the
  // address adder off a decoded multiplexer
  always_comb begin
    for (int k = 0; k < OPNDS; k++) begin
      source_data[k][0]   = ex_value_r[k];
      source_poison[k][0] = ex_poison_r[k];
      source_data[k][1]   = mem_result_r;
      source_poison[k][1] = 1'b0;
      source_data[k][2]   = wb_result_r;
      source_poison[k][2] = wb_poison_r;
      for (int s = 0; s < LOAD_SLOTS; s++) begin
        source_data[k][SOURCE_LATE+s]   = slot_data[s];
        source_poison[k][SOURCE_LATE+s] = slot_poison[s];
      end
      source_data[k][SOURCES-1]   = late_data[LOAD_SLOTS];
      source_poison[k][SOURCES-1] = 1'b0;
    end
  end

  always_comb begin
    for (int k = 0; k < OPNDS; k++) begin
      ex_opnd[k] = '0;
      ex_opnd_poison[k] = 1'b0;
      for (int i = 0; i < SOURCES; i++) begin
        if (ex_source_r[k][i]) begin
          ex_opnd[k] = ex_opnd[k] | source_data[k][i];
          ex_opnd_poison[k] = ex_opnd_poison[k] | source_poison[k][i];
        end
      end
    end
  end

  alp_thread_exec u_exec (
    .i_dec      (ex_dec_r),
    .i_pc       (ex_pc_r),
    .i_pc_target(ex_pc_target_r),
    .i_rs1      (ex_opnd[0]),
    .i_rs2      (ex_opnd[1]),
    .o_result   (ex_result),
    .o_addr     (ex_addr),
    .o_hash     (ex_hash),
    .o_taken    (ex_taken),
    .o_target   (ex_target)
  );

  alp_thread_mul u_mul (
    .i_clk   (i_clk),
    .i_rst_n (i_rst_n),
    .i_hold  (mem_hold),
    .i_valid (ex_valid_r && (ex_dec_r.unit == UNIT_MUL)),
    .i_funct3(ex_dec_r.funct3),
    .i_word  (ex_dec_r.word),
    .i_a     (ex_opnd[0]),
    .i_b     (ex_opnd[1]),
    .o_result(mul_result)
  );

  // poisoned sources fault, except the data of a full store and a swap through mscratch
  assign ex_full_store = (ex_dec_r.unit == UNIT_MEM) && (ex_dec_r.mop == MOP_STORE)
                      && (ex_dec_r.size == SIZE_D);
  assign ex_swap_scratch = (ex_dec_r.unit == UNIT_CSR) && (ex_dec_r.funct3 == 3'd1)
                        && (ex_insn_r[31:20] == CSR_MSCRATCH);
  assign ex_poison_fault = (ex_dec_r.rs1_used && ex_opnd_poison[0] && !ex_swap_scratch)
                        || (ex_dec_r.rs2_used && ex_opnd_poison[1] && !ex_full_store)
                        || (ex_dec_r.rs3_used && ex_opnd_poison[2]);

  always_comb begin
    ex_exc   = 1'b1;
    ex_cause = ex_cause_r;
    ex_tval  = ex_tval_r;
    if (ex_exc_r) begin
      ex_exc = 1'b1;
    end else if (ex_poison_fault) begin
      ex_cause = CAUSE_LOAD_FAULT;
      ex_tval  = '0;
    end else if (ex_taken && (ex_target[1:0] != 2'd0)) begin
      ex_cause = CAUSE_FETCH_MISALIGNED;
      ex_tval  = ex_target;
    end else begin
      ex_exc = 1'b0;
    end
  end

  // A JALR redirects one cycle after EX from a register, which keeps the address add on
  // forwarded operands off the fetch pc. Branch and JAL targets are added in ID.
  assign ex_jalr = (ex_dec_r.unit == UNIT_JALR);
  assign ex_redirect = jalr_redirect_r
                    || (ex_valid_r && !mem_hold && !wb_flush && (ex_taken != ex_predict_r) && !ex_exc
                        && !ex_jalr);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      jalr_redirect_r <= 1'b0;
    end else begin
      jalr_redirect_r <= ex_valid_r && ex_jalr && !mem_hold && !wb_flush && !ex_exc && !start;
    end
  end

  always_ff @(posedge i_clk) begin
    if (ex_valid_r && ex_jalr) begin
      jalr_target_r <= ex_target;
    end
  end

  // MEM

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mem_valid_r <= 1'b0;
    end else if (start || wb_flush) begin
      mem_valid_r <= 1'b0;
    end else if (!mem_hold) begin
      mem_valid_r <= ex_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (ex_valid_r && !mem_hold) begin
      mem_pc_r <= ex_pc_r;
      mem_insn_r <= ex_insn_r;
      mem_dec_r <= ex_dec_r;
      mem_result_r <= ex_result;
      mem_addr_r <= ex_addr;
      mem_hash_r <= ex_hash;
      mem_opnd_r[0] <= ((ex_dec_r.unit == UNIT_CSR) && ex_dec_r.funct3[2]) ? ex_dec_r.imm
                                                                             : ex_opnd[0];
      mem_opnd_r[1] <= ex_opnd[1];
      mem_opnd_r[2] <= ex_opnd[2];
      mem_wpoison_r <= ex_swap_scratch ? ex_opnd_poison[0] : ex_opnd_poison[1];
      mem_exc_r <= ex_exc;
      mem_cause_r <= ex_cause;
      mem_tval_r <= ex_tval;
    end
  end

  assign mem_live = mem_valid_r && !wb_flush;
  assign mem_is_mem = (mem_dec_r.unit == UNIT_MEM);
  assign mem_is_fpu = (mem_dec_r.unit == UNIT_FPU);
  assign mem_is_csr = (mem_dec_r.unit == UNIT_CSR);

  // Interrupts are taken on the instruction in MEM, also while it waits, because nothing
  // leaves MEM before the instruction does. The one exception is an FPU request already
  // offered and not yet taken, which must stay valid. WFI itself completes first.
  assign mem_irq = mem_live && irq_take && (mem_dec_r.unit != UNIT_WFI) && !fpu_offered_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fpu_offered_r <= 1'b0;
    end else begin
      fpu_offered_r <= o_fpu_req_valid && !i_fpu_req_ready;
    end
  end

  assign mem_fp_off = mem_dec_r.fp && (fs == 2'd0);
  assign mem_rm = (mem_dec_r.funct3 == 3'd7) ? frm : mem_dec_r.funct3;
  assign mem_rm_bad = mem_dec_r.has_rm && (mem_rm > 3'd4);

  // cache block operations in user mode follow menvcfg
  always_comb begin
    mem_mop = mem_dec_r.mop;
    mem_cbo_denied = 1'b0;
    if (!priv_m) begin
      if ((mem_dec_r.mop == MOP_CBO_CLEAN) || (mem_dec_r.mop == MOP_CBO_FLUSH)) begin
        mem_cbo_denied = !cbcfe;
      end else if (mem_dec_r.mop == MOP_CBO_INVAL) begin
        mem_cbo_denied = (cbie == 2'b00) || (cbie == 2'b10);
        if (cbie == 2'b01) begin
          mem_mop = MOP_CBO_FLUSH;
        end
      end
    end
  end

  assign csr_valid = mem_live && mem_is_csr && !mem_exc_r && !mem_irq;

  always_comb begin
    mem_exc   = 1'b1;
    mem_cause = mem_cause_r;
    mem_tval  = mem_tval_r;
    if (mem_exc_r) begin
      mem_exc = 1'b1;
    end else if (mem_fp_off || (mem_dec_r.fp && mem_rm_bad)
                 || (mem_is_mem && mem_cbo_denied)
                 || (mem_is_csr && csr_illegal)
                 || ((mem_dec_r.unit == UNIT_MRET) && !priv_m)
                 || ((mem_dec_r.unit == UNIT_WFI) && !priv_m && tw)) begin
      mem_cause = CAUSE_ILLEGAL;
      mem_tval  = {32'd0, mem_insn_r};
    end else if (mem_dec_r.unit == UNIT_ECALL) begin
      mem_cause = priv_m ? CAUSE_ECALL_M : CAUSE_ECALL_U;
      mem_tval  = '0;
    end else if (mem_dec_r.unit == UNIT_EBREAK) begin
      mem_cause = CAUSE_BREAKPOINT;
      mem_tval  = mem_pc_r;
    end else if (mem_is_mem && lsu_fault) begin
      mem_cause = lsu_cause;
      mem_tval  = mem_addr_r;
    end else begin
      mem_exc = 1'b0;
    end
  end

  assign mem_load_type = (mem_dec_r.mop == MOP_LOAD) || (mem_dec_r.mop == MOP_LR);
  // flags wait for FP results in flight, instret and the event counters for the instruction
  // retiring ahead
  assign mem_csr_hpm = ((mem_insn_r[31:24] == 8'hB0) || (mem_insn_r[31:24] == 8'hC0))
                    && (mem_insn_r[23:20] >= 4'd3) && (mem_insn_r[23:20] <= 4'd6);
  assign mem_csr_wait = (((mem_insn_r[31:20] == CSR_FFLAGS) || (mem_insn_r[31:20] == CSR_FCSR))
                         && (fpu_count_r != '0))
                     || (((mem_insn_r[31:20] == CSR_INSTRET) || (mem_insn_r[31:20] == CSR_MINSTRET)
                          || mem_csr_hpm) && wb_valid_r);

  always_comb begin
    mem_stall = 1'b0;
    if (!mem_exc && !mem_irq) begin
      unique case (mem_dec_r.unit)
        UNIT_MEM: mem_stall = lsu_stall;
        UNIT_FPU: mem_stall = !i_fpu_req_ready || (fpu_count_r == '1);
        UNIT_CSR: mem_stall = mem_csr_wait;
        UNIT_FENCE, UNIT_FENCE_I: mem_stall = !lsu_drained;
        UNIT_WFI: mem_stall = !wfi_wake && (run_r == RUN_ACTIVE);
        default: mem_stall = 1'b0;
      endcase
    end
  end

  assign mem_hold = mem_live && mem_stall;
  assign mem_go   = mem_live && mem_is_mem && !mem_exc && !mem_irq && !lsu_stall;

  alp_thread_lsu u_lsu (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_cluster_id  (cluster_id_r),
    .i_thread_id   (thread_id_r),
    .i_mem_size    (mem_size_r),
    .i_slice_subst (slice_subst_r),
    .i_clear       (start),
    .i_priv_m      (ld_priv_m),
    .i_pmp_cfg     (pmp_cfg),
    .i_pmp_addr    (pmp_addr),
    .i_op          (mem_mop),
    .i_amo         (mem_dec_r.amo),
    .i_size        (mem_dec_r.size),
    .i_aq          (mem_dec_r.aq),
    .i_rl          (mem_dec_r.rl),
    .i_addr        (mem_addr_r),
    .i_hash        (mem_hash_r),
    .i_wdata       (mem_opnd_r[1]),
    .i_wpoison     (mem_wpoison_r),
    .i_go          (mem_go),
    .o_stall       (lsu_stall),
    .o_fault       (lsu_fault),
    .o_cause       (lsu_cause),
    .o_pmp_fault   (lsu_pmp_fault),
    .o_sc_fail     (lsu_sc_fail),
    .o_noop        (lsu_noop),
    .o_drained     (lsu_drained),
    .i_slot_free   (slot_free),
    .i_slot_busy   (slot_busy),
    .i_slots_lost  (slots_lost),
    .i_alloc_gen   (alloc_gen),
    .o_alloc       (lsu_alloc),
    .o_alloc_slot  (lsu_alloc_slot),
    .o_alloc_remote(lsu_alloc_remote),
    .o_req_valid   (o_req_valid),
    .o_req         (o_req),
    .o_req_tgt     (o_req_tgt),
    .i_req_ready   (i_req_ready),
    .o_req_kill    (o_req_kill),
    .i_lrsp_valid  (i_lrsp_valid),
    .i_lrsp        (i_lrsp),
    .i_rsp_valid   (i_rsp_valid),
    .i_rsp         (i_rsp),
    .i_tick        (i_tick),
    .o_store_err   (store_err),
    .o_ack_stale_local (ack_stale_local),
    .o_ack_stale_switch(ack_stale_switch),
    .o_order_wait  (lsu_order_wait)
  );

  // FPU request
  assign o_fpu_req_valid = mem_live && mem_is_fpu && !mem_exc && !mem_irq && (fpu_count_r != '1);
  assign fpu_handshake   = o_fpu_req_valid && i_fpu_req_ready;

  always_comb begin
    o_fpu_req.op = mem_dec_r.fop;
    o_fpu_req.dbl = mem_dec_r.dbl;
    o_fpu_req.rm = mem_dec_r.has_rm ? mem_rm : 3'd0;
    o_fpu_req.ifmt = mem_dec_r.ifmt;
    o_fpu_req.a = mem_opnd_r[0];
    o_fpu_req.b = mem_opnd_r[1];
    o_fpu_req.c = mem_opnd_r[2];
    o_fpu_req.rd = mem_insn_r[11:7];
    o_fpu_req.rd_fp = mem_dec_r.rd_fp;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fpu_count_r <= '0;
    end else begin
      fpu_count_r <= fpu_count_r + FPU_COUNT_W'(fpu_handshake) - FPU_COUNT_W'(fflags_valid);
    end
  end

  // FS turns dirty as an FP register write leaves MEM, so that the next CSR read sees it
  assign fs_dirty = mem_live && !mem_stall && !mem_exc && !mem_irq && mem_dec_r.rd_wr
                 && mem_dec_r.rd_fp;

  // CSR access
  assign csr_commit = csr_valid && !csr_illegal && !mem_csr_wait;

  alp_thread_csr u_csr (
    .i_clk              (i_clk),
    .i_rst_n            (i_rst_n),
    .i_hartid           ({{(XLEN - CLUSTER_W - TID_W) {1'b0}}, cluster_id_r, thread_id_r}),
    .i_start            (start),
    .i_stop_clear       (stop_done),
    .i_mbar_preset_valid(i_mbar_preset_valid && (run_r == RUN_STOPPED)),
    .i_mbar_preset      (i_mbar_preset),
    .i_csr_valid        (csr_valid),
    .i_csr_op           (mem_dec_r.funct3[1:0]),
    .i_csr_addr         (mem_insn_r[31:20]),
    .i_csr_wdata        (mem_opnd_r[0]),
    .i_csr_wpoison      (mem_wpoison_r),
    .i_csr_write        (mem_dec_r.csr_write),
    .i_csr_commit       (csr_commit),
    .o_csr_rdata        (csr_rdata),
    .o_csr_rpoison      (csr_rpoison),
    .o_csr_illegal      (csr_illegal),
    .i_trap             (wb_trap),
    .i_trap_cause       (wb_cause),
    .i_trap_epc         (wb_pc_r),
    .i_trap_tval        (wb_tval),
    .i_mret             (wb_valid_r && wb_mret_r && !wb_trap),
    .o_trap_pc          (trap_pc),
    .o_mepc             (mepc),
    .i_msip             (i_msip),
    .o_irq_take         (irq_take),
    .o_irq_cause        (irq_cause),
    .o_wfi_wake         (wfi_wake),
    .o_priv_m           (priv_m),
    .o_ld_priv_m        (ld_priv_m),
    .o_tw               (tw),
    .o_fs               (fs),
    .o_frm              (frm),
    .o_mcounteren       (mcounteren),
    .o_cbie             (cbie),
    .o_cbcfe            (cbcfe),
    .o_pmp_cfg          (pmp_cfg),
    .o_pmp_addr         (pmp_addr),
    .i_retire           ({1'b0, wb_retire}),
    .i_fflags_valid     (fflags_valid),
    .i_fflags           (fflags),
    .i_fs_dirty         (fs_dirty),
    .i_store_err        (store_err),
    .i_hpm_events       (hpm_events),
    .o_mbar             (o_mbar),
    .i_mbar_view        (i_mbar_view)
  );

  // results and side effects passed to WB
  assign mem_late = (mem_is_mem && !lsu_sc_fail && !lsu_noop && (mem_mop != MOP_STORE)
                     && (mem_mop != MOP_CBO_CLEAN) && (mem_mop != MOP_CBO_FLUSH)
                     && (mem_mop != MOP_CBO_INVAL)) || mem_is_fpu;
  assign mem_late_src = mem_is_fpu ? LATE_FPU : {1'b0, lsu_alloc_slot};

  always_comb begin
    mem_wb_result = mem_result_r;
    mem_wb_poison = 1'b0;
    if (mem_is_csr) begin
      mem_wb_result = csr_rdata;
      mem_wb_poison = csr_rpoison;
    end else if (mem_is_mem) begin
      mem_wb_result = {63'd0, lsu_sc_fail};
    end
  end

  // PMP writes change what may be fetched, so the buffer is refilled after them
  assign mem_serialize = (mem_is_csr && mem_dec_r.csr_write
                          && ((mem_insn_r[31:24] == 8'h3A) || (mem_insn_r[31:24] == 8'h3B)))
                      || (mem_dec_r.unit == UNIT_FENCE_I);
  assign mem_buffer_flush = mem_serialize || (mem_dec_r.unit == UNIT_MRET);

  // WB

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wb_valid_r <= 1'b0;
    end else if (start) begin
      wb_valid_r <= 1'b0;
    end else begin
      wb_valid_r <= mem_live && !mem_stall;
    end
  end

  always_ff @(posedge i_clk) begin
    if (mem_live && !mem_stall) begin
      wb_pc_r <= mem_pc_r;
      wb_pc_next_r <= mem_pc_r + 64'd4;
      wb_insn_r <= mem_insn_r;
      wb_rd_r <= mem_insn_r[11:7];
      wb_rd_wr_r <= mem_dec_r.rd_wr && !mem_exc && !mem_irq;
      wb_rd_fp_r <= mem_dec_r.rd_fp;
      wb_late_r <= mem_late && !mem_exc && !mem_irq;
      wb_late_src_r <= mem_late_src;
      wb_slot_r <= lsu_alloc;
      wb_mul_r <= (mem_dec_r.unit == UNIT_MUL);
      wb_result_r <= mem_wb_result;
      wb_poison_r <= mem_wb_poison;
      wb_exc_r <= mem_exc || mem_irq;
      if (mem_irq) begin
        wb_cause_r <= irq_cause;
        wb_tval_r  <= '0;
      end else if (mem_exc) begin
        wb_cause_r <= {58'd0, mem_cause};
        wb_tval_r  <= mem_tval;
      end else begin
        // taken only if the registered PMP check of the launched request fails
        wb_cause_r <= {58'd0, mem_load_type ? CAUSE_LOAD_FAULT : CAUSE_STORE_FAULT};
        wb_tval_r  <= mem_addr_r;
      end
      wb_mret_r <= (mem_dec_r.unit == UNIT_MRET);
      wb_serialize_r <= mem_serialize;
      wb_fence_i_r <= (mem_dec_r.unit == UNIT_FENCE_I);
      wb_buffer_flush_r <= mem_buffer_flush;
      // an SC that fails for want of a reservation is still checked, and PMP wins
      wb_pmp_fault_r <= mem_go && !lsu_noop && lsu_pmp_fault;
    end
  end

  assign wb_trap   = wb_valid_r && (wb_exc_r || wb_pmp_fault_r);

  assign wb_cause  = wb_cause_r;
  assign wb_tval   = wb_tval_r;

  assign wb_retire = wb_valid_r && !wb_trap;
  assign wb_flush  = wb_valid_r && (wb_trap || wb_mret_r || wb_serialize_r);

  // the next pc is added in MEM, which keeps the carry chain off the redirect into fetch
  always_comb begin
    if (wb_trap) begin
      wb_redirect_pc = trap_pc;
    end else if (wb_mret_r) begin
      wb_redirect_pc = mepc;
    end else begin
      wb_redirect_pc = wb_pc_next_r;
    end
  end

  assign o_icache_inval = wb_retire && wb_fence_i_r;

  // products are written through port 1 in the cycle after they retire
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mul_write_r <= 1'b0;
    end else begin
      mul_write_r <= wb_retire && wb_mul_r && wb_rd_wr_r && (wb_rd_r != 5'd0);
    end
  end

  always_ff @(posedge i_clk) begin
    mul_rd_r <= wb_rd_r;
  end

  // register file writes: port 0 in order, port 1 late results
  assign wb_data = wb_result_r;
  assign port0_we = wb_retire && wb_rd_wr_r && !wb_late_r && !wb_mul_r;
  assign port1_we = late_wb_valid && !(!late_wb_fp && (late_wb_rd == 5'd0));

  assign rf_waddr = {late_wb_rd, wb_rd_r};
  assign rf_wdata = {late_wb_data, wb_data};
  assign rf_wpoison = {late_wb_poison, wb_poison_r};
  assign int_we = {port1_we && !late_wb_fp, port0_we && !wb_rd_fp_r};
  assign fp_we = {port1_we && late_wb_fp, port0_we && wb_rd_fp_r};

  alp_thread_late u_late (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_alloc        (lsu_alloc),
    .i_alloc_slot   (lsu_alloc_slot),
    .i_alloc_rd     (mem_insn_r[11:7]),
    .i_alloc_rd_wr  (mem_dec_r.rd_wr),
    .i_alloc_fp     (mem_dec_r.rd_fp),
    .i_alloc_size   (mem_dec_r.size),
    .i_alloc_signed (mem_dec_r.load_signed),
    .i_alloc_remote (lsu_alloc_remote),
    .i_alloc_miss   (mem_mop != MOP_SC),
    .o_alloc_gen    (alloc_gen),
    .i_commit       (wb_retire && wb_slot_r),
    .i_release      (wb_trap && wb_slot_r),
    .i_wb_slot      (wb_late_src_r[SLOT_W-1:0]),
    .i_lrsp_valid   (i_lrsp_valid),
    .i_lrsp         (i_lrsp),
    .i_rsp_valid    (i_rsp_valid),
    .i_rsp          (i_rsp),
    .i_tick         (i_tick),
    .i_fpu_rsp_valid(i_fpu_rsp_valid),
    .i_fpu_rsp      (i_fpu_rsp),
    .o_fpu_rsp_ready(o_fpu_rsp_ready),
    .o_fflags_valid (fflags_valid),
    .o_fflags       (fflags),
    .i_mul_next     (wb_valid_r && wb_mul_r),
    .i_mul_valid    (mul_write_r),
    .i_mul_rd       (mul_rd_r),
    .i_mul_data     (mul_result),
    .o_mul_hold     (mul_hold),
    .o_free         (slot_free),
    .o_busy         (slot_busy),
    .o_lost         (slots_lost),
    .o_full         (slot_full),
    .o_answer       (slot_answer),
    .o_through_open (slot_through_open),
    .o_through      (slot_through),
    .o_written      (slot_written),
    .o_grant        (late_grant),
    .o_data         (late_data),
    .o_poison       (slot_poison),
    .o_fpu_valid    (late_fpu_valid),
    .o_fpu_rd       (late_fpu_rd),
    .o_fpu_rd_fp    (late_fpu_rd_fp),
    .o_empty        (late_empty),
    .o_wb_valid     (late_wb_valid),
    .o_wb_rd        (late_wb_rd),
    .o_wb_fp        (late_wb_fp),
    .o_wb_data      (late_wb_data),
    .o_wb_poison    (late_wb_poison),
    .o_drop_local   (drop_local),
    .o_drop_switch  (drop_switch),
    .o_missed       (late_missed)
  );

  assign slot_data = late_data[LOAD_SLOTS-1:0];

  // Stale responses, counted in ERR_MESH. The two ports can drop one each in a cycle while
  // the count takes one a cycle, so a second drop is owed to the next cycle.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stale_pending_r <= '0;
    end else begin
      logic [2:0] stale_count;
      stale_count = 3'(drop_local || ack_stale_local) + 3'(drop_switch || ack_stale_switch)
                  + 3'(stale_pending_r) - 3'(o_rsp_stale);
      stale_pending_r <= (stale_count > 3'd3) ? 2'd3 : 2'(stale_count);
    end
  end

  assign o_rsp_stale = (stale_pending_r != '0);

  // performance events

  // retirement events travel with the instruction from MEM
  always_ff @(posedge i_clk) begin
    if (ex_valid_r && !mem_hold) begin
      mem_taken_r  <= ex_taken;
      mem_target_r <= ex_target[31:2];
    end
  end

  always_comb begin
    logic load;
    logic store;
    logic atomic;

    load = mem_is_mem && (mem_dec_r.mop == MOP_LOAD);
    store = mem_is_mem && (mem_dec_r.mop == MOP_STORE);
    atomic = mem_is_mem && ((mem_dec_r.mop == MOP_LR) || (mem_dec_r.mop == MOP_SC)
                            || (mem_dec_r.mop == MOP_AMO));
    mem_retire_events = '0;
    mem_retire_events[int'(HPM_LOAD)] = load;
    mem_retire_events[int'(HPM_STORE)] = store;
    mem_retire_events[int'(HPM_ATOMIC)] = atomic;
    mem_retire_events[int'(HPM_REMOTE)] = (load || store || atomic) && lsu_alloc_remote;
    mem_retire_events[int'(HPM_TAKEN)] = mem_taken_r;
    mem_retire_events[int'(HPM_FP)] = mem_dec_r.fp && !mem_is_mem;
    mem_retire_events[int'(HPM_MULDIV)] = (mem_dec_r.unit == UNIT_MUL)
                                       || (mem_is_fpu && !mem_dec_r.fp);
  end

  always_ff @(posedge i_clk) begin
    if (mem_live && !mem_stall) begin
      wb_retire_events_r <= mem_retire_events;
      wb_taken_r <= mem_taken_r;
      wb_target_r <= mem_target_r;
    end
  end

  // Registers of ID that wait for a load or an FPU result. This follows the hazard check but
  // names only the producer, so a wait behind a multiply or a CSR read counts in neither.
  always_comb begin
    logic in_ex;
    logic in_mem;
    logic in_wb;
    logic [SLOT_W-1:0] slot;
    logic rd_written;

    wait_load = 1'b0;
    wait_fpu = 1'b0;
    rd_written = 1'b0;
    for (int k = 0; k < OPNDS; k++) begin
      in_ex = ex_valid_r && ex_dec_r.rd_wr && (ex_insn_r[11:7] == id_src[k])
           && (ex_dec_r.rd_fp == id_src_fp[k]);
      in_mem = mem_valid_r && mem_dec_r.rd_wr && (mem_insn_r[11:7] == id_src[k])
            && (mem_dec_r.rd_fp == id_src_fp[k]);
      in_wb = wb_valid_r && wb_rd_wr_r && wb_late_r && (wb_rd_r == id_src[k])
           && (wb_rd_fp_r == id_src_fp[k]);
      slot = sb_src[k][SLOT_W-1:0];
      if (id_src_used[k]) begin
        if (in_ex) begin
          wait_load = wait_load || (ex_dec_r.unit == UNIT_MEM);
          wait_fpu  = wait_fpu || (ex_dec_r.unit == UNIT_FPU);
        end else if (in_mem) begin
          wait_load = wait_load || mem_is_mem;
          wait_fpu  = wait_fpu || mem_is_fpu;
        end else if (in_wb) begin
          wait_load = wait_load || (wb_late_src_r != LATE_FPU);
          wait_fpu  = wait_fpu || (wb_late_src_r == LATE_FPU);
        end else if (sb_pending[k] && (sb_src[k] == LATE_FPU)) begin
          wait_fpu = wait_fpu || !(late_fpu_valid && (late_fpu_rd == id_src[k])
                                   && (late_fpu_rd_fp == id_src_fp[k]));
        end else if (sb_pending[k]) begin
          wait_load = wait_load || !(slot_full[slot] || slot_written[slot]
                                     || (slot_busy[slot] && slot_answer[slot]));
        end
      end
    end

    if (id_dec.rd_wr) begin
      if (ex_valid_r && ex_dec_r.rd_wr && (ex_insn_r[11:7] == id_rd)
          && (ex_dec_r.rd_fp == id_dec.rd_fp)) begin
        wait_load = wait_load || (ex_dec_r.unit == UNIT_MEM);
        wait_fpu  = wait_fpu || (ex_dec_r.unit == UNIT_FPU);
      end
      if (mem_valid_r && mem_dec_r.rd_wr && (mem_insn_r[11:7] == id_rd)
          && (mem_dec_r.rd_fp == id_dec.rd_fp)) begin
        wait_load = wait_load || mem_is_mem;
        wait_fpu  = wait_fpu || mem_is_fpu;
      end
      if (wb_valid_r && wb_rd_wr_r && wb_late_r && (wb_rd_r == id_rd)
          && (wb_rd_fp_r == id_dec.rd_fp)) begin
        wait_load = wait_load || (wb_late_src_r != LATE_FPU);
        wait_fpu  = wait_fpu || (wb_late_src_r == LATE_FPU);
      end
      slot = sb_src[3][SLOT_W-1:0];
      rd_written = (sb_src[3] == LATE_FPU)
                 ? (late_grant[LOAD_SLOTS] && (late_fpu_rd == id_rd) && (late_fpu_rd_fp == id_dec.rd_fp))
                 : (late_grant[{1'b0, slot}] || slot_written[slot]);
      if (sb_pending[3] && !rd_written) begin
        if (sb_src[3] == LATE_FPU) begin
          wait_fpu = 1'b1;
        end else begin
          wait_load = wait_load || !(slot_busy[slot] && slot_answer[slot] && slot_through_open[slot]
                                     && !two_answers);
        end
      end
    end
  end

  assign wfi_wait = mem_hold && (mem_dec_r.unit == UNIT_WFI);

  always_comb begin
    hpm_events = wb_retire ? wb_retire_events_r : '0;
    hpm_events[int'(HPM_MISS)] = late_missed;
    hpm_events[int'(HPM_STALL_LOAD)] = id_valid_r && !id_issue && wait_load;
    hpm_events[int'(HPM_STALL_FPU)] = id_valid_r && !id_issue
                             && (wait_fpu || (mem_hold && mem_is_fpu));
    hpm_events[int'(HPM_MEM_WAIT)] = o_req_valid && !i_req_ready;
    hpm_events[int'(HPM_FETCH_EMPTY)] = (run_r == RUN_ACTIVE) && !if_valid && !wfi_wait;
    hpm_events[int'(HPM_TRAP)] = wb_trap;
    hpm_events[int'(HPM_WFI)] = wfi_wait;
    hpm_events[int'(HPM_ORDER)] = mem_hold && (((mem_dec_r.unit == UNIT_FENCE)
                                          || (mem_dec_r.unit == UNIT_FENCE_I))
                                         || (mem_is_mem && lsu_order_wait));
  end

  // trace events, registered after WB
  always_comb begin
    trace_evt_nxt = '0;
    if (wb_retire) begin
      trace_evt_nxt.retire = 1'b1;
      trace_evt_nxt.taken  = wb_taken_r;
      trace_evt_nxt.mret   = wb_mret_r;
      if (wb_taken_r) begin
        trace_evt_nxt.target = wb_target_r;
      end else if (wb_mret_r) begin
        trace_evt_nxt.target = mepc[31:2];
      end else begin
        trace_evt_nxt.target = wb_pc_next_r[31:2];
      end
    end
    if (wb_trap) begin
      trace_evt_nxt.trap = 1'b1;
      trace_evt_nxt.cause_irq = wb_cause[XLEN-1];
      trace_evt_nxt.cause_code = wb_cause[5:0];
      trace_evt_nxt.epc = wb_pc_r[31:2];
      trace_evt_nxt.target = trap_pc[31:2];
    end
    if (start) begin
      trace_evt_nxt.start  = 1'b1;
      trace_evt_nxt.target = i_boot_pc[31:2];
    end
    trace_evt_nxt.stop = stop_done;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      trace_evt_r <= '0;
    end else begin
      trace_evt_r <= trace_evt_nxt;
    end
  end

  assign o_trace_evt = trace_evt_r;

  // verification trace

  assign trace_retire_valid = wb_valid_r;
  assign trace_retire_pc = wb_pc_r;
  assign trace_retire_insn = wb_insn_r;
  assign trace_retire_trap = wb_trap;
  assign trace_wb_valid = {port1_we, port0_we};
  assign trace_wb_rd = rf_waddr;
  assign trace_wb_fp = {late_wb_fp, wb_rd_fp_r};
  assign trace_wb_data = rf_wdata;
  assign trace_wb_poison = rf_wpoison;

  // assertions: an FPU request waits in MEM unchanged until it is taken
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_fpu_req_valid && !i_fpu_req_ready |=> o_fpu_req_valid && $stable(
      o_fpu_req
  ));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_fpu_rsp_valid |-> (fpu_count_r != '0));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(mem_go && o_fpu_req_valid));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   wb_flush |-> !o_fpu_req_valid && !mem_go && !csr_commit);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_stopped |-> !o_fetch_valid && !ex_valid_r && !mem_valid_r);

  // The register files do not forward port 1, so an issuing reader of a register that port
  // 1 writes in this cycle must take the value from its late source.
  for (genvar k = 0; k < OPNDS; k++) begin : g_late_read_check
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     id_issue && id_src_used[k] && port1_we && !mul_write_r
                     && (late_wb_rd == id_src[k]) && (late_wb_fp == id_src_fp[k])
                     |-> (id_sel[k] != OPND_REG));
  end

  // the write-after-write release names the same write as port 1 does
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   id_valid_r && id_dec.rd_wr && sb_pending[3] && port1_we
                   && (late_wb_rd == id_rd) && (late_wb_fp == id_dec.rd_fp)
                   |-> ((sb_src[3] == LATE_FPU) ? late_grant[LOAD_SLOTS]
                        : (late_grant[{1'b0, sb_src[3][SLOT_W-1:0]}]
                           || slot_written[sb_src[3][SLOT_W-1:0]])));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   id_issue && id_dec.rd_wr && sb_pending[3]
                   |-> (port1_we && (late_wb_rd == id_rd) && (late_wb_fp == id_dec.rd_fp))
                   || ((sb_src[3] != LATE_FPU) && slot_through[sb_src[3][SLOT_W-1:0]]));

  // only JAL and branches are predicted, and a predicted JAL never redirects from EX
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   ex_valid_r && ex_predict_r |-> (ex_dec_r.unit == UNIT_BRANCH)
                   || (ex_dec_r.unit == UNIT_JAL));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   ex_valid_r && ex_predict_r && (ex_dec_r.unit == UNIT_JAL) |-> !ex_redirect);

  // the registered JALR redirect finds EX empty
  assert property (@(posedge i_clk) disable iff (!i_rst_n) jalr_redirect_r |-> !ex_valid_r);

  // an interrupt never takes back what MEM has started
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   mem_irq |-> !mem_go && !o_fpu_req_valid && !csr_commit);

  // decode: an illegal encoding does nothing but trap, a legal one names a unit
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   id_valid_r && id_dec_raw.illegal |-> (id_dec_raw.unit == UNIT_ALU)
                   && !id_dec_raw.rd_wr && !id_dec_raw.fp && !id_dec_raw.csr_write
                   && ({id_dec_raw.rs3_used, id_dec_raw.rs2_used, id_dec_raw.rs1_used} == '0));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   id_valid_r && !id_dec_raw.illegal |-> (id_dec_raw.unit <= UNIT_WFI));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   id_valid_r && !id_dec_raw.illegal
                   && (id_dec_raw.rd_fp || id_dec_raw.rs1_fp || id_dec_raw.rs2_fp
                       || id_dec_raw.rs3_used || id_dec_raw.has_rm) |-> id_dec_raw.fp);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   id_valid_r && id_dec_raw.rs3_used |-> (id_dec_raw.unit == UNIT_FPU));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   id_valid_r && (id_dec_raw.aq || id_dec_raw.rl)
                   |-> (id_dec_raw.unit == UNIT_MEM) && ((id_dec_raw.mop == MOP_LR)
                   || (id_dec_raw.mop == MOP_SC) || (id_dec_raw.mop == MOP_AMO)));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   id_valid_r && id_dec_raw.csr_write |-> (id_dec_raw.unit == UNIT_CSR));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   id_valid_r && id_dec_raw.rd_wr && !id_dec_raw.rd_fp |-> (id_rd != 5'd0));

  // execute: control flow and addresses against their definitions
  logic check_equal;
  logic check_less;
  logic check_less_unsigned;
  logic check_cond;

  assign check_equal = (ex_opnd[0] == ex_opnd[1]);
  assign check_less = ($signed(ex_opnd[0]) < $signed(ex_opnd[1]));
  assign check_less_unsigned = (ex_opnd[0] < ex_opnd[1]);

  always_comb begin
    unique case (ex_dec_r.funct3)
      3'd0: check_cond = check_equal;
      3'd1: check_cond = !check_equal;
      3'd4: check_cond = check_less;
      3'd5: check_cond = !check_less;
      3'd6: check_cond = check_less_unsigned;
      default: check_cond = !check_less_unsigned;
    endcase
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   ex_valid_r && (ex_dec_r.unit == UNIT_JAL) |-> ex_taken
                   && (ex_target == ex_pc_r + ex_dec_r.imm) && (ex_result == ex_pc_r + 64'd4));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   ex_valid_r && (ex_dec_r.unit == UNIT_JALR) |-> ex_taken
                   && (ex_target == ((ex_opnd[0] + ex_dec_r.imm) & ~64'd1))
                   && (ex_result == ex_pc_r + 64'd4));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   ex_valid_r && (ex_dec_r.unit == UNIT_BRANCH)
                   |-> (ex_target == ex_pc_r + ex_dec_r.imm) && (ex_taken == check_cond));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   ex_valid_r && !((ex_dec_r.unit == UNIT_BRANCH) || (ex_dec_r.unit == UNIT_JAL)
                   || (ex_dec_r.unit == UNIT_JALR)) |-> !ex_taken);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   ex_valid_r && (ex_dec_r.unit == UNIT_MEM)
                   |-> (ex_addr == ex_opnd[0] + ex_dec_r.imm));
  a_wb_pc_next :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   wb_valid_r |-> (wb_pc_next_r == wb_pc_r + 64'd4));

  // trace events: one kind a cycle, a stop only after running, nothing issues under the hold
  // or in the cycle after a start
  a_trace_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {trace_evt_r.retire, trace_evt_r.trap, trace_evt_r.start, trace_evt_r.stop}
  ));
  a_trace_stop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) trace_evt_r.stop |-> o_stopped && $past(
      !o_stopped
  ));
  a_trace_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   trace_evt_r.taken || trace_evt_r.mret |-> trace_evt_r.retire);
  a_trace_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_trace_hold |=> !id_issue);
  a_trace_start_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) start |-> !id_issue ##1 !id_issue);

endmodule
