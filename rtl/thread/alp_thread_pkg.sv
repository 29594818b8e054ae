package alp_thread_pkg;

  import alp_pkg::*;

  // execution unit of a decoded instruction
  typedef enum logic [3:0] {
    UNIT_ALU = 4'd0,
    UNIT_BRANCH = 4'd1,
    UNIT_JAL = 4'd2,
    UNIT_JALR = 4'd3,
    UNIT_MEM = 4'd4,
    UNIT_MUL = 4'd5,
    UNIT_FPU = 4'd6,
    UNIT_FMISC = 4'd7,
    UNIT_CSR = 4'd8,
    UNIT_FENCE = 4'd9,
    UNIT_FENCE_I = 4'd10,
    UNIT_ECALL = 4'd11,
    UNIT_EBREAK = 4'd12,
    UNIT_MRET = 4'd13,
    UNIT_WFI = 4'd14
  } unit_e;

  typedef enum logic [3:0] {
    ALU_ADD = 4'd0,
    ALU_SUB = 4'd1,
    ALU_SLL = 4'd2,
    ALU_SLT = 4'd3,
    ALU_SLTU = 4'd4,
    ALU_XOR = 4'd5,
    ALU_SRL = 4'd6,
    ALU_SRA = 4'd7,
    ALU_OR = 4'd8,
    ALU_AND = 4'd9,
    ALU_PASS_B = 4'd10
  } alu_e;

  // FP operations executed in the thread
  typedef enum logic [2:0] {
    FMISC_SGNJ  = 3'd0,
    FMISC_SGNJN = 3'd1,
    FMISC_SGNJX = 3'd2,
    FMISC_MV_X  = 3'd3,
    FMISC_MV_F  = 3'd4,
    FMISC_CLASS = 3'd5
  } fmisc_e;

  typedef struct packed {
    logic illegal;
    unit_e unit;
    alu_e alu;
    logic word;
    logic a_pc;
    logic b_imm;
    logic [XLEN-1:0] imm;
    logic rs1_used;
    logic rs1_fp;
    logic rs2_used;
    logic rs2_fp;
    logic rs3_used;
    logic rd_wr;
    logic rd_fp;
    logic [2:0] funct3;
    // memory
    mop_e mop;
    amo_e amo;
    size_e size;
    logic load_signed;
    logic aq;
    logic rl;
    // FP
    logic fp;
    fop_e fop;
    logic dbl;
    logic has_rm;
    ifmt_e ifmt;
    fmisc_e fmisc;
    // CSR
    logic csr_write;
  } dec_t;

  // scoreboard sources of late results: four load slots and the FPU result register
  localparam int unsigned LATE_SRCS = LOAD_SLOTS + 1;
  localparam int unsigned LATE_W = 3;
  localparam logic [LATE_W-1:0] LATE_FPU = 3'd4;

  // A store, cbo or register write takes no load slot, so its store epoch travels in the
  // slot and epoch return fields together.
  localparam int unsigned STORE_EPOCH_W = SLOT_W + EPOCH_W;
  localparam int unsigned STORE_EPOCHS = 2 ** STORE_EPOCH_W;
  // The gen field of a store-type request tells its acknowledgment which count it belongs to.
  localparam logic [GEN_W-1:0] GEN_STORE_LOCAL = GEN_W'(0);
  localparam logic [GEN_W-1:0] GEN_STORE_REMOTE = GEN_W'(1);

  // performance events, one bit per event number of hpm_event_e (bit 0 unused)
  localparam int unsigned HPM_EVENTS = 16;

  // operand source chosen at issue
  typedef enum logic [1:0] {
    OPND_REG  = 2'd0,
    OPND_MEM  = 2'd1,
    OPND_WB   = 2'd2,
    OPND_LATE = 2'd3
  } opnd_e;

  // exception causes
  localparam logic [5:0] CAUSE_FETCH_MISALIGNED = 6'd0;
  localparam logic [5:0] CAUSE_FETCH_FAULT = 6'd1;
  localparam logic [5:0] CAUSE_ILLEGAL = 6'd2;
  localparam logic [5:0] CAUSE_BREAKPOINT = 6'd3;
  localparam logic [5:0] CAUSE_LOAD_MISALIGNED = 6'd4;
  localparam logic [5:0] CAUSE_LOAD_FAULT = 6'd5;
  localparam logic [5:0] CAUSE_STORE_MISALIGNED = 6'd6;
  localparam logic [5:0] CAUSE_STORE_FAULT = 6'd7;
  localparam logic [5:0] CAUSE_ECALL_U = 6'd8;
  localparam logic [5:0] CAUSE_ECALL_M = 6'd11;

  localparam logic [11:0] CSR_FFLAGS = 12'h001;
  localparam logic [11:0] CSR_FCSR = 12'h003;
  localparam logic [11:0] CSR_MSCRATCH = 12'h340;
  localparam logic [11:0] CSR_MINSTRET = 12'hB02;
  localparam logic [11:0] CSR_INSTRET = 12'hC02;

endpackage
