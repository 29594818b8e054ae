module alp_mesh_if_table
  import alp_pkg::*, alp_cfg_pkg::*;
#(
  parameter int unsigned TABLE_ENTRIES = 8,
  parameter int unsigned SLICE_CAP = 4,
  localparam int unsigned ENTRY_W = $clog2(TABLE_ENTRIES),
  localparam int unsigned SLICE_SPAN = 1 << SLICE_W
) (
  input logic i_clk,
  input logic i_rst_n,
  input logic i_cluster_rst_n,

  // requests from the request network checks
  output logic [SLICE_SPAN-1:0] o_room,
  input  logic                  i_push,
  input  creq_t                 i_push_req,
  input  logic      [RUN_W-1:0]  i_push_run,
  input  slice_id_t             i_push_slice,

  // cache switch mesh ingress
  output logic  o_min_req_valid,
  output creq_t o_min_req,
  output tgt_t  o_min_req_tgt,
  input  logic  i_min_req_ready,

  // slice answers, with their return fields put back
  input  logic               i_answer_valid,
  input  crsp_t              i_answer,
  output crsp_t              o_answer,
  output logic [RUN_W-1:0]   o_answer_run,
  output logic [ENTRY_W-1:0] o_answer_entry,

  // entries freed as their answers are injected
  input logic               i_free,
  input logic [ENTRY_W-1:0] i_free_entry,

  // error answers of the entries that a cluster reset left without a slice answer
  output logic             o_owed_valid,
  output crsp_t            o_owed,
  output logic [RUN_W-1:0] o_owed_run,
  input  logic             i_owed_take
);

  localparam int unsigned CAP_W = $clog2(SLICE_CAP + 1);
  localparam int unsigned TAG_W = SLOT_W + GEN_W;

  typedef logic [TAG_W-1:0] tag_t;

  typedef struct packed {
    tag_t tag;
    logic [RUN_W-1:0] run;
  } ret_t;

  // entries, answered once the slice answer is queued, owed once a reset has taken the slice
  logic [TABLE_ENTRIES-1:0] used_r;
  logic [TABLE_ENTRIES-1:0] answered_r;
  logic [TABLE_ENTRIES-1:0] owed_r;
  slice_id_t [TABLE_ENTRIES-1:0] slice_r;
  ret_t [TABLE_ENTRIES-1:0] ret_r;
  creq_t [TABLE_ENTRIES-1:0] req_r;

  // per slice: entries held and the queue of entries not yet taken by the switch
  logic [NUM_SLICES-1:0][CAP_W-1:0] held_r;
  logic [NUM_SLICES-1:0][SLICE_CAP-1:0][ENTRY_W-1:0] queue_r;
  logic [NUM_SLICES-1:0][CAP_W-1:0] queued_r;
  logic [NUM_SLICES-1:0] room_r;

  // presented request
  logic show_r;
  logic [NUM_SLICES-1:0] pick_r;
  logic [ENTRY_W-1:0] entry_r;
  logic [TABLE_ENTRIES-1:0] entry_sel_r;
  tgt_t tgt_r;

  // error answer being offered
  logic owed_valid_r;
  logic [ENTRY_W-1:0] owed_entry_r;
  crsp_t owed_r_rsp;
  logic [RUN_W-1:0] owed_run_r;

  logic in_reset;
  logic [ENTRY_W-1:0] alloc;
  logic take;
  logic free;
  logic [ENTRY_W-1:0] free_entry;
  logic [TABLE_ENTRIES-1:0] owed_left;
  logic owed_load;
  logic [ENTRY_W-1:0] owed_pick;
  logic [TABLE_ENTRIES-1:0] used_nxt;
  logic [NUM_SLICES-1:0][CAP_W-1:0] held_nxt;
  logic [NUM_SLICES-1:0][SLICE_CAP-1:0][ENTRY_W-1:0] queue_nxt;
  logic [NUM_SLICES-1:0][CAP_W-1:0] queued_nxt;
  logic [NUM_SLICES-1:0] waiting;
  logic [NUM_SLICES-1:0] gnt;
  logic [$clog2(NUM_SLICES)-1:0] gnt_idx;
  logic gnt_valid;
  logic [ENTRY_W-1:0] entry_nxt;
  slice_id_t free_slice;
  creq_t shown;

  // lowest free entry
  always_comb begin
    alloc = '0;
    for (int e = TABLE_ENTRIES - 1; e >= 0; e--) begin
      if (!used_r[e]) begin
        alloc = ENTRY_W'(e);
      end
    end
  end

  assign in_reset = !i_cluster_rst_n;
  assign take = show_r && i_min_req_ready && !in_reset;
  assign free = i_free || i_owed_take;
  assign free_entry = i_owed_take ? owed_entry_r : i_free_entry;
  assign free_slice = slice_r[free_entry];

  // next state of the entries and the queues
  always_comb begin
    used_nxt = used_r;
    if (free) begin
      used_nxt[free_entry] = 1'b0;
    end
    if (i_push) begin
      used_nxt[alloc] = 1'b1;
    end

    for (int s = 0; s < NUM_SLICES; s++) begin
      logic push;
      logic pop;
      logic [CAP_W-1:0] kept;
      push = i_push && (i_push_slice == SLICE_W'(s));
      pop = take && pick_r[s];
      held_nxt[s] = held_r[s] + CAP_W'(push) - CAP_W'(free && (free_slice == SLICE_W'(s)));

      // the queue shifts toward its head
      queue_nxt[s] = queue_r[s];
      if (pop) begin
        for (int k = 0; k < SLICE_CAP - 1; k++) begin
          queue_nxt[s][k] = queue_r[s][k+1];
        end
      end
      kept = queued_r[s] - CAP_W'(pop);
      if (push) begin
        queue_nxt[s][kept] = alloc;
      end
      queued_nxt[s] = kept + CAP_W'(push);
      // a reset empties the queues, and their entries are owed an answer
      if (in_reset) begin
        queued_nxt[s] = '0;
      end
      waiting[s] = (queued_nxt[s] != '0);
    end
  end

  // The slices take turns at the port every cycle, so a slice that refuses its request
  // costs the others one cycle and no more.
  alp_rr_arb #(
    .N(NUM_SLICES)
  ) u_turn (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_req(waiting),
    .i_advance(1'b1),
    .o_gnt(gnt),
    .o_gnt_idx(gnt_idx),
    .o_valid(gnt_valid)
  );

  assign entry_nxt = queue_nxt[gnt_idx][0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      used_r <= '0;
      held_r <= '0;
      queued_r <= '0;
      room_r <= '0;
      show_r <= 1'b0;
      pick_r <= '0;
      entry_sel_r <= '0;
    end else begin
      used_r <= used_nxt;
      held_r <= held_nxt;
      queued_r <= queued_nxt;
      for (int s = 0; s < NUM_SLICES; s++) begin
        room_r[s] <= (used_nxt != '1) && (held_nxt[s] < CAP_W'(SLICE_CAP));
      end
      show_r <= gnt_valid;
      pick_r <= gnt;
      entry_sel_r <= '0;
      entry_sel_r[entry_nxt] <= gnt_valid;
    end
  end

  // Every entry without a slice answer is owed an error answer at a cluster reset. The slices
  // are reset with the cluster, so none of them answers such an entry later.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      answered_r <= '0;
      owed_r <= '0;
    end else begin
      if (i_answer_valid) begin
        answered_r[o_answer_entry] <= 1'b1;
      end
      if (in_reset) begin
        owed_r <= owed_r | (used_r & ~answered_r);
      end
      if (free) begin
        answered_r[free_entry] <= 1'b0;
        owed_r[free_entry] <= 1'b0;
      end
    end
  end

  // one owed entry at a time, registered ahead of injection
  assign owed_left = owed_r & ~((TABLE_ENTRIES'(owed_valid_r)) << owed_entry_r);
  assign owed_load = (!owed_valid_r || i_owed_take) && (owed_left != '0);

  always_comb begin
    owed_pick = '0;
    for (int e = TABLE_ENTRIES - 1; e >= 0; e--) begin
      if (owed_left[e]) begin
        owed_pick = ENTRY_W'(e);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      owed_valid_r <= 1'b0;
    end else if (owed_load) begin
      owed_valid_r <= 1'b1;
    end else if (i_owed_take) begin
      owed_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (owed_load) begin
      // verilator lint_off UNUSEDSIGNAL
      creq_t req;
      // verilator lint_on UNUSEDSIGNAL
      logic store;
      req = req_r[owed_pick];
      store = (req.op == MOP_STORE) || (req.op == MOP_CBO_CLEAN) || (req.op == MOP_CBO_FLUSH) ||
          (req.op == MOP_CBO_INVAL);
      owed_entry_r <= owed_pick;
      owed_run_r <= ret_r[owed_pick].run;
      owed_r_rsp <= '{
          dst: req.src,
          ack: store,
          slot: ret_r[owed_pick].tag[TAG_W-1-:SLOT_W],
          gen: ret_r[owed_pick].tag[GEN_W-1:0],
          epoch: req.epoch,
          data: '0,
          poison: !store,
          err: 1'b1,
          missed: 1'b0
      };
    end
  end

  assign o_owed_valid = owed_valid_r;
  assign o_owed = owed_r_rsp;
  assign o_owed_run = owed_run_r;

  always_ff @(posedge i_clk) begin
    queue_r <= queue_nxt;
    entry_r <= entry_nxt;
    tgt_r <= TGT_W'(gnt_idx);
    if (i_push) begin
      slice_r[alloc] <= i_push_slice;
      ret_r[alloc] <= '{tag: {i_push_req.slot, i_push_req.gen}, run: i_push_run};
      req_r[alloc] <= i_push_req;
    end
  end

  always_comb begin
    shown = '0;
    for (int e = 0; e < TABLE_ENTRIES; e++) begin
      shown = shown | (entry_sel_r[e] ? req_r[e] : '0);
    end
  end

  // The slice only echoes slot and gen, so they carry the entry number to the slice and back,
  // and the requester's values wait in the table with its run. Entry numbers are unique among open requests,
  // as a thread's slot and generation are.
  always_comb begin
    o_min_req = shown;
    {o_min_req.slot, o_min_req.gen} = TAG_W'(entry_r);
  end

  assign o_min_req_valid = show_r && !in_reset;
  assign o_min_req_tgt = tgt_r;

  assign o_answer_entry = ENTRY_W'({i_answer.slot, i_answer.gen});

  always_comb begin
    o_answer = i_answer;
    {o_answer.slot, o_answer.gen} = ret_r[o_answer_entry].tag;
  end

  assign o_answer_run = ret_r[o_answer_entry].run;

  always_comb begin
    o_room = '0;
    o_room[NUM_SLICES-1:0] = room_r;
  end

  if (ENTRY_W > TAG_W) begin : g_size
    $error("the table has more entries than slot and gen can number");
  end

  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_checks
    a_held_cap :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) held_r[s] <= CAP_W'(SLICE_CAP));
    a_queued_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) queued_r[s] <= held_r[s]);
    a_shown_head :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      show_r && pick_r[s] |-> (queued_r[s] != '0) && (queue_r[s][0] == entry_r));
  end

  a_push_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_push |-> (int'(i_push_slice) < NUM_SLICES) && o_room[i_push_slice]);
  a_free_used :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_free |-> used_r[i_free_entry]);
  a_free_answered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_free |-> answered_r[i_free_entry] && !owed_r[i_free_entry]);
  a_one_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_free && i_owed_take));
  a_answer_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_answer_valid |-> used_r[o_answer_entry] && !answered_r[o_answer_entry] &&
      !owed_r[o_answer_entry]);
  a_owed_take :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_owed_take |-> owed_valid_r && owed_r[owed_entry_r] && used_r[owed_entry_r]);
  a_owed_unanswered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (owed_r & answered_r) == '0);
  a_none_shown_in_reset :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) in_reset |=> !show_r);
  a_shown_used :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) show_r |-> used_r[entry_r]);
  a_shown_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) show_r |-> $onehot(entry_sel_r));

endmodule
