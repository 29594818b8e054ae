module alp_ctrl_gls_tb;

  localparam int unsigned RESET_CYCLES = 16;
  localparam int unsigned CHECK_CYCLES = 64;

  logic i_clk;
  logic i_rst_n;

  // idle inputs
  logic [3:0] i_cluster_id = 4'd5;
  logic [21:0] i_lw_addr = '0;
  logic [31:0] i_lw_data = '0;
  logic [3:0] i_lw_strb = '0;
  logic [21:0] i_lr_addr = '0;
  logic [125:0] i_req = '0;
  logic [292:0] i_mrsp = '0;
  logic [31:0] i_running = '0;
  logic [31:0] i_stopped = '0;
  logic [11:0] i_err_corrected = '0;
  logic [11:0] i_err_uncorrected = '0;
  logic [11:0] i_err_tag = '0;
  logic [5:0] i_err_mesh = '0;
  logic [7:0] i_err_stale = '0;
  logic [3:0] i_block_err_corrected = '0;
  logic [3:0] i_block_err_uncorrected = '0;
  logic [9:0] i_trace_wptr = '0;
  logic [31:0] i_trace_lost = '0;
  logic [63:0] i_trace_data = '0;
  logic [9:0] i_trace_data_ptr = '0;

  // payloads, free to hold x while their valid is low, so never read
  // verilator lint_off UNUSEDSIGNAL
  logic [31:0] o_lr_rsp_data;
  logic [83:0] o_rsp;
  logic [308:0] o_mreq;
  logic [63:0] o_block_cmd;
  // verilator lint_on UNUSEDSIGNAL

  // control outputs
  logic o_lw_ready;
  logic o_lw_rsp_valid;
  logic o_lw_rsp_err;
  logic o_lr_ready;
  logic o_lr_rsp_valid;
  logic o_lr_rsp_err;
  logic o_req_ready;
  logic o_rsp_valid;
  logic o_mreq_valid;
  logic [31:0] o_boot_pc;
  logic [31:0] o_start;
  logic [31:0] o_stop;
  logic [31:0] o_msip;
  logic o_tick;
  logic [31:0] o_thread_enable;
  logic [3:0] o_bar_scope;
  logic [31:0] o_mbar_preset_valid;
  logic [7:0] o_mbar_preset;
  logic o_bar_join;
  logic [7:0] o_bank_defect;
  logic [21:0] o_mem_size;
  logic [23:0] o_slice_subst;
  logic o_block_cmd_valid;
  logic o_irq;
  logic o_trace_enable;
  logic o_trace_stall;
  logic o_trace_stop_mode;
  logic [31:0] o_trace_mask;
  logic [9:0] o_trace_rptr;
  logic o_trace_lost_clear;

  alp_ctrl u_dut (
      .i_clk                  (i_clk),
      .i_rst_n                (i_rst_n),
      .i_cluster_id           (i_cluster_id),
      .i_lw_valid             (1'b0),
      .o_lw_ready             (o_lw_ready),
      .i_lw_addr              (i_lw_addr),
      .i_lw_data              (i_lw_data),
      .i_lw_strb              (i_lw_strb),
      .o_lw_rsp_valid         (o_lw_rsp_valid),
      .o_lw_rsp_err           (o_lw_rsp_err),
      .i_lw_rsp_ready         (1'b1),
      .i_lr_valid             (1'b0),
      .o_lr_ready             (o_lr_ready),
      .i_lr_addr              (i_lr_addr),
      .o_lr_rsp_valid         (o_lr_rsp_valid),
      .o_lr_rsp_data          (o_lr_rsp_data),
      .o_lr_rsp_err           (o_lr_rsp_err),
      .i_lr_rsp_ready         (1'b1),
      .i_req_valid            (1'b0),
      .o_req_ready            (o_req_ready),
      .i_req                  (i_req),
      .o_rsp_valid            (o_rsp_valid),
      .o_rsp                  (o_rsp),
      .i_rsp_ready            (1'b1),
      .o_mreq_valid           (o_mreq_valid),
      .o_mreq                 (o_mreq),
      .i_mreq_ready           (1'b1),
      .i_mrsp_valid           (1'b0),
      .i_mrsp                 (i_mrsp),
      .i_mem_ready            (1'b1),
      .o_boot_pc              (o_boot_pc),
      .o_start                (o_start),
      .o_stop                 (o_stop),
      .i_running              (i_running),
      .i_stopped              (i_stopped),
      .o_msip                 (o_msip),
      .o_tick                 (o_tick),
      .o_thread_enable        (o_thread_enable),
      .o_bar_scope            (o_bar_scope),
      .o_mbar_preset_valid    (o_mbar_preset_valid),
      .o_mbar_preset          (o_mbar_preset),
      .o_bar_join             (o_bar_join),
      .o_bank_defect          (o_bank_defect),
      .o_mem_size             (o_mem_size),
      .o_slice_subst          (o_slice_subst),
      .i_block_idle           (1'b1),
      .i_err_corrected        (i_err_corrected),
      .i_err_uncorrected      (i_err_uncorrected),
      .i_err_tag              (i_err_tag),
      .i_err_mesh             (i_err_mesh),
      .i_err_axi              (1'b0),
      .i_err_stale            (i_err_stale),
      .o_irq                  (o_irq),
      .o_block_cmd_valid      (o_block_cmd_valid),
      .o_block_cmd            (o_block_cmd),
      .i_block_done           (1'b0),
      .i_block_err            (1'b0),
      .i_block_err_corrected  (i_block_err_corrected),
      .i_block_err_uncorrected(i_block_err_uncorrected),
      .o_trace_enable         (o_trace_enable),
      .o_trace_stall          (o_trace_stall),
      .o_trace_stop_mode      (o_trace_stop_mode),
      .o_trace_mask           (o_trace_mask),
      .o_trace_rptr           (o_trace_rptr),
      .o_trace_lost_clear     (o_trace_lost_clear),
      .i_trace_active         (1'b0),
      .i_trace_full           (1'b0),
      .i_trace_stopped        (1'b0),
      .i_trace_wrapped        (1'b0),
      .i_trace_wptr           (i_trace_wptr),
      .i_trace_lost           (i_trace_lost),
      .i_trace_full_set       (1'b0),
      .i_trace_stopped_set    (1'b0),
      .i_trace_data           (i_trace_data),
      .i_trace_data_valid     (1'b0),
      .i_trace_data_ptr       (i_trace_data_ptr)
  );

  initial begin
    i_clk = 1'b0;
    forever #1.25 i_clk = ~i_clk;
  end

  logic [316:0] control;
  assign control = {
    o_lw_ready,
    o_lw_rsp_valid,
    o_lw_rsp_err,
    o_lr_ready,
    o_lr_rsp_valid,
    o_lr_rsp_err,
    o_req_ready,
    o_rsp_valid,
    o_mreq_valid,
    o_boot_pc,
    o_start,
    o_stop,
    o_msip,
    o_tick,
    o_thread_enable,
    o_bar_scope,
    o_mbar_preset_valid,
    o_mbar_preset,
    o_bar_join,
    o_bank_defect,
    o_mem_size,
    o_slice_subst,
    o_block_cmd_valid,
    o_irq,
    o_trace_enable,
    o_trace_stall,
    o_trace_stop_mode,
    o_trace_mask,
    o_trace_rptr,
    o_trace_lost_clear
  };

  int unsigned failures = 0;

  initial begin
    i_rst_n = 1'b0;
    repeat (RESET_CYCLES) @(posedge i_clk);
    @(negedge i_clk);
    i_rst_n = 1'b1;

    for (int unsigned cycle = 0; cycle < CHECK_CYCLES; cycle++) begin
      @(negedge i_clk);
      if ($isunknown(control)) begin
        failures++;
        if (failures <= 8) begin
          $display("gls: cycle %0d after reset, unknown control bits %b", cycle, control);
        end
      end
    end

    if (failures == 0) begin
      $display("gls alp_ctrl: PASS, every control output known for %0d cycles after reset",
               CHECK_CYCLES);
    end else begin
      $error("gls alp_ctrl: FAIL, unknown control outputs in %0d of %0d cycles", failures,
             CHECK_CYCLES);
    end
    $finish;
  end

endmodule
