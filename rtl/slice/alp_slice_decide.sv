module alp_slice_decide
  import alp_pkg::*;
  import alp_slice_pkg::*;
(
  input logic i_valid,
  // the op is passed whole, its MSHR number and walker fields are not needed here
  /* verilator lint_off UNUSEDSIGNAL */
  input op_t  i_op,
  /* verilator lint_on UNUSEDSIGNAL */

  // tag state of the set and the lookup
  input logic [SLICE_WAYS-1:0] i_valid_ways,
  input logic [SLICE_WAYS-1:0] i_dirty_ways,
  input logic [SLICE_WAYS-1:0] i_terr,
  input logic [SLICE_WAYS-1:0] i_fix_dirty,
  input logic [SLICE_WAYS-1:0] i_lost_dirty,
  input logic                  i_hit_any,
  input logic [     WAY_W-1:0] i_way,

  // addressed word
  input beat_t        i_row,
  input logic  [63:0] i_data,
  input logic         i_corrected,
  input logic         i_unc,
  input logic         i_new_bad,
  input logic  [63:0] i_load,
  input cw_t          i_store_cw,
  input logic         i_store_poison,
  input cw_t          i_scrub_cw,

  // fill beat
  input beat_t                        i_fill_row,
  input logic  [BEAT_WORDS-1:0][63:0] i_fill_word,
  input logic  [BEAT_WORDS-1:0]       i_fill_corrected,
  input logic  [BEAT_WORDS-1:0]       i_fill_unc,
  input logic  [BEAT_WORDS-1:0]       i_fill_poison,
  input logic                         i_head_valid,
  // only the op, size, address and return fields of the head are used
  /* verilator lint_off UNUSEDSIGNAL */
  input creq_t                        i_head,
  /* verilator lint_on UNUSEDSIGNAL */

  // tables and resources
  input logic                  i_rq_match,
  input logic                  i_mshr_match,
  input logic                  i_mshr_full,
  input logic                  i_mshr_free,
  input logic [    MSHR_W-1:0] i_mshr_alloc_idx,
  input logic [VB_ENTRIES-1:0] i_vb_match,
  input logic [VB_ENTRIES-1:0] i_vb_reserved,
  input logic [      VB_W-1:0] i_vb_free_idx,
  input logic                  i_evict_room,
  input logic [SLICE_WAYS-1:0] i_evict_pending,
  input logic                  i_evict_ok,
  input logic                  i_hold_free,
  input logic                  i_victim_found,
  input logic                  i_victim_dirty,
  input logic [     WAY_W-1:0] i_victim_way,
  input logic                  i_resv_ok,
  input logic                  i_walk_busy,
  input logic                  i_walk_aborted,
  input logic [           2:0] i_alloc_k,
  input logic [           2:0] i_scratch_k,

  output act_t o_act
);

  // write data and atomic fields of the request are used elsewhere
  /* verilator lint_off UNUSEDSIGNAL */
  creq_t q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic is_req;
  logic is_scratch;
  logic is_reg;
  logic [11:0] reg_addr;
  logic reg_size_ok;
  logic scratch_ok;

  assign q = i_op.req;
  assign is_req = i_valid && is_request(i_op.kind);
  assign is_scratch = is_req && (q.space == SPACE_SCRATCH);
  assign is_reg = is_req && (q.space != SPACE_MEM) && (q.space != SPACE_SCRATCH);
  assign reg_addr = q.addr[11:0];
  assign reg_size_ok = (q.size == SIZE_W) || (q.size == SIZE_D);
  assign scratch_ok = ({1'b0, q.addr[14:12]} + {1'b0, i_scratch_k}) >= 4'(SLICE_WAYS);

  logic reg_refuse;
  logic answer_missed;

  // every queued replay waited for a fill, and a replay-queue entry keeps what its lookups found
  assign answer_missed = (i_op.kind == OP_REPLAY) || ((i_op.kind == OP_RQ) && i_op.missed);

  always_comb begin
    reg_refuse = 1'b0;
    o_act.rsp = 1'b0;
    o_act.rsp_data = '0;
    o_act.rsp_data.dst = q.src;
    o_act.rsp_data.slot = q.slot;
    o_act.rsp_data.gen = q.gen;
    o_act.rsp_data.epoch = q.epoch;
    o_act.rsp_data.ack = (q.op == MOP_STORE) || (q.op == MOP_CBO_CLEAN) ||
                       (q.op == MOP_CBO_FLUSH) || (q.op == MOP_CBO_INVAL);
    o_act.done = 1'b0;
    o_act.retry = 1'b0;
    o_act.push = 1'b0;
    o_act.alloc = 1'b0;
    o_act.write = 1'b0;
    o_act.write_ways = '0;
    o_act.write_data = i_row;
    o_act.write_words = '0;
    o_act.write_poison = '0;
    o_act.amo = 1'b0;
    o_act.set_dirty = 1'b0;
    o_act.clear_dirty = 1'b0;
    o_act.inval = '0;
    o_act.tag_write = 1'b0;
    o_act.evict = 1'b0;
    o_act.evict_entry = '0;
    o_act.evict_entry.set = i_op.set;
    o_act.evict_entry.vb = i_vb_free_idx;
    o_act.ackw = 1'b0;
    o_act.ackw_mask = '0;
    o_act.walk = 1'b0;
    o_act.refetch = 1'b0;
    o_act.corrected = 1'b0;
    o_act.uncorrected = 1'b0;
    o_act.tag_err = 1'b0;
    o_act.fill_pop = 1'b0;
    o_act.resv_set = 1'b0;
    o_act.resv_sc = 1'b0;
    o_act.resv_clear = 1'b0;
    o_act.vb_cap = 1'b0;
    o_act.vb_cap_half = i_op.half;
    o_act.vb_cap_abort = 1'b0;
    o_act.evict_done_mshr = 1'b0;
    o_act.evict_done_walker = 1'b0;
    o_act.walk_done = 1'b0;
    o_act.walk_abort = 1'b0;
    o_act.fill_done = 1'b0;

    if (i_valid) begin
      case (i_op.kind)
        OP_FILL: begin
          o_act.write = 1'b1;
          o_act.write_ways[i_op.way] = 1'b1;
          o_act.write_data = i_fill_row;
          o_act.write_words = '1;
          o_act.write_poison = i_fill_unc;
          o_act.corrected = (i_fill_corrected != '0);
          o_act.uncorrected = ((i_fill_unc & ~i_fill_poison) != '0);
          // critical word: a load at the head of the queue is answered from the fill
          if (i_head_valid && (i_head.op == MOP_LOAD) && (i_head.addr[5] == i_op.half)) begin
            logic [63:0] w;
            logic [63:0] shifted;
            w = i_fill_word[i_head.addr[4:3]];
            shifted = w >> {i_head.addr[2:0], 3'b000};
            o_act.rsp = 1'b1;
            o_act.fill_pop = 1'b1;
            o_act.rsp_data.dst = i_head.src;
            o_act.rsp_data.slot = i_head.slot;
            o_act.rsp_data.gen = i_head.gen;
            o_act.rsp_data.epoch = i_head.epoch;
            o_act.rsp_data.ack = 1'b0;
            o_act.rsp_data.poison = i_fill_unc[i_head.addr[4:3]];
            o_act.rsp_data.missed = 1'b1;
            case (i_head.size)
              SIZE_B:  o_act.rsp_data.data = {56'd0, shifted[7:0]};
              SIZE_H:  o_act.rsp_data.data = {48'd0, shifted[15:0]};
              SIZE_W:  o_act.rsp_data.data = {32'd0, shifted[31:0]};
              default: o_act.rsp_data.data = shifted;
            endcase
          end
          if (i_op.half) begin
            o_act.tag_write = 1'b1;
            o_act.fill_done = 1'b1;
          end
        end

        OP_EVICT: begin
          if (!i_op.half) begin
            if (i_valid_ways[i_op.way] && i_dirty_ways[i_op.way]) begin
              o_act.vb_cap = 1'b1;
              if (i_op.keep) begin
                o_act.clear_dirty = 1'b1;
              end else begin
                o_act.inval[i_op.way] = 1'b1;
              end
            end else begin
              o_act.vb_cap_abort = 1'b1;
              if (!i_op.keep) begin
                o_act.inval[i_op.way] = 1'b1;
              end
            end
          end else begin
            o_act.vb_cap = i_evict_ok;
            o_act.evict_done_mshr = i_op.link_mshr;
            o_act.evict_done_walker = i_op.link_walker;
          end
        end

        OP_WALK: begin
          o_act.walk_done  = 1'b1;
          o_act.walk_abort = ((i_op.ways & i_valid_ways & i_dirty_ways) != '0) || i_walk_aborted;
          if (!o_act.walk_abort) begin
            if (!i_op.half) begin
              o_act.inval = i_op.ways;
            end
            if (i_op.zero) begin
              o_act.write = 1'b1;
              o_act.write_ways = i_op.ways;
              o_act.write_data = '0;
              o_act.write_words = '1;
            end
          end
        end

        default: begin
          if (is_reg) begin
            // slice registers
            o_act.done = 1'b1;
            o_act.rsp  = 1'b1;
            if (q.op inside {MOP_CBO_CLEAN, MOP_CBO_FLUSH, MOP_CBO_INVAL}) begin
              // a cbo on the register block does nothing
            end else if (!reg_size_ok || ((q.op != MOP_LOAD) && (q.op != MOP_STORE))) begin
              reg_refuse = 1'b1;
            end else if (q.op == MOP_LOAD) begin
              case (reg_addr)
                REG_SLICE_PARTITION: o_act.rsp_data.data = 64'(i_alloc_k);
                REG_SLICE_STATUS: o_act.rsp_data.data = {57'd0, i_scratch_k, 3'd0, i_walk_busy};
                default: reg_refuse = 1'b1;
              endcase
            end else if ((reg_addr == REG_SLICE_PARTITION) || (reg_addr == REG_SLICE_FLUSH)) begin
              if (i_walk_busy || (i_op.kind == OP_REQ && i_rq_match)) begin
                o_act.done  = 1'b0;
                o_act.rsp   = 1'b0;
                o_act.retry = 1'b1;
              end else begin
                // answered by the walker once its write-backs are acknowledged
                o_act.rsp  = 1'b0;
                o_act.walk = 1'b1;
              end
            end else begin
              reg_refuse = 1'b1;
            end

            // refused: poison for a load, an error acknowledgment for a store
            if (reg_refuse) begin
              o_act.rsp_data.err = o_act.rsp_data.ack;
              o_act.rsp_data.poison = !o_act.rsp_data.ack;
            end
          end else if (is_scratch) begin
            o_act.done = 1'b1;
            o_act.rsp  = 1'b1;
            if (!scratch_ok) begin
              // stale against the current partition: nothing is written
              if (o_act.rsp_data.ack) begin
                o_act.rsp_data.err = 1'b1;
              end else begin
                o_act.rsp_data.poison = 1'b1;
              end
            end else begin
              case (q.op)
                MOP_LOAD, MOP_LR: begin
                  o_act.rsp_data.data = i_load;
                  o_act.rsp_data.poison = i_unc;
                  o_act.resv_set = (q.op == MOP_LR);
                  if (i_corrected || i_new_bad) begin
                    o_act.write = 1'b1;
                    o_act.write_ways[i_way] = 1'b1;
                    o_act.write_words[i_op.word] = 1'b1;
                    o_act.write_poison[i_op.word] = i_unc;
                    o_act.write_data[i_op.word*CW_W+:CW_W] = i_scrub_cw;
                  end
                  o_act.corrected   = i_corrected;
                  o_act.uncorrected = i_new_bad;
                end
                MOP_STORE, MOP_SC: begin
                  o_act.resv_sc = (q.op == MOP_SC);
                  if ((q.op == MOP_STORE) || i_resv_ok) begin
                    o_act.write = 1'b1;
                    o_act.write_ways[i_way] = 1'b1;
                    o_act.write_words[i_op.word] = 1'b1;
                    o_act.write_poison[i_op.word] = i_store_poison;
                    o_act.write_data[i_op.word*CW_W+:CW_W] = i_store_cw;
                    o_act.resv_clear = 1'b1;
                    o_act.corrected = i_corrected && (q.size != SIZE_D);
                    o_act.uncorrected = i_new_bad && (q.size != SIZE_D);
                  end
                  o_act.rsp_data.data = 64'((q.op == MOP_SC) && !i_resv_ok);
                end
                MOP_AMO: begin
                  o_act.rsp_data.data = (q.size == SIZE_W) ?
                      {32'd0, (q.addr[2] ? i_data[63:32] : i_data[31:0])} : i_data;
                  o_act.rsp_data.poison = i_unc;
                  o_act.corrected = i_corrected;
                  o_act.uncorrected = i_new_bad;
                  if (!i_unc) begin
                    o_act.amo = 1'b1;
                    o_act.resv_clear = 1'b1;
                  end
                end
                default: begin
                end
              endcase
            end
          end else begin
            // cached local memory
            if ((i_op.kind == OP_REQ) && i_rq_match) begin
              o_act.retry = 1'b1;
            end else if ((i_op.kind != OP_REPLAY) && i_mshr_match) begin
              if (!i_mshr_full) begin
                o_act.push = 1'b1;
                o_act.done = 1'b1;
              end else begin
                o_act.retry = 1'b1;
              end
            end else if (i_lost_dirty != '0) begin
              // both tag copies failed on a dirty line: the data is gone
              o_act.tag_err = 1'b1;
              o_act.uncorrected = 1'b1;
              o_act.inval = i_terr & ~i_fix_dirty;
              o_act.done = 1'b1;
              o_act.rsp = 1'b1;
              if (o_act.rsp_data.ack) begin
                o_act.rsp_data.err = 1'b1;
              end else begin
                o_act.rsp_data.poison = 1'b1;
              end
            end else if (i_hit_any) begin
              if (i_terr != '0) begin
                o_act.tag_err = 1'b1;
                o_act.inval   = i_terr & ~i_fix_dirty;
              end
              case (q.op)
                MOP_LOAD, MOP_LR: begin
                  o_act.done = 1'b1;
                  o_act.rsp = 1'b1;
                  o_act.rsp_data.data = i_load;
                  o_act.rsp_data.missed = answer_missed;
                  o_act.rsp_data.poison = i_unc;
                  o_act.resv_set = (q.op == MOP_LR);
                  o_act.corrected = i_corrected;
                  o_act.uncorrected = i_new_bad;
                  if (i_corrected || i_new_bad) begin
                    o_act.write = 1'b1;
                    o_act.write_ways[i_way] = 1'b1;
                    o_act.write_words[i_op.word] = 1'b1;
                    o_act.write_poison[i_op.word] = i_unc;
                    o_act.write_data[i_op.word*CW_W+:CW_W] = i_scrub_cw;
                  end
                end
                MOP_STORE, MOP_SC: begin
                  o_act.done = 1'b1;
                  o_act.rsp = 1'b1;
                  o_act.resv_sc = (q.op == MOP_SC);
                  if ((q.op == MOP_STORE) || i_resv_ok) begin
                    o_act.write = 1'b1;
                    o_act.write_ways[i_way] = 1'b1;
                    o_act.write_words[i_op.word] = 1'b1;
                    o_act.write_poison[i_op.word] = i_store_poison;
                    o_act.write_data[i_op.word*CW_W+:CW_W] = i_store_cw;
                    o_act.set_dirty = 1'b1;
                    o_act.resv_clear = 1'b1;
                    o_act.corrected = i_corrected && (q.size != SIZE_D);
                    o_act.uncorrected = i_new_bad && (q.size != SIZE_D);
                  end
                  o_act.rsp_data.data = 64'((q.op == MOP_SC) && !i_resv_ok);
                end
                MOP_AMO: begin
                  o_act.done = 1'b1;
                  o_act.rsp = 1'b1;
                  o_act.rsp_data.missed = answer_missed;
                  o_act.rsp_data.data = (q.size == SIZE_W) ?
                      {32'd0, (q.addr[2] ? i_data[63:32] : i_data[31:0])} : i_data;
                  o_act.rsp_data.poison = i_unc;
                  o_act.corrected = i_corrected;
                  o_act.uncorrected = i_new_bad;
                  if (!i_unc) begin
                    o_act.amo = 1'b1;
                    o_act.set_dirty = 1'b1;
                    o_act.resv_clear = 1'b1;
                  end
                end
                MOP_CBO_CLEAN, MOP_CBO_FLUSH: begin
                  if (i_dirty_ways[i_way]) begin
                    if (i_evict_room && i_hold_free) begin
                      o_act.done = 1'b1;
                      o_act.evict = 1'b1;
                      o_act.evict_entry.way = i_way;
                      o_act.evict_entry.keep = (q.op == MOP_CBO_CLEAN);
                      o_act.ackw = 1'b1;
                      o_act.ackw_mask = i_vb_match | i_vb_reserved;
                      o_act.ackw_mask[i_vb_free_idx] = 1'b1;
                    end else begin
                      o_act.retry = 1'b1;
                    end
                  end else begin
                    o_act.done = 1'b1;
                    if (q.op == MOP_CBO_FLUSH) begin
                      o_act.inval[i_way] = 1'b1;
                    end
                    if ((i_vb_match | i_vb_reserved) != '0) begin
                      if (i_hold_free) begin
                        o_act.ackw = 1'b1;
                        o_act.ackw_mask = i_vb_match | i_vb_reserved;
                      end else begin
                        o_act.done  = 1'b0;
                        o_act.retry = 1'b1;
                        o_act.inval = '0;
                      end
                    end else begin
                      o_act.rsp = 1'b1;
                    end
                  end
                end
                default: begin
                  // cbo.inval drops the line with its data, but not before a write-back
                  // that an older clean or flush has queued for it
                  if (i_evict_pending[i_way]) begin
                    o_act.retry = 1'b1;
                  end else begin
                    o_act.done = 1'b1;
                    o_act.rsp = 1'b1;
                    o_act.inval[i_way] = 1'b1;
                  end
                end
              endcase
            end else if (i_fix_dirty != '0) begin
              // a dirty way with one good tag copy is written back before the line is fetched
              o_act.tag_err = 1'b1;
              o_act.inval   = i_terr & ~i_fix_dirty;
              o_act.retry   = 1'b1;
              if (i_evict_room) begin
                o_act.evict = 1'b1;
                o_act.evict_entry.way = way_index(first_one(i_fix_dirty));
              end
            end else begin
              if (i_terr != '0) begin
                o_act.tag_err = 1'b1;
                o_act.inval   = i_terr;
              end
              if (i_op.kind == OP_REPLAY) begin
                // the line left after its fill: fetch it again for the rest of the queue
                o_act.refetch = 1'b1;
              end else if ((q.op == MOP_CBO_CLEAN) || (q.op == MOP_CBO_FLUSH) ||
                           (q.op == MOP_CBO_INVAL)) begin
                o_act.done = 1'b1;
                if ((q.op != MOP_CBO_INVAL) && ((i_vb_match | i_vb_reserved) != '0)) begin
                  if (i_hold_free) begin
                    o_act.ackw = 1'b1;
                    o_act.ackw_mask = i_vb_match | i_vb_reserved;
                  end else begin
                    o_act.done  = 1'b0;
                    o_act.retry = 1'b1;
                  end
                end else begin
                  o_act.rsp = 1'b1;
                end
              end else if ((q.op == MOP_SC) && !i_resv_ok) begin
                o_act.done = 1'b1;
                o_act.rsp = 1'b1;
                o_act.resv_sc = 1'b1;
                o_act.rsp_data.data = 64'd1;
              end else if (i_mshr_free && i_victim_found && (!i_victim_dirty || i_evict_room)) begin
                o_act.alloc = 1'b1;
                o_act.done  = 1'b1;
                if (i_victim_dirty) begin
                  o_act.evict = 1'b1;
                  o_act.evict_entry.way = i_victim_way;
                  o_act.evict_entry.link_mshr = 1'b1;
                  o_act.evict_entry.mshr = i_mshr_alloc_idx;
                end else if (i_valid_ways[i_victim_way]) begin
                  o_act.inval[i_victim_way] = 1'b1;
                end
              end else begin
                o_act.retry = 1'b1;
              end
            end
          end
          if (o_act.ackw) begin
            o_act.rsp = 1'b0;
          end
        end
      endcase
    end
  end

endmodule
