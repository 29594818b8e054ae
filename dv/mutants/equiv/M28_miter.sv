module alp_equiv_late_miter
  import alp_pkg::*;
  import alp_thread_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic               i_alloc,
    input logic  [SLOT_W-1:0] i_alloc_slot,
    input logic  [       4:0] i_alloc_rd,
    input logic               i_alloc_rd_wr,
    input logic               i_alloc_fp,
    input size_e              i_alloc_size,
    input logic               i_alloc_signed,
    input logic               i_alloc_remote,
    input logic               i_alloc_miss,
    input logic               i_commit,
    input logic               i_release,
    input logic  [SLOT_W-1:0] i_wb_slot,
    input logic               i_lrsp_valid,
    input crsp_t              i_lrsp,
    input logic               i_rsp_valid,
    input crsp_t              i_rsp,
    input logic               i_tick,
    input logic               i_fpu_rsp_valid,
    input frsp_t              i_fpu_rsp
);

  // every output of the unit, gold first
  typedef struct packed {
    logic [GEN_W-1:0] alloc_gen;
    logic fpu_rsp_ready;
    logic fflags_valid;
    logic [4:0] fflags;
    logic [LOAD_SLOTS-1:0] free;
    logic [LOAD_SLOTS-1:0] busy;
    logic lost;
    logic [LOAD_SLOTS-1:0] full;
    logic [LOAD_SLOTS-1:0] answer;
    logic [LOAD_SLOTS-1:0] through_open;
    logic [LOAD_SLOTS-1:0] through;
    logic [LOAD_SLOTS-1:0] written;
    logic [LATE_SRCS-1:0] grant;
    logic [LATE_SRCS-1:0][XLEN-1:0] data;
    logic [LOAD_SLOTS-1:0] poison;
    logic fpu_valid;
    logic [4:0] fpu_rd;
    logic fpu_rd_fp;
    logic empty;
    logic wb_valid;
    logic [4:0] wb_rd;
    logic wb_fp;
    logic [XLEN-1:0] wb_data;
    logic wb_poison;
    logic drop_local;
    logic drop_switch;
    logic missed;
  } late_out_t;

  late_out_t gold;
  late_out_t gate;

  alp_thread_late u_gold (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_alloc        (i_alloc),
      .i_alloc_slot   (i_alloc_slot),
      .i_alloc_rd     (i_alloc_rd),
      .i_alloc_rd_wr  (i_alloc_rd_wr),
      .i_alloc_fp     (i_alloc_fp),
      .i_alloc_size   (i_alloc_size),
      .i_alloc_signed (i_alloc_signed),
      .i_alloc_remote (i_alloc_remote),
      .i_alloc_miss   (i_alloc_miss),
      .o_alloc_gen    (gold.alloc_gen),
      .i_commit       (i_commit),
      .i_release      (i_release),
      .i_wb_slot      (i_wb_slot),
      .i_lrsp_valid   (i_lrsp_valid),
      .i_lrsp         (i_lrsp),
      .i_rsp_valid    (i_rsp_valid),
      .i_rsp          (i_rsp),
      .i_tick         (i_tick),
      .i_fpu_rsp_valid(i_fpu_rsp_valid),
      .i_fpu_rsp      (i_fpu_rsp),
      .o_fpu_rsp_ready(gold.fpu_rsp_ready),
      .o_fflags_valid (gold.fflags_valid),
      .o_fflags       (gold.fflags),
      .o_free         (gold.free),
      .o_busy         (gold.busy),
      .o_lost         (gold.lost),
      .o_full         (gold.full),
      .o_answer       (gold.answer),
      .o_through_open (gold.through_open),
      .o_through      (gold.through),
      .o_written      (gold.written),
      .o_grant        (gold.grant),
      .o_data         (gold.data),
      .o_poison       (gold.poison),
      .o_fpu_valid    (gold.fpu_valid),
      .o_fpu_rd       (gold.fpu_rd),
      .o_fpu_rd_fp    (gold.fpu_rd_fp),
      .o_empty        (gold.empty),
      .o_wb_valid     (gold.wb_valid),
      .o_wb_rd        (gold.wb_rd),
      .o_wb_fp        (gold.wb_fp),
      .o_wb_data      (gold.wb_data),
      .o_wb_poison    (gold.wb_poison),
      .o_drop_local   (gold.drop_local),
      .o_drop_switch  (gold.drop_switch),
      .o_missed       (gold.missed)
  );

  alp_thread_late_gate u_gate (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_alloc        (i_alloc),
      .i_alloc_slot   (i_alloc_slot),
      .i_alloc_rd     (i_alloc_rd),
      .i_alloc_rd_wr  (i_alloc_rd_wr),
      .i_alloc_fp     (i_alloc_fp),
      .i_alloc_size   (i_alloc_size),
      .i_alloc_signed (i_alloc_signed),
      .i_alloc_remote (i_alloc_remote),
      .i_alloc_miss   (i_alloc_miss),
      .o_alloc_gen    (gate.alloc_gen),
      .i_commit       (i_commit),
      .i_release      (i_release),
      .i_wb_slot      (i_wb_slot),
      .i_lrsp_valid   (i_lrsp_valid),
      .i_lrsp         (i_lrsp),
      .i_rsp_valid    (i_rsp_valid),
      .i_rsp          (i_rsp),
      .i_tick         (i_tick),
      .i_fpu_rsp_valid(i_fpu_rsp_valid),
      .i_fpu_rsp      (i_fpu_rsp),
      .o_fpu_rsp_ready(gate.fpu_rsp_ready),
      .o_fflags_valid (gate.fflags_valid),
      .o_fflags       (gate.fflags),
      .o_free         (gate.free),
      .o_busy         (gate.busy),
      .o_lost         (gate.lost),
      .o_full         (gate.full),
      .o_answer       (gate.answer),
      .o_through_open (gate.through_open),
      .o_through      (gate.through),
      .o_written      (gate.written),
      .o_grant        (gate.grant),
      .o_data         (gate.data),
      .o_poison       (gate.poison),
      .o_fpu_valid    (gate.fpu_valid),
      .o_fpu_rd       (gate.fpu_rd),
      .o_fpu_rd_fp    (gate.fpu_rd_fp),
      .o_empty        (gate.empty),
      .o_wb_valid     (gate.wb_valid),
      .o_wb_rd        (gate.wb_rd),
      .o_wb_fp        (gate.wb_fp),
      .o_wb_data      (gate.wb_data),
      .o_wb_poison    (gate.wb_poison),
      .o_drop_local   (gate.drop_local),
      .o_drop_switch  (gate.drop_switch),
      .o_missed       (gate.missed)
  );

  // the first cycle is a reset; later resets are free
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  always_comb begin
    if (!started_r) begin
      assume (!i_rst_n);
    end
  end

  always_comb begin
    assert (gold == gate);
  end

endmodule
