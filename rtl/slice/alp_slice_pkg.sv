package alp_slice_pkg;

  import alp_pkg::*;

  localparam int unsigned MSHRS = 8;
  localparam int unsigned MSHR_W = 3;
  localparam int unsigned QDEPTH = 8;
  localparam int unsigned RQ_DEPTH = 4;
  localparam int unsigned RQ_W = 2;
  localparam int unsigned VB_ENTRIES = 4;
  localparam int unsigned VB_W = 2;
  localparam int unsigned RSPQ_DEPTH = 8;
  localparam int unsigned FILLQ_DEPTH = 8;
  localparam int unsigned HOLD_ENTRIES = 2;
  localparam int unsigned EVQ_DEPTH = 2;
  localparam int unsigned ROW_AW = SET_W + 1;
  localparam int unsigned KEY_W = 17;
  localparam int unsigned REPLAY_GEN_W = 2;

  localparam logic [11:0] REG_SLICE_PARTITION = 12'h000;
  localparam logic [11:0] REG_SLICE_FLUSH = 12'h008;
  localparam logic [11:0] REG_SLICE_STATUS = 12'h010;

  typedef enum logic [2:0] {
    OP_REQ,
    OP_REPLAY,
    OP_RQ,
    OP_FILL,
    OP_EVICT,
    OP_WALK
  } kind_e;

  typedef struct packed {
    kind_e kind;
    creq_t req;
    logic [MSHR_W-1:0] mshr;
    logic [SET_W-1:0] set;
    logic half;
    logic [1:0] word;
    logic [WAY_W-1:0] way;
    logic [VB_W-1:0] vb;
    logic keep;
    logic link_mshr;
    logic link_walker;
    logic [SLICE_WAYS-1:0] ways;
    logic zero;
    logic [REPLAY_GEN_W-1:0] gen;
    logic missed;
    logic late;
  } op_t;

  typedef struct packed {
    logic [SET_W-1:0] set;
    logic [WAY_W-1:0] way;
    logic [VB_W-1:0] vb;
    logic keep;
    logic link_mshr;
    logic [MSHR_W-1:0] mshr;
    logic link_walker;
  } evict_t;

  typedef struct packed {
    logic [SLICE_WAYS-1:0] ways;
    logic [ROW_AW-1:0] row;
    logic [BEAT_WORDS-1:0] words;
    logic [BEAT_WORDS-1:0] poison;
    beat_t data;
  } wr_t;

  function automatic logic [KEY_W-1:0] req_key(space_e space, logic [OFFSET_W-1:6] line);
    case (space)
      SPACE_MEM: return {2'b00, line};
      SPACE_SCRATCH: return {2'b01, 6'd0, line[14:6]};
      default: return {2'b10, 15'd0};
    endcase
  endfunction

  function automatic logic is_request(kind_e k);
    return (k == OP_REQ) || (k == OP_REPLAY) || (k == OP_RQ);
  endfunction

  function automatic op_t op_from_req(creq_t r, kind_e k, logic [MSHR_W-1:0] m);
    op_t op;
    op = '0;
    op.kind = k;
    op.req = r;
    op.mshr = m;
    op.set = r.addr[11:6];
    op.half = r.addr[5];
    op.word = r.addr[4:3];
    op.way = r.addr[14:12];
    return op;
  endfunction

  function automatic logic [SLICE_WAYS-1:0] first_one(logic [SLICE_WAYS-1:0] v);
    logic [SLICE_WAYS-1:0] f;
    f = '0;
    for (int w = SLICE_WAYS - 1; w >= 0; w--) begin
      if (v[w]) begin
        f = '0;
        f[w] = 1'b1;
      end
    end
    return f;
  endfunction

  function automatic logic [WAY_W-1:0] way_index(logic [SLICE_WAYS-1:0] v);
    logic [WAY_W-1:0] idx;
    idx = '0;
    for (int w = 0; w < SLICE_WAYS; w++) begin
      if (v[w]) begin
        idx = WAY_W'(w);
      end
    end
    return idx;
  endfunction

  function automatic logic [63:0] byte_mask(size_e size, logic [2:0] offset);
    logic [ 7:0] bytes;
    logic [63:0] mask;
    case (size)
      SIZE_B:  bytes = 8'h01;
      SIZE_H:  bytes = 8'h03;
      SIZE_W:  bytes = 8'h0F;
      default: bytes = 8'hFF;
    endcase
    bytes = bytes << offset;
    for (int b = 0; b < 8; b++) begin
      mask[b*8+:8] = {8{bytes[b]}};
    end
    return mask;
  endfunction


  // what the operation in S2 does
  typedef struct packed {
    logic rsp;
    crsp_t rsp_data;
    logic done;
    logic retry;
    logic push;
    logic alloc;
    logic write;
    logic [SLICE_WAYS-1:0] write_ways;
    beat_t write_data;
    logic [BEAT_WORDS-1:0] write_words;
    logic [BEAT_WORDS-1:0] write_poison;
    logic amo;
    logic set_dirty;
    logic clear_dirty;
    logic [SLICE_WAYS-1:0] inval;
    logic tag_write;
    logic evict;
    evict_t evict_entry;
    logic ackw;
    logic [VB_ENTRIES-1:0] ackw_mask;
    logic walk;
    logic refetch;
    logic corrected;
    logic uncorrected;
    logic tag_err;
    logic fill_pop;
    logic resv_set;
    logic resv_sc;
    logic resv_clear;
    logic vb_cap;
    logic vb_cap_half;
    logic vb_cap_abort;
    logic evict_done_mshr;
    logic evict_done_walker;
    logic walk_done;
    logic walk_abort;
    logic fill_done;
  } act_t;

endpackage
