package alp_pkg;

  import alp_cfg_pkg::*;

  // cluster geometry
  localparam int unsigned THREADS_PER_QUAD = 4;
  localparam int unsigned NUM_THREADS = NUM_QUADS * THREADS_PER_QUAD;
  localparam int unsigned NUM_ICACHES = (NUM_QUADS + 1) / 2;
  localparam int unsigned MAX_QUADS = 8;
  localparam int unsigned MAX_THREADS = 32;
  localparam int unsigned MAX_SLICES = 8;
  localparam int unsigned MAX_BANKS = 8;
  localparam int unsigned NUM_BARRIERS = 4;
  localparam int unsigned MBAR_W = 2 * NUM_BARRIERS;

  localparam int unsigned XLEN = 64;
  localparam int unsigned TID_W = 5;
  localparam int unsigned QID_W = 3;
  localparam int unsigned SLICE_W = 3;
  localparam int unsigned CLUSTER_W = 4;

  typedef logic [TID_W-1:0] tid_t;
  typedef logic [SLICE_W-1:0] slice_id_t;

  // local memory geometry
  localparam int unsigned ROW_BYTES = 32;
  localparam int unsigned OFFSET_W = 21;
  localparam int unsigned LINE_W = OFFSET_W - 6;
  localparam int unsigned ROW_W = OFFSET_W - 5;
  localparam int unsigned MEM_SIZE_W = OFFSET_W + 1;
  localparam int unsigned BANK_BYTES = BANK_ROWS * ROW_BYTES;
  localparam int unsigned BANK_ROW_W = $clog2(BANK_ROWS);
  localparam int unsigned BANK_W = 3;

  typedef logic [OFFSET_W-1:0] offset_t;
  typedef logic [LINE_W-1:0] line_t;
  typedef logic [ROW_W-1:0] row_t;
  typedef logic [MEM_SIZE_W-1:0] mem_size_t;

  // slice geometry
  localparam int unsigned SLICE_SETS = 64;
  localparam int unsigned SLICE_WAYS = 8;
  localparam int unsigned SET_W = 6;
  localparam int unsigned WAY_W = 3;
  localparam int unsigned CTAG_W = LINE_W - SET_W;
  localparam int unsigned SCRATCH_OFFSET_W = 15;
  localparam int unsigned SLICE_REG_OFFSET_W = 12;

  // address map (bits 63:32 of a physical address must be zero)
  localparam logic [31:0] LOCAL_BASE = 32'h8000_0000;
  localparam logic [31:0] LOCAL_MASK = 32'hFC00_0000;
  localparam logic [31:0] REMOTE_BASE = 32'hC000_0000;
  localparam logic [31:0] REMOTE_MASK = 32'hC000_0000;
  localparam logic [31:0] SCRATCH_BASE = 32'h4000_0000;
  localparam logic [31:0] SCRATCH_MASK = 32'hFFFC_0000;
  localparam logic [31:0] OWN_SCRATCH_BASE = 32'h4004_0000;
  localparam logic [31:0] OWN_SCRATCH_MASK = 32'hFFFF_8000;
  localparam logic [31:0] SLICE_REG_BASE = 32'h4008_0000;
  localparam logic [31:0] SLICE_REG_MASK = 32'hFFFF_8000;
  localparam logic [31:0] CTRL_BASE = 32'h4010_0000;
  localparam logic [31:0] CTRL_MASK = 32'hFFFF_F000;

  localparam int unsigned PTAG_LSB = 21;
  localparam int unsigned PTAG_W = 5;
  localparam int unsigned CLUSTER_LSB = 26;

  typedef logic [PTAG_W-1:0] ptag_t;

  // placement tags
  localparam ptag_t PTAG_PRIVATE = 5'b00000;

  // space of a request after decode
  typedef enum logic [2:0] {
    SPACE_MEM = 3'd0,
    SPACE_SCRATCH = 3'd1,
    SPACE_SLICE_REG = 3'd2,
    SPACE_CTRL = 3'd3,
    SPACE_REMOTE = 3'd4
  } space_e;

  // cache switch targets
  localparam int unsigned TGT_W = 4;
  localparam logic [TGT_W-1:0] TGT_CTRL = 4'd8;
  localparam logic [TGT_W-1:0] TGT_MESH = 4'd9;

  typedef logic [TGT_W-1:0] tgt_t;

  // memory operations
  typedef enum logic [3:0] {
    MOP_LOAD = 4'd0,
    MOP_STORE = 4'd1,
    MOP_LR = 4'd2,
    MOP_SC = 4'd3,
    MOP_AMO = 4'd4,
    MOP_CBO_CLEAN = 4'd5,
    MOP_CBO_FLUSH = 4'd6,
    MOP_CBO_INVAL = 4'd7
  } mop_e;

  typedef enum logic [3:0] {
    AMO_SWAP = 4'd0,
    AMO_ADD = 4'd1,
    AMO_XOR = 4'd2,
    AMO_AND = 4'd3,
    AMO_OR = 4'd4,
    AMO_MIN = 4'd5,
    AMO_MAX = 4'd6,
    AMO_MINU = 4'd7,
    AMO_MAXU = 4'd8
  } amo_e;

  // access size, log2 of bytes
  typedef enum logic [1:0] {
    SIZE_B = 2'd0,
    SIZE_H = 2'd1,
    SIZE_W = 2'd2,
    SIZE_D = 2'd3
  } size_e;

  localparam int unsigned SLOT_W = 2;
  localparam int unsigned GEN_W = 2;
  localparam int unsigned EPOCH_W = 2;
  localparam int unsigned RUN_W = 2;
  localparam int unsigned LOAD_SLOTS = 4;

  // requester: a thread of this cluster, or a thread of another cluster that reached this one
  // through the mesh; cluster is zero for local requesters
  typedef struct packed {
    logic mesh;
    logic [CLUSTER_W-1:0] cluster;
    logic [TID_W-1:0] id;
  } src_t;

  // cache switch request; wdata is right-aligned like a register value
  typedef struct packed {
    mop_e op;
    amo_e amo;
    size_e size;
    space_e space;
    logic [31:0] addr;
    logic [XLEN-1:0] wdata;
    logic wpoison;
    src_t src;
    logic [SLOT_W-1:0] slot;
    logic [GEN_W-1:0] gen;
    logic [EPOCH_W-1:0] epoch;
  } creq_t;

  // cache switch response; data is right-aligned and zero-extended
  // ack = 1 for stores, cbo and register writes, 0 for operations that fill a load slot
  typedef struct packed {
    src_t dst;
    logic ack;
    logic [SLOT_W-1:0] slot;
    logic [GEN_W-1:0] gen;
    logic [EPOCH_W-1:0] epoch;
    logic [XLEN-1:0] data;
    logic poison;
    logic err;
    logic missed;
  } crsp_t;

  // (72,64) SECDED code words: {check[7:0], data[63:0]}
  localparam int unsigned CW_W = 72;
  localparam int unsigned CHK_W = 8;
  localparam int unsigned BEAT_WORDS = 4;
  localparam int unsigned BEAT_W = BEAT_WORDS * CW_W;
  localparam logic [CHK_W-1:0] POISON_CHK = 8'hFF;

  typedef logic [CW_W-1:0] cw_t;
  typedef logic [BEAT_W-1:0] beat_t;

  // Hsiao columns: data bit i takes the i-th weight-3 byte in ascending order,
  // then the weight-5 bytes; check bit j is 1 << j
  function automatic logic [63:0][CHK_W-1:0] secded_columns();
    logic [63:0][CHK_W-1:0] cols;
    int unsigned n;
    n = 0;
    for (int unsigned v = 0; v < 256; v++) begin
      if ($countones(v[7:0]) == 3 && n < 64) begin
        cols[n] = v[7:0];
        n++;
      end
    end
    for (int unsigned v = 0; v < 256; v++) begin
      if ($countones(v[7:0]) == 5 && n < 64) begin
        cols[n] = v[7:0];
        n++;
      end
    end
    return cols;
  endfunction

  localparam logic [63:0][CHK_W-1:0] SECDED_COLS = secded_columns();

  // memory switch
  localparam int unsigned MREQ_ID_W = 4;
  localparam int unsigned NUM_MREQ = NUM_SLICES + NUM_ICACHES + 2;
  localparam int unsigned MREQ_BLOCK = NUM_SLICES + NUM_ICACHES;
  localparam int unsigned MREQ_CTRL = NUM_SLICES + NUM_ICACHES + 1;
  // a read of MREQ_CTRL with this id locks its bank against other writes until MREQ_CTRL's next write
  localparam logic [MREQ_ID_W-1:0] MREQ_ID_LOCK = '1;

  // one 32-byte row of the logical local memory; the switch maps it to a bank
  typedef struct packed {
    logic we;
    row_t row;
    logic [MREQ_ID_W-1:0] id;
    beat_t wdata;
  } mreq_t;

  // read data, or the acknowledgment of a write once the bank has written it
  typedef struct packed {
    logic ack;
    logic [MREQ_ID_W-1:0] id;
    beat_t rdata;
  } mrsp_t;

  // quad FPU
  typedef enum logic [4:0] {
    FOP_ADD = 5'd0,
    FOP_SUB = 5'd1,
    FOP_MUL = 5'd2,
    FOP_MADD = 5'd3,
    FOP_MSUB = 5'd4,
    FOP_NMSUB = 5'd5,
    FOP_NMADD = 5'd6,
    FOP_MIN = 5'd7,
    FOP_MAX = 5'd8,
    FOP_EQ = 5'd9,
    FOP_LT = 5'd10,
    FOP_LE = 5'd11,
    FOP_F2F = 5'd12,
    FOP_F2I = 5'd13,
    FOP_I2F = 5'd14,
    FOP_DIV = 5'd15,
    FOP_SQRT = 5'd16,
    FOP_IDIV = 5'd17,
    FOP_IDIVU = 5'd18,
    FOP_IREM = 5'd19,
    FOP_IREMU = 5'd20
  } fop_e;

  // integer operand or result format of conversions and the integer divider
  typedef enum logic [1:0] {
    IFMT_W = 2'd0,
    IFMT_WU = 2'd1,
    IFMT_L = 2'd2,
    IFMT_LU = 2'd3
  } ifmt_e;

  // dbl: binary64 result for FP results, binary64 source for FOP_F2I
  // ifmt: integer format of FOP_F2I, FOP_I2F and the W forms of the divider
  typedef struct packed {
    fop_e op;
    logic dbl;
    logic [2:0] rm;
    ifmt_e ifmt;
    logic [XLEN-1:0] a;
    logic [XLEN-1:0] b;
    logic [XLEN-1:0] c;
    logic [4:0] rd;
    logic rd_fp;
  } freq_t;

  typedef struct packed {
    logic [XLEN-1:0] data;
    logic [4:0] flags;
    logic [4:0] rd;
    logic rd_fp;
  } frsp_t;

  // instruction fetch, 32-byte blocks of local memory
  localparam int unsigned FETCH_W = 256;

  // mesh links
  localparam int unsigned NUM_DIRS = 4;
  localparam int unsigned DIR_N = 0;
  localparam int unsigned DIR_E = 1;
  localparam int unsigned DIR_S = 2;
  localparam int unsigned DIR_W = 3;
  localparam int unsigned FLIT_W = 128;
  localparam int unsigned NUM_VCS = 4;

  localparam int unsigned VC_W = 2;
  localparam int unsigned NUM_PORTS_ROUTER = 5;
  localparam int unsigned PORT_LOCAL = 4;

  // flit buffer entries per VC at every router input and at the local ports; a sender
  // starts from this many credits per VC
  localparam int unsigned MESH_VC_DEPTH = 4;

  // VCs 0 and 1 carry requests, 2 and 3 responses
  localparam logic [VC_W-1:0] VC_REQ0 = 2'd0;
  localparam logic [VC_W-1:0] VC_RSP0 = 2'd2;

  typedef struct packed {
    logic head;
    logic tail;
    logic [VC_W-1:0] vc;
    logic [1:0] poison;
    logic [FLIT_W-1:0] data;
  } flit_t;

  // packet kinds, in the head flit
  typedef enum logic [2:0] {
    PKT_REQ = 3'd0,
    PKT_RSP = 3'd1,
    PKT_LINE = 3'd2,
    PKT_LINE_ACK = 3'd3
  } pkt_e;

  // tag and offset of an address in another cluster's local memory
  localparam int unsigned REMOTE_ADDR_W = PTAG_W + OFFSET_W;

  // fields that every head flit starts with; parity bits are even parity,
  // ret_par over the return fields and hdr_par over every head bit below undeliv
  // except the parities and the return fields
  typedef struct packed {
    logic undeliv;
    logic hdr_par;
    logic ret_par;
    pkt_e kind;
    logic [CLUSTER_W-1:0] dst;
    logic [CLUSTER_W-1:0] src;
    logic [TID_W-1:0] id;
    logic [SLOT_W-1:0] slot;
    logic [GEN_W-1:0] gen;
    logic [EPOCH_W-1:0] epoch;
    logic [RUN_W-1:0] run;
  } pkt_head_t;

  localparam int unsigned PKT_HEAD_W = $bits(pkt_head_t);
  localparam int unsigned PKT_RET_W = CLUSTER_W + TID_W + SLOT_W + GEN_W + EPOCH_W + RUN_W;

  // a thread's remote load, store, AMO, LR or SC; it fills the flit exactly
  typedef struct packed {
    pkt_head_t head;
    mop_e op;
    amo_e amo;
    size_e size;
    logic [REMOTE_ADDR_W-1:0] addr;
    logic wpoison;
    logic [XLEN-1:0] wdata;
  } pkt_req_t;

  // the answer to a request or a line write; its return fields are those of the request
  typedef struct packed {
    pkt_head_t head;
    logic ack;
    logic poison;
    logic err;
    logic [XLEN-1:0] data;
    logic missed;
    logic [FLIT_W-PKT_HEAD_W-4-XLEN-1:0] pad;
  } pkt_rsp_t;

  // head of a block line write; four data flits follow, each two 64-bit words
  // with their poison bits in the flit's poison field (bit 0 the lower word)
  typedef struct packed {
    pkt_head_t head;
    line_t line;
    logic [FLIT_W-PKT_HEAD_W-LINE_W-1:0] pad;
  } pkt_line_t;

  localparam int unsigned LINE_DATA_FLITS = 4;

  // A router ends a packet cut by a link going down with this tail flit. A poisoned word
  // travels with zero data, so no data flit of a line write has this pattern.
  localparam logic [1:0] ERR_TAIL_POISON = 2'b11;
  localparam logic [FLIT_W-1:0] ERR_TAIL_DATA = '1;

  // both parities read only the fields they cover
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic pkt_ret_parity(pkt_head_t h);
    return ^{h.src, h.id, h.slot, h.gen, h.epoch, h.run};
  endfunction

  // parity over kind, dst and the body of the head flit
  function automatic logic pkt_hdr_parity(logic [FLIT_W-1:0] data);
    pkt_head_t h;
    h = data[FLIT_W-1-:PKT_HEAD_W];
    return ^{h.kind, h.dst, data[FLIT_W-PKT_HEAD_W-1:0]};
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // home slice by placement tag, before substitution
  function automatic logic [SLICE_W-1:0] line_hash(line_t line);
    return line[2:0] ^ line[5:3] ^ line[8:6] ^ line[11:9] ^ line[14:12];
  endfunction

  // only the top bit decides; the whole tag is passed to keep callers plain
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic ptag_reserved(ptag_t tag);
    return tag[4];
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  function automatic logic [SLICE_W-1:0] home_slice(ptag_t tag, line_t line,
                                                    logic [QID_W-1:0] own_quad);
    logic [SLICE_W-1:0] hash;
    logic [SLICE_W-1:0] slice;
    hash = line_hash(line);
    casez (tag)
      5'b00000: slice = own_quad;
      5'b00001: slice = hash;
      5'b0001?: slice = {tag[0], hash[1:0]};
      5'b001??: slice = {tag[1:0], hash[0]};
      default: slice = tag[2:0];
    endcase
    return slice;
  endfunction

  typedef logic [MAX_SLICES-1:0][SLICE_W-1:0] subst_t;

  // control block registers, byte offsets within the 4 KB block
  localparam logic [11:0] REG_ID = 12'h000;
  localparam logic [11:0] REG_CONFIG = 12'h004;
  localparam logic [11:0] REG_BOOT_PC = 12'h008;
  localparam logic [11:0] REG_MEM_STATUS = 12'h00C;
  localparam logic [11:0] REG_RUN_START = 12'h010;
  localparam logic [11:0] REG_RUN_STOP = 12'h014;
  localparam logic [11:0] REG_RUNNING = 12'h018;
  localparam logic [11:0] REG_STOPPED = 12'h01C;
  localparam logic [11:0] REG_MSIP_SET = 12'h020;
  localparam logic [11:0] REG_MSIP_CLEAR = 12'h024;
  localparam logic [11:0] REG_MSIP = 12'h028;
  localparam logic [11:0] REG_BANK_DEFECT = 12'h030;
  localparam logic [11:0] REG_QUAD_DEFECT = 12'h034;
  localparam logic [11:0] REG_MEM_SIZE = 12'h038;
  localparam logic [11:0] REG_SLICE_SUBST = 12'h03C;
  localparam logic [11:0] REG_BAR_SCOPE = 12'h040;
  localparam logic [11:0] REG_BAR_PRESET = 12'h044;
  localparam logic [11:0] REG_TICK_PERIOD = 12'h048;
  localparam logic [11:0] REG_IRQ_ENABLE = 12'h050;
  localparam logic [11:0] REG_IRQ_STATUS = 12'h054;
  localparam logic [11:0] REG_ERR_CORRECTED = 12'h080;
  localparam logic [11:0] REG_ERR_UNCORRECTED = 12'h084;
  localparam logic [11:0] REG_ERR_TAG = 12'h088;
  localparam logic [11:0] REG_ERR_MESH = 12'h08C;
  localparam logic [11:0] REG_ERR_AXI = 12'h090;
  localparam logic [11:0] REG_ERR_ACCESS = 12'h094;

  // block engine registers and commands
  localparam logic [11:0] REG_BLK_CMD_LO = 12'h0A0;
  localparam logic [11:0] REG_BLK_CMD_HI = 12'h0A4;
  localparam logic [11:0] REG_BLK_STATUS = 12'h0A8;
  localparam logic [11:0] REG_BLK_DONE = 12'h0AC;
  localparam logic [11:0] REG_BLK_ERROR = 12'h0B0;

  // trace registers
  localparam logic [11:0] REG_TRACE_CTRL = 12'h0C0;
  localparam logic [11:0] REG_TRACE_MASK = 12'h0C4;
  localparam logic [11:0] REG_TRACE_STATUS = 12'h0C8;
  localparam logic [11:0] REG_TRACE_WPTR = 12'h0CC;
  localparam logic [11:0] REG_TRACE_LOST = 12'h0D0;
  localparam logic [11:0] REG_TRACE_RPTR = 12'h0D4;
  localparam logic [11:0] REG_TRACE_DATA_LO = 12'h0D8;
  localparam logic [11:0] REG_TRACE_DATA_HI = 12'h0DC;

  localparam int unsigned BLK_BYTES_LOG2 = 10;
  localparam int unsigned BLK_LOCAL_W = OFFSET_W - BLK_BYTES_LOG2;
  localparam int unsigned BLK_FAR_W = 48;
  localparam int unsigned BLK_QUEUE_DEPTH = 4;
  localparam int unsigned BLK_TAG_W = 4;
  localparam int unsigned BLK_TIMEOUT_TICKS = 3;
  localparam int unsigned BLK_AXI_TIMEOUT_TICKS = 3;
  localparam int unsigned BLK_AXI_OWED_MAX = 3;

  // block engine geometry: a block is 32 rows, four bursts of 16 beats, or 16 lines
  localparam int unsigned BLK_ROWS = 32;
  localparam int unsigned BLK_ROW_W = $clog2(BLK_ROWS);
  localparam int unsigned BLK_BURSTS = 4;
  localparam int unsigned BLK_BURST_W = $clog2(BLK_BURSTS);
  localparam int unsigned BLK_BURST_BEATS = 16;
  localparam int unsigned BLK_BEAT_IDX_W = $clog2(BLK_BURST_BEATS);
  localparam int unsigned BLK_LINES = 16;
  localparam int unsigned BLK_LINE_W = $clog2(BLK_LINES);
  localparam int unsigned BLK_BUF_ROWS = 8;
  localparam int unsigned BLK_BUF_W = $clog2(BLK_BUF_ROWS);
  localparam int unsigned BLK_WRITE_IDS = 8;
  localparam int unsigned BLK_WRITE_ID_W = $clog2(BLK_WRITE_IDS);

  typedef logic [BEAT_WORDS-1:0][63:0] blk_words_t;

  typedef enum logic [1:0] {
    BLK_BANK_TO_AXI = 2'd0,
    BLK_AXI_TO_BANK = 2'd1,
    BLK_BANK_TO_REMOTE = 2'd2,
    BLK_KIND_RESERVED = 2'd3
  } blk_kind_e;

  // far_addr is the AXI4 byte address, or for a remote move the destination in the form of a
  // remote address (cluster at CLUSTER_LSB, local offset below OFFSET_W); bits 9:0 are ignored
  typedef struct packed {
    blk_kind_e kind;
    logic [64-2-BLK_LOCAL_W-BLK_FAR_W-1:0] zero;
    logic [BLK_LOCAL_W-1:0] local_block;
    logic [BLK_FAR_W-1:0] far_addr;
  } blk_cmd_t;

  // mesh drops counted in ERR_MESH in one cycle: a stale response at every thread, a packet
  // dropped by the mesh interface, a failed line write of the block engine
  localparam int unsigned MESH_ERR_W = $clog2(NUM_THREADS + 3);

  // AXI4-Lite slave: bit 21 selects the memory window
  localparam int unsigned LITE_ADDR_W = 22;
  localparam int unsigned LITE_WINDOW_BIT = 21;

  // AXI4 master
  localparam int unsigned AXI_ADDR_W = 48;
  localparam int unsigned AXI_DATA_W = 128;
  localparam int unsigned AXI_ID_W = 4;

  localparam logic [31:0] CLUSTER_MAGIC = 32'h414C_0101;

  // custom CSRs
  localparam logic [11:0] CSR_MBAR = 12'h7C0;
  localparam logic [11:0] CSR_MSTERR = 12'h7C1;

  // performance counter events, the values of mhpmevent3 to mhpmevent6; 16 to 31 count nothing
  localparam int unsigned HPM_COUNTERS = 4;
  localparam int unsigned HPM_EVENT_W = 5;

  typedef enum logic [HPM_EVENT_W-1:0] {
    HPM_NONE = 5'd0,
    HPM_LOAD = 5'd1,
    HPM_STORE = 5'd2,
    HPM_ATOMIC = 5'd3,
    HPM_REMOTE = 5'd4,
    HPM_MISS = 5'd5,
    HPM_STALL_LOAD = 5'd6,
    HPM_STALL_FPU = 5'd7,
    HPM_MEM_WAIT = 5'd8,
    HPM_FETCH_EMPTY = 5'd9,
    HPM_TAKEN = 5'd10,
    HPM_TRAP = 5'd11,
    HPM_WFI = 5'd12,
    HPM_ORDER = 5'd13,
    HPM_FP = 5'd14,
    HPM_MULDIV = 5'd15
  } hpm_event_e;

  // trace buffer: 256 rows of four records
  localparam int unsigned TRACE_RECORDS = 1024;
  localparam int unsigned TRACE_ROW_RECORDS = 4;
  localparam int unsigned TRACE_ROWS = TRACE_RECORDS / TRACE_ROW_RECORDS;
  localparam int unsigned TRACE_PTR_W = $clog2(TRACE_RECORDS);
  localparam int unsigned TRACE_COUNT_W = 13;
  localparam int unsigned TRACE_TIME_W = 13;
  localparam int unsigned TRACE_TARGET_W = 30;
  localparam int unsigned TRACE_SEQ_LIMIT = 4096;

  typedef enum logic [2:0] {
    TRC_BRANCH = 3'd0,
    TRC_TRAP = 3'd1,
    TRC_HANDLER = 3'd2,
    TRC_MRET = 3'd3,
    TRC_SYNC = 3'd4,
    TRC_SEQ = 3'd5,
    TRC_CLOSE = 3'd6,
    TRC_TIME = 3'd7
  } trc_kind_e;

  // target holds pc bits 31:2
  typedef struct packed {
    tid_t thread;
    trc_kind_e kind;
    logic [TRACE_COUNT_W-1:0] count;
    logic [TRACE_TIME_W-1:0] delta;
    logic [TRACE_TARGET_W-1:0] target;
  } trc_rec_t;

  // what a thread reports to the trace unit each cycle, registered after WB
  typedef struct packed {
    logic retire;
    logic taken;
    logic mret;
    logic trap;
    logic cause_irq;
    logic [5:0] cause_code;
    logic [TRACE_TARGET_W-1:0] epc;
    logic [TRACE_TARGET_W-1:0] target;
    logic start;
    logic stop;
  } trc_evt_t;

endpackage
