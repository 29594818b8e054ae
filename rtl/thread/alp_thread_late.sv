module alp_thread_late
  import alp_pkg::*;
  import alp_thread_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,

  // slot allocation at MEM
  input  logic               i_alloc,
  input  logic  [SLOT_W-1:0] i_alloc_slot,
  input  logic  [       4:0] i_alloc_rd,
  input  logic               i_alloc_rd_wr,
  input  logic               i_alloc_fp,
  input  size_e              i_alloc_size,
  input  logic               i_alloc_signed,
  input  logic               i_alloc_remote,
  input  logic               i_alloc_miss,
  output logic  [ GEN_W-1:0] o_alloc_gen,

  // the allocating instruction leaves WB: retired, or trapped and its request cancelled
  input logic              i_commit,
  input logic              i_release,
  input logic [SLOT_W-1:0] i_wb_slot,

  // acknowledgments and the destination field are handled elsewhere
  // verilator lint_off UNUSEDSIGNAL
  input logic  i_lrsp_valid,
  input crsp_t i_lrsp,
  input logic  i_rsp_valid,
  input crsp_t i_rsp,
  // verilator lint_on UNUSEDSIGNAL
  input logic  i_tick,

  input  logic        i_fpu_rsp_valid,
  input  frsp_t       i_fpu_rsp,
  output logic        o_fpu_rsp_ready,
  output logic        o_fflags_valid,
  output logic  [4:0] o_fflags,

  // state seen by issue and MEM
  output logic [LOAD_SLOTS-1:0]           o_free,
  output logic [LOAD_SLOTS-1:0]           o_busy,
  output logic                            o_lost,
  output logic [LOAD_SLOTS-1:0]           o_full,
  output logic [LOAD_SLOTS-1:0]           o_answer,
  output logic [LOAD_SLOTS-1:0]           o_through_open,
  output logic [LOAD_SLOTS-1:0]           o_through,
  output logic [LOAD_SLOTS-1:0]           o_written,
  output logic [ LATE_SRCS-1:0]           o_grant,
  output logic [ LATE_SRCS-1:0][XLEN-1:0] o_data,
  output logic [LOAD_SLOTS-1:0]           o_poison,
  output logic                            o_fpu_valid,
  output logic [           4:0]           o_fpu_rd,
  output logic                            o_fpu_rd_fp,
  output logic                            o_empty,

  // second register file write port
  output logic            o_wb_valid,
  output logic [     4:0] o_wb_rd,
  output logic            o_wb_fp,
  output logic [XLEN-1:0] o_wb_data,
  output logic            o_wb_poison,

  // load answers that fill no slot
  output logic o_drop_local,
  output logic o_drop_switch,

  // a load, LR or AMO answer that missed in its slice takes the write port
  output logic o_missed
);

  localparam int unsigned TICKS_TIMEOUT = 3;
  localparam int unsigned TICKS_QUARANTINE = 7;
  localparam int unsigned GENS = 2 ** GEN_W;

  typedef enum logic [1:0] {
    SLOT_FREE = 2'd0,
    SLOT_BUSY = 2'd1,
    SLOT_FULL = 2'd2,
    SLOT_QUARANTINE = 2'd3
  } slot_state_e;

  slot_state_e [LOAD_SLOTS-1:0] state_r;
  logic [LOAD_SLOTS-1:0][GEN_W-1:0] gen_r;
  logic [LOAD_SLOTS-1:0][4:0] rd_r;
  logic [LOAD_SLOTS-1:0] rd_wr_r;
  logic [LOAD_SLOTS-1:0] fp_r;
  size_e [LOAD_SLOTS-1:0] size_r;
  logic [LOAD_SLOTS-1:0] signed_r;
  logic [LOAD_SLOTS-1:0] remote_r;
  logic [LOAD_SLOTS-1:0] committed_r;
  logic [LOAD_SLOTS-1:0] timed_out_r;
  logic [LOAD_SLOTS-1:0][2:0] ticks_r;
  logic [LOAD_SLOTS-1:0][XLEN-1:0] data_r;
  logic [LOAD_SLOTS-1:0] poison_r;

  // generations whose request timed out and whose answer has not arrived
  logic [LOAD_SLOTS-1:0][GENS-1:0] stale_r;
  logic [LOAD_SLOTS-1:0][GEN_W-1:0] next_gen;
  logic [LOAD_SLOTS-1:0] usable;
  logic [LOAD_SLOTS-1:0][GENS-1:0] stale_arrival;
  logic [LOAD_SLOTS-1:0] stale_set;

  logic fpu_valid_r;
  logic live_r;
  // the flags go to the CSR file on acceptance and are not kept
  // verilator lint_off UNUSEDSIGNAL
  frsp_t fpu_r;
  // verilator lint_on UNUSEDSIGNAL

  // age_r[i][j]: source i became ready before source j
  logic [LATE_SRCS-1:0][LATE_SRCS-1:0] age_r;

  logic [LOAD_SLOTS-1:0] fill_local;
  logic [LOAD_SLOTS-1:0] fill_switch;
  logic [LOAD_SLOTS-1:0] fill;
  logic [LOAD_SLOTS-1:0] late_answer;
  logic [LOAD_SLOTS-1:0] expire;
  logic [LOAD_SLOTS-1:0][XLEN-1:0] fill_data;
  logic [LOAD_SLOTS-1:0] fill_poison;
  logic [LATE_SRCS-1:0] full;
  logic [LATE_SRCS-1:0] becomes_full;
  logic [LATE_SRCS-1:0] eligible;
  logic [LATE_SRCS-1:0] grant;
  logic [LOAD_SLOTS-1:0] through;

  // an answer that went straight through, written in the next cycle
  logic through_valid_r;
  logic [SLOT_W-1:0] through_slot_r;
  logic [4:0] through_rd_r;
  logic through_fp_r;
  logic [XLEN-1:0] through_data_r;
  logic through_poison_r;
  logic switch_fills;
  logic [SLOT_W-1:0] answer_slot;
  logic [XLEN-1:0] answer_data;
  logic fpu_accept;

  function automatic logic [XLEN-1:0] extend(logic [XLEN-1:0] data, size_e size, logic sign,
                                             logic fp);
    logic [XLEN-1:0] value;
    unique case (size)
      SIZE_B:  value = sign ? {{56{data[7]}}, data[7:0]} : {56'd0, data[7:0]};
      SIZE_H:  value = sign ? {{48{data[15]}}, data[15:0]} : {48'd0, data[15:0]};
      SIZE_W:  value = sign ? {{32{data[31]}}, data[31:0]} : {32'd0, data[31:0]};
      default: value = data;
    endcase
    // single-precision loads are NaN-boxed
    if (fp && (size == SIZE_W)) begin
      value = {32'hFFFF_FFFF, data[31:0]};
    end
    return value;
  endfunction

  // responses that fill a slot
  always_comb begin
    o_drop_local  = i_lrsp_valid && !i_lrsp.ack;
    o_drop_switch = i_rsp_valid && !i_rsp.ack;
    for (int s = 0; s < LOAD_SLOTS; s++) begin
      fill_local[s] = i_lrsp_valid && !i_lrsp.ack && (i_lrsp.slot == SLOT_W'(s))
                   && (i_lrsp.gen == gen_r[s]);
      fill_switch[s] = i_rsp_valid && !i_rsp.ack && (i_rsp.slot == SLOT_W'(s))
                    && (i_rsp.gen == gen_r[s]);
      fill[s] = (fill_local[s] || fill_switch[s]) && (state_r[s] == SLOT_BUSY);
      late_answer[s] = (fill_local[s] || fill_switch[s])
                    && ((state_r[s] == SLOT_QUARANTINE) || (state_r[s] == SLOT_FULL));
      expire[s] = (state_r[s] == SLOT_BUSY) && remote_r[s] && i_tick
               && (ticks_r[s] == 3'(TICKS_TIMEOUT - 1));
      fill_data[s] =
          extend(fill_switch[s] ? i_rsp.data : i_lrsp.data, size_r[s], signed_r[s], fp_r[s]);
      fill_poison[s] = fill_local[s] ? i_lrsp.poison : i_rsp.poison;
      if (fill_local[s] && (state_r[s] == SLOT_BUSY)) begin
        o_drop_local = 1'b0;
      end
      if (fill_switch[s] && (state_r[s] == SLOT_BUSY)) begin
        o_drop_switch = 1'b0;
      end
    end
  end

  // The generation after the current one that has no answer outstanding. A slot whose four
  // generations all wait for lost answers is out of use, because any of them may still come.
  always_comb begin
    for (int s = 0; s < LOAD_SLOTS; s++) begin
      logic found;
      found = 1'b0;
      next_gen[s] = gen_r[s] + 1'b1;
      for (int i = 1; i <= GENS; i++) begin
        if (!found && !stale_r[s][GEN_W'(gen_r[s]+GEN_W'(i))]) begin
          found = 1'b1;
          next_gen[s] = GEN_W'(gen_r[s] + GEN_W'(i));
        end
      end
      usable[s] = (stale_r[s] != '1);
    end
  end

  // stale generations: marked when the quarantine runs out, cleared by their answer
  always_comb begin
    for (int s = 0; s < LOAD_SLOTS; s++) begin
      stale_set[s] = (state_r[s] == SLOT_QUARANTINE) && !late_answer[s] && i_tick
                  && (ticks_r[s] == 3'(TICKS_QUARANTINE - 1));
      for (int g = 0; g < GENS; g++) begin
        stale_arrival[s][g] =
            (i_lrsp_valid && !i_lrsp.ack && (i_lrsp.slot == SLOT_W'(s)) && (i_lrsp.gen == GEN_W'(g)))
            || (i_rsp_valid && !i_rsp.ack && (i_rsp.slot == SLOT_W'(s)) && (i_rsp.gen == GEN_W'(g)));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stale_r <= '0;
    end else begin
      for (int s = 0; s < LOAD_SLOTS; s++) begin
        for (int g = 0; g < GENS; g++) begin
          if (stale_arrival[s][g]) begin
            stale_r[s][g] <= 1'b0;
          end else if (stale_set[s] && (gen_r[s] == GEN_W'(g))) begin
            stale_r[s][g] <= 1'b1;
          end
        end
      end
    end
  end

  // late results enter the second write port oldest first
  always_comb begin
    for (int s = 0; s < LOAD_SLOTS; s++) begin
      full[s] = (state_r[s] == SLOT_FULL);
      eligible[s] = full[s] && committed_r[s];
    end
    full[LOAD_SLOTS] = fpu_valid_r;
    eligible[LOAD_SLOTS] = fpu_valid_r;

    grant = '0;
    for (int i = 0; i < LATE_SRCS; i++) begin
      logic older_waiting;
      older_waiting = 1'b0;
      for (int j = 0; j < LATE_SRCS; j++) begin
        if ((j != i) && eligible[j] && age_r[j][i]) begin
          older_waiting = 1'b1;
        end
      end
      grant[i] = eligible[i] && !older_waiting && !through_valid_r;
    end

    // With nothing waiting and nothing else completing, an answer frees its slot at once
    // and is written in the next cycle from a register, so that a later writer of the
    // register need not wait for the slot and the answer stays off the register file's
    // write port. Results that complete together keep their index order in the arbiter.
    through = '0;
    if ((eligible == '0) && (expire == '0) && !fpu_accept
        && ((fill & (fill - LOAD_SLOTS'(1))) == '0)) begin
      through = fill & committed_r;
    end
  end

  always_comb begin
    for (int s = 0; s < LOAD_SLOTS; s++) begin
      becomes_full[s] = (fill[s] && !through[s]) || expire[s];
    end
    becomes_full[LOAD_SLOTS] = fpu_accept;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      through_valid_r <= 1'b0;
    end else begin
      through_valid_r <= 1'b0;
      for (int s = 0; s < LOAD_SLOTS; s++) begin
        if (through[s]) begin
          through_valid_r <= rd_wr_r[s];
        end
      end
    end
  end

  // The answer that may go through is picked by the switch port alone, whose fields come
  // from flops, and is registered in every cycle. The local answer arrives late from the
  // slice, and through_valid_r tells whether the register holds a result.
  always_comb begin
    switch_fills = 1'b0;
    for (int s = 0; s < LOAD_SLOTS; s++) begin
      if (fill_switch[s] && (state_r[s] == SLOT_BUSY)) begin
        switch_fills = 1'b1;
      end
    end
    answer_slot = switch_fills ? i_rsp.slot : i_lrsp.slot;
    answer_data = switch_fills ? i_rsp.data : i_lrsp.data;
  end

  always_ff @(posedge i_clk) begin
    through_slot_r <= answer_slot;
    through_rd_r <= rd_r[answer_slot];
    through_fp_r <= fp_r[answer_slot];
    through_data_r <= extend(answer_data, size_r[answer_slot], signed_r[answer_slot],
                             fp_r[answer_slot]);
    through_poison_r <= switch_fills ? i_rsp.poison : i_lrsp.poison;
  end

  always_comb begin
    o_wb_valid = 1'b0;
    o_wb_rd = fpu_r.rd;
    o_wb_fp = fpu_r.rd_fp;
    o_wb_data = fpu_r.data;
    o_wb_poison = 1'b0;
    if (grant[LOAD_SLOTS]) begin
      o_wb_valid = 1'b1;
    end
    for (int s = 0; s < LOAD_SLOTS; s++) begin
      if (grant[s]) begin
        o_wb_valid = rd_wr_r[s];
        o_wb_rd = rd_r[s];
        o_wb_fp = fp_r[s];
        o_wb_data = data_r[s];
        o_wb_poison = poison_r[s];
      end
    end
    if (through_valid_r) begin
      o_wb_valid = 1'b1;
      o_wb_rd = through_rd_r;
      o_wb_fp = through_fp_r;
      o_wb_data = through_data_r;
      o_wb_poison = through_poison_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      age_r <= '0;
    end else begin
      for (int i = 0; i < LATE_SRCS; i++) begin
        if (becomes_full[i]) begin
          for (int j = 0; j < LATE_SRCS; j++) begin
            age_r[i][j] <= 1'b0;
            // sources that fill in the same cycle are ordered by index
            age_r[j][i] <= (j != i) && ((full[j] && !grant[j]) || (becomes_full[j] && (j < i)));
          end
        end
      end
    end
  end

  // load slots
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= '{default: SLOT_FREE};
      gen_r <= '0;
      rd_r <= '0;
      rd_wr_r <= '0;
      fp_r <= '0;
      size_r <= '{default: SIZE_D};
      signed_r <= '0;
      remote_r <= '0;
      committed_r <= '0;
      timed_out_r <= '0;
      ticks_r <= '0;
      poison_r <= '0;
    end else begin
      for (int s = 0; s < LOAD_SLOTS; s++) begin
        if (i_tick && ((state_r[s] == SLOT_BUSY) || timed_out_r[s])) begin
          ticks_r[s] <= ticks_r[s] + 1'b1;
        end

        unique case (state_r[s])
          SLOT_FREE: begin
            if (i_alloc && (i_alloc_slot == SLOT_W'(s))) begin
              state_r[s] <= SLOT_BUSY;
              gen_r[s] <= next_gen[s];
              rd_r[s] <= i_alloc_rd;
              rd_wr_r[s] <= i_alloc_rd_wr;
              fp_r[s] <= i_alloc_fp;
              size_r[s] <= i_alloc_size;
              signed_r[s] <= i_alloc_signed;
              remote_r[s] <= i_alloc_remote;
              committed_r[s] <= 1'b0;
              timed_out_r[s] <= 1'b0;
              ticks_r[s] <= '0;
            end
          end
          SLOT_BUSY: begin
            if (fill[s]) begin
              state_r[s]  <= through[s] ? SLOT_FREE : SLOT_FULL;
              poison_r[s] <= fill_poison[s];
            end else if (expire[s]) begin
              // no answer after three ticks: complete with poison and wait for the late answer
              state_r[s] <= SLOT_FULL;
              poison_r[s] <= 1'b1;
              timed_out_r[s] <= 1'b1;
              ticks_r[s] <= '0;
            end
          end
          SLOT_FULL: begin
            if (late_answer[s]) begin
              timed_out_r[s] <= 1'b0;
            end
            if (grant[s]) begin
              state_r[s] <= (timed_out_r[s] && !late_answer[s]) ? SLOT_QUARANTINE : SLOT_FREE;
            end
          end
          default: begin
            if (late_answer[s] || (i_tick && (ticks_r[s] == 3'(TICKS_QUARANTINE - 1)))) begin
              state_r[s] <= SLOT_FREE;
              timed_out_r[s] <= 1'b0;
            end
          end
        endcase

        if (i_commit && (i_wb_slot == SLOT_W'(s))) begin
          committed_r[s] <= 1'b1;
        end
        if (i_release && (i_wb_slot == SLOT_W'(s))) begin
          state_r[s] <= SLOT_FREE;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int s = 0; s < LOAD_SLOTS; s++) begin
      if (fill[s]) begin
        data_r[s] <= fill_data[s];
      end else if (expire[s]) begin
        data_r[s] <= '0;
      end
    end
  end

  // FPU result register; the FPU offers a result only while it is empty
  // nothing is accepted before the first cycle out of reset
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_r <= 1'b0;
    end else begin
      live_r <= 1'b1;
    end
  end

  assign o_fpu_rsp_ready = live_r && !fpu_valid_r;
  assign fpu_accept = i_fpu_rsp_valid && o_fpu_rsp_ready;
  assign o_fflags_valid = fpu_accept;
  assign o_fflags = i_fpu_rsp.flags;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fpu_valid_r <= 1'b0;
    end else if (fpu_accept) begin
      fpu_valid_r <= 1'b1;
    end else if (grant[LOAD_SLOTS]) begin
      fpu_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (fpu_accept) begin
      fpu_r <= i_fpu_rsp;
    end
  end

  // outputs
  always_comb begin
    for (int s = 0; s < LOAD_SLOTS; s++) begin
      o_free[s]   = (state_r[s] == SLOT_FREE) && usable[s];
      o_busy[s]   = (state_r[s] == SLOT_BUSY);
      o_full[s]   = (state_r[s] == SLOT_FULL);
      o_data[s]   = data_r[s];
      o_poison[s] = poison_r[s];
    end
    o_data[LOAD_SLOTS] = fpu_r.data;
  end

  assign o_lost = (usable == '0);
  // For the issue: an answer of the slot's generation on either port, and whether a single
  // answer would go through. These leave out the slot state, which issue checks from flops.
  always_comb begin
    for (int s = 0; s < LOAD_SLOTS; s++) begin
      o_answer[s] = fill_local[s] || fill_switch[s];
      o_through_open[s] = committed_r[s] && (eligible == '0) && (expire == '0) && !fpu_accept;
    end
  end

  assign o_through = through;

  always_comb begin
    for (int s = 0; s < LOAD_SLOTS; s++) begin
      o_written[s] = through_valid_r && (through_slot_r == SLOT_W'(s));
    end
  end
  assign o_grant = grant;

  assign o_fpu_valid = fpu_valid_r;
  assign o_fpu_rd = fpu_r.rd;
  assign o_fpu_rd_fp = fpu_r.rd_fp;
  assign o_alloc_gen = next_gen[i_alloc_slot];

  always_comb begin
    o_empty = !fpu_valid_r && !through_valid_r;
    for (int s = 0; s < LOAD_SLOTS; s++) begin
      if ((state_r[s] == SLOT_BUSY) || (state_r[s] == SLOT_FULL)) begin
        o_empty = 1'b0;
      end
    end
  end

  // Missed answers are counted as they take the write port, one a cycle. An answer that
  // goes straight through counts in its arrival cycle, in which no slot is granted.
  logic [LOAD_SLOTS-1:0] miss_counted_r;
  logic [LOAD_SLOTS-1:0] missed_r;
  logic [LOAD_SLOTS-1:0] fill_missed;

  always_comb begin
    for (int s = 0; s < LOAD_SLOTS; s++) begin
      fill_missed[s] = miss_counted_r[s] && (fill_local[s] ? i_lrsp.missed : i_rsp.missed);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      miss_counted_r <= '0;
      missed_r <= '0;
    end else begin
      for (int s = 0; s < LOAD_SLOTS; s++) begin
        if (i_alloc && (i_alloc_slot == SLOT_W'(s))) begin
          miss_counted_r[s] <= i_alloc_miss;
        end
        if (fill[s]) begin
          missed_r[s] <= fill_missed[s];
        end else if (expire[s]) begin
          missed_r[s] <= 1'b0;
        end
      end
    end
  end

  assign o_missed = ((grant[LOAD_SLOTS-1:0] & missed_r) != '0) || ((through & fill_missed) != '0);

  // assertions
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_alloc |-> (state_r[i_alloc_slot] == SLOT_FREE));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0({grant, through}));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) through_valid_r |-> (grant == '0));

  // a late answer may meet the answer of a newer load to the same slot, never its twin
  for (genvar s = 0; s < LOAD_SLOTS; s++) begin : g_slot_check
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !(fill_local[s] && fill_switch[s]));
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     (state_r[s] == SLOT_BUSY) |-> !stale_r[s][gen_r[s]]);
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     i_alloc && (i_alloc_slot == SLOT_W'(s)) |-> usable[s]);
  end

endmodule
