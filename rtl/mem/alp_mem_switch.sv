module alp_mem_switch
  import alp_pkg::*, alp_cfg_pkg::*;
#(
  parameter int unsigned REQS = NUM_MREQ,
  parameter int unsigned BANKS = NUM_BANKS,
  parameter int unsigned ROWS = BANK_ROWS,
  parameter int unsigned LOCK_REQ = MREQ_CTRL,
  localparam int unsigned BANK_ROW_BITS = $clog2(ROWS),
  localparam int unsigned REQ_IDX_W = (REQS > 1) ? $clog2(REQS) : 1,
  localparam int unsigned TAG_W = REQ_IDX_W + MREQ_ID_W
) (
  input logic i_clk,
  input logic i_rst_n,

  input  logic [MAX_BANKS-1:0] i_bank_defect,
  output logic                 o_mem_ready,

  // requesters
  input  logic  [REQS-1:0] i_mreq_valid,
  input  mreq_t [REQS-1:0] i_mreq,
  output logic  [REQS-1:0] o_mreq_ready,
  output logic  [REQS-1:0] o_mrsp_valid,
  output mrsp_t [REQS-1:0] o_mrsp,

  // banks
  input  logic  [BANKS-1:0]                    i_bank_init_done,
  output logic  [BANKS-1:0]                    o_bank_valid,
  output logic  [BANKS-1:0]                    o_bank_we,
  output logic  [BANKS-1:0][BANK_ROW_BITS-1:0] o_bank_row,
  output logic  [BANKS-1:0][        TAG_W-1:0] o_bank_tag,
  output beat_t [BANKS-1:0]                    o_bank_wdata,
  input  logic  [BANKS-1:0]                    i_bank_rsp_valid,
  input  logic  [BANKS-1:0]                    i_bank_rsp_ack,
  input  logic  [BANKS-1:0][        TAG_W-1:0] i_bank_rsp_tag,
  input  beat_t [BANKS-1:0]                    i_bank_rsp_rdata
);

  // a bank's credits cover its request register, the RAM cycle and its return queue,
  // which is enough for one access a cycle
  localparam int unsigned RETURN_DEPTH = 4;
  localparam int unsigned CREDIT_W = $clog2(RETURN_DEPTH + 1);
  localparam int unsigned INPUT_DEPTH = 2;
  localparam int unsigned BANK_IDX_W = (BANKS > 1) ? $clog2(BANKS) : 1;
  localparam int unsigned IN_W = BANK_W + BANK_ROW_BITS + 1 + MREQ_ID_W + BEAT_W;
  localparam int unsigned RET_W = 1 + TAG_W + BEAT_W;

  typedef struct packed {
    logic [BANK_W-1:0] bank;
    logic [BANK_ROW_BITS-1:0] row;
    logic we;
    logic [MREQ_ID_W-1:0] id;
    beat_t wdata;
  } in_entry_t;

  typedef struct packed {
    logic ack;
    logic [TAG_W-1:0] tag;
    beat_t rdata;
  } ret_entry_t;

  // memory ready once every bank has swept
  logic mem_ready_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mem_ready_r <= 1'b0;
    end else begin
      mem_ready_r <= &i_bank_init_done;
    end
  end

  assign o_mem_ready = mem_ready_r;

  // bank remap
  row_t [REQS-1:0] req_row;
  logic [REQS-1:0][BANK_W-1:0] req_bank;
  logic [REQS-1:0][BANK_ROW_BITS-1:0] req_bank_row;

  for (genvar r = 0; r < REQS; r++) begin : g_req_row
    assign req_row[r] = i_mreq[r].row;
  end

  alp_mem_remap #(
    .PORTS(REQS),
    .BANKS(BANKS),
    .ROWS (ROWS)
  ) u_remap (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_bank_defect(i_bank_defect),
    .i_row(req_row),
    .o_bank(req_bank),
    .o_bank_row(req_bank_row)
  );

  // requester input queues
  in_entry_t [REQS-1:0] in_push_data;
  in_entry_t [REQS-1:0] in_head;
  logic [REQS-1:0] in_ready;
  logic [REQS-1:0] in_valid;
  logic [REQS-1:0] in_pop;

  for (genvar r = 0; r < REQS; r++) begin : g_input
    // fill level is not needed, the queue's ready covers it
    // verilator lint_off UNUSEDSIGNAL
    logic [$clog2(INPUT_DEPTH+1)-1:0] count;
    // verilator lint_on UNUSEDSIGNAL

    assign in_push_data[r].bank = req_bank[r];
    assign in_push_data[r].row = req_bank_row[r];
    assign in_push_data[r].we = i_mreq[r].we;
    assign in_push_data[r].id = i_mreq[r].id;
    assign in_push_data[r].wdata = i_mreq[r].wdata;

    alp_fifo #(
      .WIDTH(IN_W),
      .DEPTH(INPUT_DEPTH)
    ) u_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_mreq_valid[r] && mem_ready_r),
      .o_ready(in_ready[r]),
      .i_data (in_push_data[r]),
      .o_valid(in_valid[r]),
      .i_ready(in_pop[r]),
      .o_data (in_head[r]),
      .o_count(count)
    );

    assign o_mreq_ready[r] = in_ready[r] && mem_ready_r;
  end

  // per-bank arbitration
  logic [BANKS-1:0][REQS-1:0] bank_gnt;
  logic [BANKS-1:0] ret_pop;
  logic lock_release;

  // Any write of the lock owner releases every lock, not only the one on its bank, because a
  // defect map written between the owner's read and write can move the row to another bank.
  assign lock_release = in_pop[LOCK_REQ] && in_head[LOCK_REQ].we;

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    logic [CREDIT_W-1:0] in_flight_r;
    logic can_issue;
    logic [REQS-1:0] bank_req;
    logic [REQS-1:0] gnt;
    logic [REQ_IDX_W-1:0] gnt_idx;
    logic gnt_valid;
    logic issue;
    logic lock_r;
    logic lock_take;
    // the bank field only steers the grant
    // verilator lint_off UNUSEDSIGNAL
    in_entry_t chosen;
    // verilator lint_on UNUSEDSIGNAL

    assign can_issue = mem_ready_r && (in_flight_r != CREDIT_W'(RETURN_DEPTH));

    for (genvar r = 0; r < REQS; r++) begin : g_cand
      if (r == LOCK_REQ) begin : g_owner
        assign bank_req[r] = in_valid[r] && (in_head[r].bank == BANK_W'(b)) && can_issue;
      end else begin : g_other
        assign bank_req[r] = in_valid[r] && (in_head[r].bank == BANK_W'(b)) && can_issue
          && !(lock_r && in_head[r].we);
      end
    end

    alp_rr_arb #(
      .N(REQS)
    ) u_arb (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_req(bank_req),
      .i_advance(1'b1),
      .o_gnt(gnt),
      .o_gnt_idx(gnt_idx),
      .o_valid(gnt_valid)
    );

    assign issue = gnt_valid;
    assign bank_gnt[b] = gnt;
    // one-hot select, so no index can pass the last requester
    always_comb begin
      chosen = '0;
      for (int r = 0; r < REQS; r++) begin
        if (gnt[r]) begin
          chosen = chosen | in_head[r];
        end
      end
    end

    assign o_bank_valid[b] = issue;
    assign o_bank_we[b] = chosen.we;
    assign o_bank_row[b] = chosen.row;
    assign o_bank_tag[b] = {gnt_idx, chosen.id};
    assign o_bank_wdata[b] = chosen.wdata;

    // read-modify-write lock
    assign lock_take = gnt[LOCK_REQ] && !in_head[LOCK_REQ].we
      && (in_head[LOCK_REQ].id == MREQ_ID_LOCK);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        lock_r <= 1'b0;
      end else if (lock_take) begin
        lock_r <= 1'b1;
      end else if (lock_release) begin
        lock_r <= 1'b0;
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        in_flight_r <= '0;
      end else if (issue && !ret_pop[b]) begin
        in_flight_r <= in_flight_r + 1'b1;
      end else if (!issue && ret_pop[b]) begin
        in_flight_r <= in_flight_r - 1'b1;
      end
    end

    a_credit_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      in_flight_r <= CREDIT_W'(RETURN_DEPTH));
    a_no_write_under_lock :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      lock_r && issue && chosen.we |-> gnt[LOCK_REQ]);
  end

  always_comb begin
    in_pop = '0;
    for (int b = 0; b < BANKS; b++) begin
      in_pop = in_pop | bank_gnt[b];
    end
  end

  // return queues
  ret_entry_t [BANKS-1:0] ret_head;
  logic [BANKS-1:0] ret_valid;
  logic [BANKS-1:0] ret_ready;

  for (genvar b = 0; b < BANKS; b++) begin : g_return
    // the credits bound the fill level
    // verilator lint_off UNUSEDSIGNAL
    logic [CREDIT_W-1:0] count;
    // verilator lint_on UNUSEDSIGNAL
    ret_entry_t push_data;

    assign push_data.ack   = i_bank_rsp_ack[b];
    assign push_data.tag   = i_bank_rsp_tag[b];
    assign push_data.rdata = i_bank_rsp_rdata[b];

    alp_fifo #(
      .WIDTH(RET_W),
      .DEPTH(RETURN_DEPTH)
    ) u_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_bank_rsp_valid[b]),
      .o_ready(ret_ready[b]),
      .i_data (push_data),
      .o_valid(ret_valid[b]),
      .i_ready(ret_pop[b]),
      .o_data (ret_head[b]),
      .o_count(count)
    );

    a_return_room :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_bank_rsp_valid[b] |-> ret_ready[b]);
  end

  // per-requester response arbitration
  logic [REQS-1:0][BANKS-1:0] rsp_gnt;

  for (genvar r = 0; r < REQS; r++) begin : g_response
    logic [BANKS-1:0] cand;
    logic [BANK_IDX_W-1:0] gnt_idx;
    logic gnt_valid;
    logic rsp_valid_r;
    mrsp_t rsp_r;

    for (genvar b = 0; b < BANKS; b++) begin : g_cand
      assign cand[b] = ret_valid[b] && (ret_head[b].tag[TAG_W-1:MREQ_ID_W] == REQ_IDX_W'(r));
    end

    alp_rr_arb #(
      .N(BANKS)
    ) u_arb (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_req(cand),
      .i_advance(1'b1),
      .o_gnt(rsp_gnt[r]),
      .o_gnt_idx(gnt_idx),
      .o_valid(gnt_valid)
    );

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        rsp_valid_r <= 1'b0;
      end else begin
        rsp_valid_r <= gnt_valid;
      end
    end

    always_ff @(posedge i_clk) begin
      if (gnt_valid) begin
        rsp_r.ack <= ret_head[gnt_idx].ack;
        rsp_r.id <= ret_head[gnt_idx].tag[MREQ_ID_W-1:0];
        rsp_r.rdata <= ret_head[gnt_idx].rdata;
      end
    end

    assign o_mrsp_valid[r] = rsp_valid_r;
    assign o_mrsp[r] = rsp_r;
  end

  always_comb begin
    ret_pop = '0;
    for (int r = 0; r < REQS; r++) begin
      ret_pop = ret_pop | rsp_gnt[r];
    end
  end

  for (genvar r = 0; r < REQS; r++) begin : g_check
    logic [BANKS-1:0] granted_by;

    for (genvar b = 0; b < BANKS; b++) begin : g_bit
      assign granted_by[b] = bank_gnt[b][r];
    end

    a_one_bank_per_request :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(granted_by));
  end

  a_pop_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (in_pop & ~in_valid) == '0);
  a_ret_pop_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (ret_pop & ~ret_valid) == '0);
  a_no_issue_before_sweep :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !mem_ready_r |-> (o_bank_valid == '0));

endmodule
