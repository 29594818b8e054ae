module alp_thread_csr
  import alp_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,

  input logic [XLEN-1:0] i_hartid,

  // start: reset every CSR but mbar; stop: clear mbar
  input logic i_start,
  input logic i_stop_clear,
  input logic i_mbar_preset_valid,
  input logic [MBAR_W-1:0] i_mbar_preset,

  // CSR instruction in MEM; the write takes effect when i_csr_commit is set
  input  logic            i_csr_valid,
  input  logic [     1:0] i_csr_op,
  input  logic [    11:0] i_csr_addr,
  input  logic [XLEN-1:0] i_csr_wdata,
  input  logic            i_csr_wpoison,
  input  logic            i_csr_write,
  input  logic            i_csr_commit,
  output logic [XLEN-1:0] o_csr_rdata,
  output logic            o_csr_rpoison,
  output logic            o_csr_illegal,

  // traps and returns, taken as the instruction reaches WB
  input  logic            i_trap,
  input  logic [XLEN-1:0] i_trap_cause,
  // instructions are 4-byte aligned
  // verilator lint_off UNUSEDSIGNAL
  input  logic [XLEN-1:0] i_trap_epc,
  // verilator lint_on UNUSEDSIGNAL
  input  logic [XLEN-1:0] i_trap_tval,
  input  logic            i_mret,
  output logic [XLEN-1:0] o_trap_pc,
  output logic [XLEN-1:0] o_mepc,

  // interrupts
  input  logic            i_msip,
  output logic            o_irq_take,
  output logic [XLEN-1:0] o_irq_cause,
  output logic            o_wfi_wake,

  // state used by the pipeline
  output logic             o_priv_m,
  output logic             o_ld_priv_m,
  output logic             o_tw,
  output logic [1:0]       o_fs,
  output logic [2:0]       o_frm,
  output logic [6:0]       o_mcounteren,
  output logic [1:0]       o_cbie,
  output logic             o_cbcfe,
  output logic [7:0][ 7:0] o_pmp_cfg,
  output logic [7:0][29:0] o_pmp_addr,

  // events
  input logic [1:0] i_retire,
  input logic       i_fflags_valid,
  input logic [4:0] i_fflags,
  input logic       i_fs_dirty,
  input logic       i_store_err,
  input logic [15:0] i_hpm_events,

  // barrier CSR
  output logic [MBAR_W-1:0] o_mbar,
  input  logic [MBAR_W-1:0] i_mbar_view
);

  // addresses
  localparam logic [11:0] CSR_FFLAGS = 12'h001;
  localparam logic [11:0] CSR_FRM = 12'h002;
  localparam logic [11:0] CSR_FCSR = 12'h003;
  localparam logic [11:0] CSR_CYCLE = 12'hC00;
  localparam logic [11:0] CSR_TIME = 12'hC01;
  localparam logic [11:0] CSR_INSTRET = 12'hC02;
  localparam logic [11:0] CSR_MSTATUS = 12'h300;
  localparam logic [11:0] CSR_MISA = 12'h301;
  localparam logic [11:0] CSR_MIE = 12'h304;
  localparam logic [11:0] CSR_MTVEC = 12'h305;
  localparam logic [11:0] CSR_MCOUNTEREN = 12'h306;
  localparam logic [11:0] CSR_MENVCFG = 12'h30A;
  localparam logic [11:0] CSR_MSCRATCH = 12'h340;
  localparam logic [11:0] CSR_MEPC = 12'h341;
  localparam logic [11:0] CSR_MCAUSE = 12'h342;
  localparam logic [11:0] CSR_MTVAL = 12'h343;
  localparam logic [11:0] CSR_MIP = 12'h344;
  localparam logic [11:0] CSR_PMPCFG0 = 12'h3A0;
  localparam logic [11:0] CSR_PMPCFG2 = 12'h3A2;
  localparam logic [11:0] CSR_PMPADDR_LOW = 12'b0011_1011_0???;
  localparam logic [11:0] CSR_PMPADDR_HIGH = 12'b0011_1011_1???;
  localparam logic [11:0] CSR_MCYCLE = 12'hB00;
  localparam logic [11:0] CSR_MINSTRET = 12'hB02;
  localparam logic [11:0] CSR_MVENDORID = 12'hF11;
  localparam logic [11:0] CSR_MARCHID = 12'hF12;
  localparam logic [11:0] CSR_MIMPID = 12'hF13;
  localparam logic [11:0] CSR_MHARTID = 12'hF14;

  localparam logic [1:0] OP_RW = 2'd1;
  localparam logic [1:0] OP_RS = 2'd2;
  localparam logic [1:0] OP_RC = 2'd3;

  // mstatus fields
  localparam int unsigned MS_MIE = 3;
  localparam int unsigned MS_MPIE = 7;
  localparam int unsigned MS_MPP_LSB = 11;
  localparam int unsigned MS_FS_LSB = 13;
  localparam int unsigned MS_MPRV = 17;
  localparam int unsigned MS_TW = 21;
  localparam int unsigned MS_UXL_LSB = 32;
  localparam int unsigned MS_SD = 63;
  localparam logic [1:0] XL_64 = 2'd2;
  localparam logic [1:0] PRIV_M = 2'b11;
  localparam logic [1:0] PRIV_U = 2'b00;
  localparam logic [1:0] FS_OFF = 2'b00;
  localparam logic [1:0] FS_DIRTY = 2'b11;

  // RV64 A D F I M U
  localparam logic [XLEN-1:0] MISA_VALUE = 64'h8000_0000_0010_1129;

  localparam int unsigned MSI = 3;
  localparam logic [XLEN-1:0] CAUSE_MSI = {1'b1, 59'd0, 4'(MSI)};
  localparam int unsigned CAUSE_W = 6;

  localparam int unsigned CBIE_LSB = 4;
  localparam int unsigned CBCFE = 6;
  localparam logic [1:0] CBIE_RESERVED = 2'b10;

  // pmp
  localparam int unsigned PMP_ENTRIES = 8;
  localparam int unsigned PMP_ADDR_W = 30;
  localparam int unsigned CFG_R = 0;
  localparam int unsigned CFG_W = 1;
  localparam int unsigned CFG_A_LSB = 3;
  localparam int unsigned CFG_L = 7;
  localparam logic [1:0] A_TOR = 2'b01;
  localparam logic [1:0] A_NA4 = 2'b10;
  localparam logic [1:0] A_NAPOT = 2'b11;
  localparam logic [7:0] CFG_MASK = 8'h9F;

  localparam int unsigned HALF_W = XLEN / 2;
  localparam int unsigned MCOUNTEREN_W = 7;
  localparam int unsigned COUNTEREN_CY = 0;
  localparam int unsigned COUNTEREN_TM = 1;
  localparam int unsigned COUNTEREN_IR = 2;
  localparam int unsigned COUNTEREN_HPM_LAST = 6;
  localparam logic [6:0] GROUP_USER_COUNTER = 7'b1100_000;

  // state
  logic priv_m_r;
  logic mie_r;
  logic mpie_r;
  logic mpp_m_r;
  logic [1:0] fs_r;
  logic mprv_r;
  logic tw_r;
  logic msie_r;
  logic [XLEN-1:2] mtvec_base_r;
  logic mtvec_vectored_r;
  logic [XLEN-1:2] mepc_r;
  logic mcause_irq_r;
  logic [CAUSE_W-1:0] mcause_code_r;
  logic [XLEN-1:0] mtval_r;
  logic [XLEN-1:0] mscratch_r;
  logic mscratch_poison_r;
  logic [MCOUNTEREN_W-1:0] mcounteren_r;
  logic [1:0] cbie_r;
  logic cbcfe_r;
  logic [4:0] fflags_r;
  logic [2:0] frm_r;
  logic [HALF_W-1:0] mcycle_low_r;
  logic [HALF_W-1:0] mcycle_high_r;
  logic mcycle_wrap_r;
  logic [HALF_W-1:0] minstret_low_r;
  logic [HALF_W-1:0] minstret_high_r;
  logic minstret_top_r;
  logic minstret_written_r;
  logic [PMP_ENTRIES-1:0][7:0] pmp_cfg_r;
  logic [PMP_ENTRIES-1:0][PMP_ADDR_W-1:2] pmp_addr_r;
  logic [MBAR_W-1:0] mbar_r;
  logic msterr_r;

  logic priv_m_nxt;
  logic mie_nxt;
  logic mpie_nxt;
  logic mpp_m_nxt;
  logic [1:0] fs_nxt;
  logic mprv_nxt;
  logic tw_nxt;
  logic msie_nxt;
  logic [XLEN-1:2] mtvec_base_nxt;
  logic mtvec_vectored_nxt;
  logic [XLEN-1:2] mepc_nxt;
  logic mcause_irq_nxt;
  logic [CAUSE_W-1:0] mcause_code_nxt;
  logic [XLEN-1:0] mtval_nxt;
  logic [XLEN-1:0] mscratch_nxt;
  logic mscratch_poison_nxt;
  logic [MCOUNTEREN_W-1:0] mcounteren_nxt;
  logic [1:0] cbie_nxt;
  logic cbcfe_nxt;
  logic [4:0] fflags_nxt;
  logic [2:0] frm_nxt;
  logic mcycle_write;
  logic minstret_write;
  logic minstret_written_nxt;
  logic [PMP_ENTRIES-1:0][7:0] pmp_cfg_nxt;
  logic [PMP_ENTRIES-1:0][PMP_ADDR_W-1:2] pmp_addr_nxt;
  logic [MBAR_W-1:0] mbar_nxt;
  logic msterr_nxt;

  // pmp register views
  logic [PMP_ENTRIES-1:0][PMP_ADDR_W-1:0] pmp_addr_view;
  logic [PMP_ENTRIES-1:0] pmp_cfg_locked;
  logic [PMP_ENTRIES-1:1] pmp_cfg_tor;
  logic [PMP_ENTRIES-1:0] pmp_addr_locked;

  always_comb begin
    for (int i = 0; i < PMP_ENTRIES; i++) begin
      pmp_cfg_locked[i] = pmp_cfg_r[i][CFG_L];
      // 32-byte grain: low bits read as ones for NAPOT and as zeros otherwise
      if (pmp_cfg_r[i][CFG_A_LSB+1]) begin
        pmp_addr_view[i] = {pmp_addr_r[i], 2'b11};
      end else begin
        pmp_addr_view[i] = {pmp_addr_r[i][PMP_ADDR_W-1:3], 3'b000};
      end
    end
    for (int i = 1; i < PMP_ENTRIES; i++) begin
      pmp_cfg_tor[i] = (pmp_cfg_r[i][CFG_A_LSB+:2] == A_TOR);
    end
  end

  // a locked TOR entry also locks the address below it
  assign pmp_addr_locked = pmp_cfg_locked | {1'b0, pmp_cfg_locked[PMP_ENTRIES-1:1] & pmp_cfg_tor};

  // The instructions retiring in WB are older than the CSR access in MEM, so
  // reads see their count, flags and FS state. The instruction that wrote
  // minstret does not count its own retirement.
  logic [1:0] retire_count;
  logic [4:0] fflags_view;
  logic inhibit_cycle;
  logic inhibit_instret;

  assign retire_count = inhibit_instret ? 2'd0
                      : i_retire - 2'((i_retire != '0) && minstret_written_r);
  assign fflags_view  = fflags_r | (i_fflags_valid ? i_fflags : '0);

  // Each counter is kept as two 32-bit words. A flag register tells that the low word is
  // about to wrap, so the high word counts from registers alone and no path holds a 64-bit
  // carry chain. Both words change in the same cycle, so a read sees one value.
  logic [XLEN-1:0] mcycle_value;

  assign mcycle_value = {mcycle_high_r, mcycle_low_r};

  // minstret view, the increments chosen by the retirement count
  logic [HALF_W-1:0] minstret_low_one;
  logic [HALF_W-1:0] minstret_low_two;
  logic [HALF_W-1:0] minstret_high_one;
  logic minstret_carry;
  logic [HALF_W-1:0] minstret_low_view;
  logic [HALF_W-1:0] minstret_high_view;
  logic [XLEN-1:0] minstret_view;

  assign minstret_low_one  = minstret_low_r + HALF_W'(1);
  assign minstret_low_two  = minstret_low_r + HALF_W'(2);
  assign minstret_high_one = minstret_high_r + HALF_W'(1);

  // minstret_top_r holds while the low word is 2^32 - 2 or more, and at most two retire
  assign minstret_carry = minstret_top_r && (retire_count[1] || (retire_count[0] && minstret_low_r[0]));

  always_comb begin
    unique case (retire_count)
      2'd1: minstret_low_view = minstret_low_one;
      2'd2: minstret_low_view = minstret_low_two;
      default: minstret_low_view = minstret_low_r;
    endcase
  end

  assign minstret_high_view = minstret_carry ? minstret_high_one : minstret_high_r;
  assign minstret_view = {minstret_high_view, minstret_low_view};

  logic [1:0] fs_view;

  assign fs_view = ((i_fflags_valid || i_fs_dirty) && fs_r != FS_OFF) ? FS_DIRTY : fs_r;

  // read and access check
  logic [XLEN-1:0] mstatus_value;
  logic [XLEN-1:0] read_value;
  logic known;
  logic fp_csr;
  logic counter_denied;
  logic illegal;
  logic hpm_known;
  logic [XLEN-1:0] hpm_rdata;

  always_comb begin
    mstatus_value = '0;
    mstatus_value[MS_MIE] = mie_r;
    mstatus_value[MS_MPIE] = mpie_r;
    mstatus_value[MS_MPP_LSB+:2] = mpp_m_r ? PRIV_M : PRIV_U;
    mstatus_value[MS_FS_LSB+:2] = fs_view;
    mstatus_value[MS_MPRV] = mprv_r;
    mstatus_value[MS_TW] = tw_r;
    mstatus_value[MS_UXL_LSB+:2] = XL_64;
    mstatus_value[MS_SD] = (fs_view == FS_DIRTY);
  end

  always_comb begin
    read_value = '0;
    known = 1'b1;
    fp_csr = 1'b0;
    counter_denied = 1'b0;
    unique casez (i_csr_addr)
      CSR_FFLAGS: begin
        read_value[4:0] = fflags_view;
        fp_csr = 1'b1;
      end
      CSR_FRM: begin
        read_value[2:0] = frm_r;
        fp_csr = 1'b1;
      end
      CSR_FCSR: begin
        read_value[7:0] = {frm_r, fflags_view};
        fp_csr = 1'b1;
      end
      CSR_CYCLE: begin
        read_value = mcycle_value;
        counter_denied = !priv_m_r && !mcounteren_r[COUNTEREN_CY];
      end
      CSR_TIME: begin
        read_value = mcycle_value;
        counter_denied = !priv_m_r && !mcounteren_r[COUNTEREN_TM];
      end
      CSR_INSTRET: begin
        read_value = minstret_view;
        counter_denied = !priv_m_r && !mcounteren_r[COUNTEREN_IR];
      end
      CSR_MSTATUS: read_value = mstatus_value;
      CSR_MISA: read_value = MISA_VALUE;
      CSR_MIE: read_value[MSI] = msie_r;
      CSR_MTVEC: read_value = {mtvec_base_r, 1'b0, mtvec_vectored_r};
      CSR_MCOUNTEREN: read_value[MCOUNTEREN_W-1:0] = mcounteren_r;
      CSR_MENVCFG: begin
        read_value[CBIE_LSB+:2] = cbie_r;
        read_value[CBCFE] = cbcfe_r;
      end
      CSR_MSCRATCH: read_value = mscratch_r;
      CSR_MEPC: read_value = {mepc_r, 2'b00};
      CSR_MCAUSE: begin
        read_value[XLEN-1] = mcause_irq_r;
        read_value[CAUSE_W-1:0] = mcause_code_r;
      end
      CSR_MTVAL: read_value = mtval_r;
      CSR_MIP: read_value[MSI] = i_msip;
      CSR_PMPCFG0: read_value = pmp_cfg_r;
      // entries 8 to 15 are hardwired off
      CSR_PMPCFG2, CSR_PMPADDR_HIGH: read_value = '0;
      CSR_PMPADDR_LOW: read_value[PMP_ADDR_W-1:0] = pmp_addr_view[i_csr_addr[2:0]];
      CSR_MCYCLE: read_value = mcycle_value;
      CSR_MINSTRET: read_value = minstret_view;
      CSR_MVENDORID, CSR_MARCHID, CSR_MIMPID: read_value = '0;
      CSR_MHARTID: read_value = i_hartid;
      CSR_MBAR: read_value[MBAR_W-1:0] = i_mbar_view;
      CSR_MSTERR: read_value[0] = msterr_r;
      default: begin
        known = hpm_known;
        read_value = hpm_rdata;
      end
    endcase

    // hpmcounter3 to hpmcounter6 by mcounteren, the others never in user mode
    if (i_csr_addr[11:5] == GROUP_USER_COUNTER) begin
      if (i_csr_addr[4:0] > 5'(COUNTEREN_HPM_LAST)) begin
        counter_denied = !priv_m_r;
      end else if (i_csr_addr[4:0] > 5'(COUNTEREN_IR)) begin
        counter_denied = !priv_m_r && !mcounteren_r[i_csr_addr[2:0]];
      end
    end
  end

  // addr[9:8] is the lowest privilege allowed, addr[11:10] == 3 is read-only
  assign illegal = !known
                || (!priv_m_r && i_csr_addr[9:8] != PRIV_U)
                || (i_csr_write && i_csr_addr[11:10] == 2'b11)
                || (fp_csr && fs_r == FS_OFF)
                || counter_denied;

  assign o_csr_rdata = read_value;
  assign o_csr_rpoison = (i_csr_addr == CSR_MSCRATCH) && mscratch_poison_r;
  assign o_csr_illegal = i_csr_valid && illegal;

  // write value
  logic do_write;
  logic [XLEN-1:0] old_value;
  logic [XLEN-1:0] write_value;

  assign do_write  = i_csr_commit && i_csr_write && !illegal;

  // set and clear act on the written mbar, never on the view of the OR
  assign old_value = (i_csr_addr == CSR_MBAR) ? XLEN'(mbar_r) : read_value;

  always_comb begin
    unique case (i_csr_op)
      OP_RS:   write_value = old_value | i_csr_wdata;
      OP_RC:   write_value = old_value & ~i_csr_wdata;
      default: write_value = i_csr_wdata;
    endcase
  end

  alp_thread_hpm u_hpm (
    .i_clk            (i_clk),
    .i_rst_n          (i_rst_n),
    .i_start          (i_start),
    .i_events         (i_hpm_events),
    .i_csr_addr       (i_csr_addr),
    .i_csr_write      (do_write),
    .i_csr_wdata      (write_value),
    .o_known          (hpm_known),
    .o_rdata          (hpm_rdata),
    .o_inhibit_cycle  (inhibit_cycle),
    .o_inhibit_instret(inhibit_instret)
  );

  // pmpcfg bytes as written
  logic [PMP_ENTRIES-1:0][7:0] pmp_cfg_written;
  logic [PMP_ENTRIES-1:0] pmp_cfg_accept;

  always_comb begin
    for (int i = 0; i < PMP_ENTRIES; i++) begin
      pmp_cfg_written[i] = write_value[8*i+:8] & CFG_MASK;
      // NA4 is finer than the grain, so it becomes NAPOT
      if (pmp_cfg_written[i][CFG_A_LSB+:2] == A_NA4) begin
        pmp_cfg_written[i][CFG_A_LSB+:2] = A_NAPOT;
      end
      // write without read is reserved and drops the byte
      pmp_cfg_accept[i] = !pmp_cfg_r[i][CFG_L] && !(pmp_cfg_written[i][CFG_W] && !pmp_cfg_written[i][CFG_R]);
    end
  end

  // next state
  always_comb begin
    priv_m_nxt = priv_m_r;
    mie_nxt = mie_r;
    mpie_nxt = mpie_r;
    mpp_m_nxt = mpp_m_r;
    fs_nxt = fs_view;
    mprv_nxt = mprv_r;
    tw_nxt = tw_r;
    msie_nxt = msie_r;
    mtvec_base_nxt = mtvec_base_r;
    mtvec_vectored_nxt = mtvec_vectored_r;
    mepc_nxt = mepc_r;
    mcause_irq_nxt = mcause_irq_r;
    mcause_code_nxt = mcause_code_r;
    mtval_nxt = mtval_r;
    mscratch_nxt = mscratch_r;
    mscratch_poison_nxt = mscratch_poison_r;
    mcounteren_nxt = mcounteren_r;
    cbie_nxt = cbie_r;
    cbcfe_nxt = cbcfe_r;
    fflags_nxt = fflags_view;
    frm_nxt = frm_r;
    mcycle_write = 1'b0;
    minstret_write = 1'b0;
    minstret_written_nxt = minstret_written_r && (i_retire == '0);
    pmp_cfg_nxt = pmp_cfg_r;
    pmp_addr_nxt = pmp_addr_r;
    mbar_nxt = mbar_r;
    msterr_nxt = msterr_r;

    // a CSR write replaces the event updates of the same cycle
    if (do_write) begin
      unique casez (i_csr_addr)
        CSR_FFLAGS: begin
          fflags_nxt = write_value[4:0];
          fs_nxt = FS_DIRTY;
        end
        CSR_FRM: begin
          frm_nxt = write_value[2:0];
          fs_nxt  = FS_DIRTY;
        end
        CSR_FCSR: begin
          {frm_nxt, fflags_nxt} = write_value[7:0];
          fs_nxt = FS_DIRTY;
        end
        CSR_MSTATUS: begin
          mie_nxt  = write_value[MS_MIE];
          mpie_nxt = write_value[MS_MPIE];
          // MPP keeps its value when written with an unsupported mode
          if (write_value[MS_MPP_LSB+:2] == PRIV_M) begin
            mpp_m_nxt = 1'b1;
          end else if (write_value[MS_MPP_LSB+:2] == PRIV_U) begin
            mpp_m_nxt = 1'b0;
          end
          fs_nxt   = write_value[MS_FS_LSB+:2];
          mprv_nxt = write_value[MS_MPRV];
          tw_nxt   = write_value[MS_TW];
        end
        CSR_MIE: msie_nxt = write_value[MSI];
        CSR_MTVEC: begin
          // reserved modes leave mtvec unchanged
          if (!write_value[1]) begin
            mtvec_base_nxt = write_value[XLEN-1:2];
            mtvec_vectored_nxt = write_value[0];
          end
        end
        CSR_MCOUNTEREN: mcounteren_nxt = write_value[MCOUNTEREN_W-1:0];
        CSR_MENVCFG: begin
          if (write_value[CBIE_LSB+:2] != CBIE_RESERVED) begin
            cbie_nxt = write_value[CBIE_LSB+:2];
          end
          cbcfe_nxt = write_value[CBCFE];
        end
        CSR_MSCRATCH: begin
          mscratch_nxt = write_value;
          // csrrw moves the poison, so a handler can swap a poisoned sp
          if (i_csr_op == OP_RW) begin
            mscratch_poison_nxt = i_csr_wpoison;
          end else begin
            mscratch_poison_nxt = mscratch_poison_r || i_csr_wpoison;
          end
        end
        CSR_MEPC: mepc_nxt = write_value[XLEN-1:2];
        CSR_MCAUSE: begin
          mcause_irq_nxt  = write_value[XLEN-1];
          mcause_code_nxt = write_value[CAUSE_W-1:0];
        end
        CSR_MTVAL: mtval_nxt = write_value;
        CSR_PMPCFG0: begin
          for (int i = 0; i < PMP_ENTRIES; i++) begin
            if (pmp_cfg_accept[i]) begin
              pmp_cfg_nxt[i] = pmp_cfg_written[i];
            end
          end
        end
        CSR_PMPADDR_LOW: begin
          if (!pmp_addr_locked[i_csr_addr[2:0]]) begin
            pmp_addr_nxt[i_csr_addr[2:0]] = write_value[PMP_ADDR_W-1:2];
          end
        end
        CSR_MCYCLE: mcycle_write = 1'b1;
        CSR_MINSTRET: begin
          minstret_write = 1'b1;
          minstret_written_nxt = 1'b1;
        end
        CSR_MBAR: mbar_nxt = write_value[MBAR_W-1:0];
        CSR_MSTERR: msterr_nxt = write_value[0];
        default: begin
        end
      endcase
    end

    // store errors are never lost to a write
    if (i_store_err) begin
      msterr_nxt = 1'b1;
    end

    // trap entry and return
    if (i_trap) begin
      mepc_nxt = i_trap_epc[XLEN-1:2];
      mcause_irq_nxt = i_trap_cause[XLEN-1];
      mcause_code_nxt = i_trap_cause[CAUSE_W-1:0];
      mtval_nxt = i_trap_tval;
      mpie_nxt = mie_r;
      mie_nxt = 1'b0;
      mpp_m_nxt = priv_m_r;
      priv_m_nxt = 1'b1;
    end else if (i_mret) begin
      priv_m_nxt = mpp_m_r;
      mie_nxt = mpie_r;
      mpie_nxt = 1'b1;
      mpp_m_nxt = 1'b0;
      if (!mpp_m_r) begin
        mprv_nxt = 1'b0;
      end
    end

    // barrier register while the thread is stopped
    if (i_stop_clear) begin
      mbar_nxt = '0;
    end else if (i_mbar_preset_valid) begin
      mbar_nxt = i_mbar_preset;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      priv_m_r <= 1'b1;
      mie_r <= 1'b0;
      mpie_r <= 1'b0;
      mpp_m_r <= 1'b0;
      fs_r <= FS_OFF;
      mprv_r <= 1'b0;
      tw_r <= 1'b0;
      msie_r <= 1'b0;
      mtvec_base_r <= '0;
      mtvec_vectored_r <= 1'b0;
      mepc_r <= '0;
      mcause_irq_r <= 1'b0;
      mcause_code_r <= '0;
      mtval_r <= '0;
      mscratch_r <= '0;
      mscratch_poison_r <= 1'b0;
      mcounteren_r <= '0;
      cbie_r <= '0;
      cbcfe_r <= 1'b0;
      fflags_r <= '0;
      frm_r <= '0;
      minstret_written_r <= 1'b0;
      pmp_cfg_r <= '0;
      pmp_addr_r <= '0;
      msterr_r <= 1'b0;
    end else begin
      priv_m_r <= priv_m_nxt;
      mie_r <= mie_nxt;
      mpie_r <= mpie_nxt;
      mpp_m_r <= mpp_m_nxt;
      fs_r <= fs_nxt;
      mprv_r <= mprv_nxt;
      tw_r <= tw_nxt;
      msie_r <= msie_nxt;
      mtvec_base_r <= mtvec_base_nxt;
      mtvec_vectored_r <= mtvec_vectored_nxt;
      mepc_r <= mepc_nxt;
      mcause_irq_r <= mcause_irq_nxt;
      mcause_code_r <= mcause_code_nxt;
      mtval_r <= mtval_nxt;
      mscratch_r <= mscratch_nxt;
      mscratch_poison_r <= mscratch_poison_nxt;
      mcounteren_r <= mcounteren_nxt;
      cbie_r <= cbie_nxt;
      cbcfe_r <= cbcfe_nxt;
      fflags_r <= fflags_nxt;
      frm_r <= frm_nxt;
      minstret_written_r <= minstret_written_nxt;
      pmp_cfg_r <= pmp_cfg_nxt;
      pmp_addr_r <= pmp_addr_nxt;
      msterr_r <= msterr_nxt;
    end
  end

  // counters
  // A write replaces the count of its cycle and sets the flags from the written low word.
  logic [HALF_W-1:0] mcycle_low_nxt;
  logic [HALF_W-1:0] mcycle_high_nxt;
  logic mcycle_wrap_nxt;
  logic [HALF_W-1:0] minstret_low_nxt;
  logic [HALF_W-1:0] minstret_high_nxt;
  logic minstret_top_nxt;
  logic [2:0] minstret_tail;

  // low word bits 1:0 plus the count, for the flag of the next low word
  assign minstret_tail = 3'(minstret_low_r[1:0]) + 3'(retire_count);

  always_comb begin
    if (mcycle_write) begin
      mcycle_low_nxt  = write_value[HALF_W-1:0];
      mcycle_high_nxt = write_value[XLEN-1:HALF_W];
      mcycle_wrap_nxt = &write_value[HALF_W-1:0];
    end else if (!inhibit_cycle) begin
      mcycle_low_nxt  = mcycle_low_r + HALF_W'(1);
      mcycle_high_nxt = mcycle_wrap_r ? mcycle_high_r + HALF_W'(1) : mcycle_high_r;
      mcycle_wrap_nxt = (mcycle_low_r == {{(HALF_W - 1) {1'b1}}, 1'b0});
    end else begin
      mcycle_low_nxt  = mcycle_low_r;
      mcycle_high_nxt = mcycle_high_r;
      mcycle_wrap_nxt = mcycle_wrap_r;
    end

    if (minstret_write) begin
      minstret_low_nxt  = write_value[HALF_W-1:0];
      minstret_high_nxt = write_value[XLEN-1:HALF_W];
      minstret_top_nxt  = &write_value[HALF_W-1:1];
    end else begin
      minstret_low_nxt  = minstret_low_view;
      minstret_high_nxt = minstret_high_view;
      minstret_top_nxt  = (&minstret_low_r[HALF_W-1:2]) && (minstret_tail inside {3'd2, 3'd3});
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      mcycle_low_r <= '0;
      mcycle_high_r <= '0;
      mcycle_wrap_r <= 1'b0;
      minstret_low_r <= '0;
      minstret_high_r <= '0;
      minstret_top_r <= 1'b0;
    end else begin
      mcycle_low_r <= mcycle_low_nxt;
      mcycle_high_r <= mcycle_high_nxt;
      mcycle_wrap_r <= mcycle_wrap_nxt;
      minstret_low_r <= minstret_low_nxt;
      minstret_high_r <= minstret_high_nxt;
      minstret_top_r <= minstret_top_nxt;
    end
  end

  // i_start leaves mbar alone
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mbar_r <= '0;
    end else begin
      mbar_r <= mbar_nxt;
    end
  end

  // The only interrupt is MSI, so its vectored target is added as mtvec is written and the
  // trap redirect only selects a register. The add takes its own copy of the written value,
  // built from the mtvec register, which keeps the flags arriving for an fflags read off it.
  logic [XLEN-1:1] mtvec_value;
  logic [XLEN-1:1] mtvec_written;
  logic [XLEN-1:2] irq_target_r;

  assign mtvec_value = {mtvec_base_r, 1'b0};

  always_comb begin
    unique case (i_csr_op)
      OP_RS:   mtvec_written = mtvec_value | i_csr_wdata[XLEN-1:1];
      OP_RC:   mtvec_written = mtvec_value & ~i_csr_wdata[XLEN-1:1];
      default: mtvec_written = i_csr_wdata[XLEN-1:1];
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      irq_target_r <= (XLEN - 2)'(MSI);
    end else if (do_write && (i_csr_addr == CSR_MTVEC) && !mtvec_written[1]) begin
      irq_target_r <= mtvec_written[XLEN-1:2] + (XLEN - 2)'(MSI);
    end
  end

  // outputs
  assign o_trap_pc = {(mtvec_vectored_r && i_trap_cause[XLEN-1]) ? irq_target_r : mtvec_base_r,
                      2'b00};
  assign o_mepc = {mepc_r, 2'b00};

  assign o_irq_take = i_msip && msie_r && (mie_r || !priv_m_r);
  assign o_irq_cause = CAUSE_MSI;
  assign o_wfi_wake = i_msip && msie_r;

  assign o_priv_m = priv_m_r;
  assign o_ld_priv_m = mprv_r ? mpp_m_r : priv_m_r;
  assign o_tw = tw_r;
  assign o_fs = fs_r;
  assign o_frm = frm_r;
  assign o_mcounteren = mcounteren_r;
  assign o_cbie = cbie_r;
  assign o_cbcfe = cbcfe_r;
  assign o_pmp_cfg = pmp_cfg_r;
  assign o_pmp_addr = pmp_addr_view;
  assign o_mbar = mbar_r;

  a_one_update :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {i_trap, i_mret, i_csr_commit && i_csr_write}
  ));
  a_commit_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_csr_commit |-> i_csr_valid);
  a_retire_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_retire != 2'd3);
  a_user_no_mprv :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !priv_m_r |-> !mprv_r);
  a_trap_cause_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_trap |-> i_trap_cause[XLEN-2:CAUSE_W] == '0);
  a_irq_target :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    irq_target_r == mtvec_base_r + (XLEN - 2)'(MSI));
  a_trap_irq_msi :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_trap && i_trap_cause[XLEN-1] |-> (i_trap_cause[CAUSE_W-1:0] == CAUSE_W'(MSI)));
  a_trap_target :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_trap |-> (o_trap_pc == {mtvec_base_r + ((mtvec_vectored_r && i_trap_cause[XLEN-1])
                                              ? (XLEN - 2)'(i_trap_cause[CAUSE_W-1:0]) : '0),
                              2'b00}));
  a_mcycle_wrap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) mcycle_wrap_r == (&mcycle_low_r));
  a_minstret_top :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    minstret_top_r == (&minstret_low_r[HALF_W-1:1]));
  a_mbar_stopped_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_mbar_preset_valid |-> !(i_csr_commit && i_csr_addr == CSR_MBAR));

  for (genvar i = 0; i < PMP_ENTRIES; i++) begin : g_pmp_check
    a_no_na4 :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) pmp_cfg_r[i][CFG_A_LSB+:2] != A_NA4);
    a_no_write_only :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !(pmp_cfg_r[i][CFG_W] && !pmp_cfg_r[i][CFG_R]));
  end

endmodule
