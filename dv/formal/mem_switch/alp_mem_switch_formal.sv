module alp_mem_switch_formal
  import alp_pkg::*, alp_cfg_pkg::*;
#(
    parameter  bit          LIVE          = 1'b0,
    parameter  int unsigned DELIVER       = 24,
    parameter  int unsigned REQS          = 3,
    parameter  int unsigned BANKS         = 2,
    parameter  int unsigned ROWS          = 8,
    localparam int unsigned REQ_IDX_W     = $clog2(REQS),
    localparam int unsigned BANK_IDX_W    = (BANKS > 1) ? $clog2(BANKS) : 1,
    localparam int unsigned BANK_ROW_BITS = $clog2(ROWS),
    localparam int unsigned TAG_W         = REQ_IDX_W + MREQ_ID_W
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic [ REQS-1:0] i_mreq_valid,
    input logic [ REQS-1:0] i_mreq_we,
    input row_t [ REQS-1:0] i_mreq_row,
    input logic [BANKS-1:0] i_bank_init_done,

    input logic [ REQ_IDX_W-1:0] i_watch_req,
    input logic [BANK_IDX_W-1:0] i_watch_bank,
    input logic                  i_mark,
    input logic                  i_lock
);

  // the last requester stands for the memory window
  localparam int unsigned LOCK_REQ = REQS - 1;

  localparam int unsigned LINE_BANK_W = $clog2(BANKS);

  // ids of the two marked requests; every other request carries id 0
  localparam logic [MREQ_ID_W-1:0] ID_FIRST = MREQ_ID_W'(1);
  localparam logic [MREQ_ID_W-1:0] ID_SECOND = MREQ_ID_W'(2);

  // reference map with every bank good: lines dealt round robin over the banks
  function automatic logic [BANK_IDX_W-1:0] ref_bank(row_t row);
    return BANK_IDX_W'(row[LINE_BANK_W:1]);
  endfunction

  function automatic logic [BANK_ROW_BITS-1:0] ref_row(row_t row);
    return BANK_ROW_BITS'({row[ROW_W-1:LINE_BANK_W+1], row[0]});
  endfunction

  // read data of the bank model: bank, row and tag of the access
  localparam int unsigned RD_TAG_LSB = 0;
  localparam int unsigned RD_ROW_LSB = TAG_W;
  localparam int unsigned RD_BANK_LSB = TAG_W + BANK_ROW_BITS;

  logic [MREQ_ID_W-1:0] watch_id;
  mreq_t [REQS-1:0] mreq;
  logic [REQS-1:0] o_mreq_ready;
  logic [REQS-1:0] o_mrsp_valid;
  mrsp_t [REQS-1:0] o_mrsp;
  logic o_mem_ready;

  logic [BANKS-1:0] bank_valid;
  logic [BANKS-1:0] bank_we;
  logic [BANKS-1:0][BANK_ROW_BITS-1:0] bank_row;
  logic [BANKS-1:0][TAG_W-1:0] bank_tag;
  beat_t [BANKS-1:0] bank_wdata;

  logic [BANKS-1:0] bank_rsp_valid;
  logic [BANKS-1:0] bank_rsp_ack;
  logic [BANKS-1:0][TAG_W-1:0] bank_rsp_tag;
  beat_t [BANKS-1:0] bank_rsp_rdata;

  always_comb begin
    for (int r = 0; r < REQS; r++) begin
      mreq[r] = '0;
      mreq[r].we = i_mreq_we[r];
      mreq[r].row = i_mreq_row[r];
      mreq[r].id = (REQ_IDX_W'(r) == i_watch_req) ? watch_id : '0;
      if (r == LOCK_REQ && i_lock && !i_mreq_we[r] && mreq[r].id == '0) begin
        mreq[r].id = MREQ_ID_LOCK;
      end
      mreq[r].wdata[MREQ_ID_W-1:0] = mreq[r].id;
    end
  end

  alp_mem_switch #(
      .REQS (REQS),
      .BANKS(BANKS),
      .ROWS    (ROWS),
      .LOCK_REQ(LOCK_REQ)
  ) u_switch (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_bank_defect   (~MAX_BANKS'((1 << BANKS) - 1)),
      .o_mem_ready     (o_mem_ready),
      .i_mreq_valid    (i_mreq_valid),
      .i_mreq          (mreq),
      .o_mreq_ready    (o_mreq_ready),
      .o_mrsp_valid    (o_mrsp_valid),
      .o_mrsp          (o_mrsp),
      .i_bank_init_done(i_bank_init_done),
      .o_bank_valid    (bank_valid),
      .o_bank_we       (bank_we),
      .o_bank_row      (bank_row),
      .o_bank_tag      (bank_tag),
      .o_bank_wdata    (bank_wdata),
      .i_bank_rsp_valid(bank_rsp_valid),
      .i_bank_rsp_ack  (bank_rsp_ack),
      .i_bank_rsp_tag  (bank_rsp_tag),
      .i_bank_rsp_rdata(bank_rsp_rdata)
  );

  // bank model: request register, RAM cycle, response two cycles after the grant
  logic [BANKS-1:0] stage_valid_r;
  logic [BANKS-1:0] stage_we_r;
  logic [BANKS-1:0][BANK_ROW_BITS-1:0] stage_row_r;
  logic [BANKS-1:0][TAG_W-1:0] stage_tag_r;
  logic [BANKS-1:0][BANK_ROW_BITS-1:0] rsp_row_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage_valid_r  <= '0;
      bank_rsp_valid <= '0;
    end else begin
      stage_valid_r  <= bank_valid;
      bank_rsp_valid <= stage_valid_r;
    end
    for (int b = 0; b < BANKS; b++) begin
      if (bank_valid[b]) begin
        stage_we_r[b]  <= bank_we[b];
        stage_row_r[b] <= bank_row[b];
        stage_tag_r[b] <= bank_tag[b];
      end
      if (stage_valid_r[b]) begin
        bank_rsp_ack[b] <= stage_we_r[b];
        bank_rsp_tag[b] <= stage_tag_r[b];
        rsp_row_r[b] <= stage_row_r[b];
      end
    end
  end

  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      bank_rsp_rdata[b] = '0;
      bank_rsp_rdata[b][RD_TAG_LSB+:TAG_W] = bank_rsp_tag[b];
      bank_rsp_rdata[b][RD_ROW_LSB+:BANK_ROW_BITS] = rsp_row_r[b];
      bank_rsp_rdata[b][RD_BANK_LSB+:BANK_IDX_W] = BANK_IDX_W'(b);
    end
  end

  // start in reset
  logic reset_seen_r = 1'b0;
  logic checking;
  logic [REQ_IDX_W-1:0] watch_req_r;
  logic [BANK_IDX_W-1:0] watch_bank_r;
  logic [BANKS-1:0] init_done_r;

  always_ff @(posedge i_clk) begin
    reset_seen_r <= reset_seen_r || !i_rst_n;
    watch_req_r  <= i_watch_req;
    watch_bank_r <= i_watch_bank;
    init_done_r  <= i_rst_n ? (init_done_r | i_bank_init_done) : '0;
  end

  assign checking = reset_seen_r && i_rst_n;

  // The rules that read harness state are sampled at the clock edge, so that the
  // simulation driver can change the inputs away from it. They start after the first
  // reset edge, before which the harness state is unknown in simulation. The sweep ends once per reset.
  logic inputs_ok;

  always_comb begin
    if (!reset_seen_r) begin
      assume (!i_rst_n);
    end
    inputs_ok = (int'(i_watch_req) < REQS) && ((init_done_r & ~i_bank_init_done) == '0);
    if (reset_seen_r) begin
      inputs_ok = inputs_ok && (i_watch_req == watch_req_r) && (i_watch_bank == watch_bank_r);
    end
    for (int r = 0; r < REQS; r++) begin
      inputs_ok = inputs_ok && (int'(i_mreq_row[r]) < BANKS * ROWS);
    end
  end

  m_inputs :
  assume property (@(posedge i_clk) !reset_seen_r || inputs_ok);

  // The live task takes no locks. A lock waits for its owner's write, which this harness
  // does not promise, so other writes to the bank could wait without bound.
  m_no_lock_live :
  assume property (@(posedge i_clk) !LIVE || !i_lock);

  // Two requests of the watched requester to the watched bank are marked, the second one
  // after the first. Any pair can be chosen, so order and uniqueness hold for all.
  typedef struct packed {
    logic taken;
    logic issued;
    logic answered;
    logic we;
    logic [BANK_ROW_BITS-1:0] row;
  } mark_t;

  mark_t first_r;
  mark_t second_r;
  logic  watch_take;
  logic  to_bank;
  logic  mark_first;
  logic  mark_second;

  assign watch_take = i_mreq_valid[i_watch_req] && o_mreq_ready[i_watch_req];
  assign to_bank = (ref_bank(i_mreq_row[i_watch_req]) == i_watch_bank);
  assign mark_first = i_mark && to_bank && !first_r.taken;
  assign mark_second = i_mark && to_bank && first_r.taken && !second_r.taken;
  assign watch_id = mark_first ? ID_FIRST : (mark_second ? ID_SECOND : '0);

  logic [REQ_IDX_W-1:0] issue_req;
  logic [MREQ_ID_W-1:0] issue_id;
  logic issue;
  logic issue_first;
  logic issue_second;
  logic answer_first;
  logic answer_second;
  logic [BANK_ROW_BITS-1:0] answer_row;
  logic [TAG_W-1:0] answer_tag;
  mrsp_t answer;

  assign {issue_req, issue_id} = bank_tag[watch_bank_r];
  assign issue = bank_valid[watch_bank_r] && (issue_req == watch_req_r);
  assign issue_first = issue && (issue_id == ID_FIRST);
  assign issue_second = issue && (issue_id == ID_SECOND);
  assign answer = o_mrsp[watch_req_r];
  assign answer_first = o_mrsp_valid[watch_req_r] && (answer.id == ID_FIRST);
  assign answer_second = o_mrsp_valid[watch_req_r] && (answer.id == ID_SECOND);
  assign answer_row = answer.rdata[RD_ROW_LSB+:BANK_ROW_BITS];
  assign answer_tag = answer.rdata[RD_TAG_LSB+:TAG_W];

  logic [$clog2(DELIVER + 1)-1:0] age_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      first_r <= '0;
      second_r <= '0;
      age_r <= '0;
    end else begin
      if (watch_take && mark_first) begin
        first_r <= '{
            taken: 1'b1,
            issued: 1'b0,
            answered: 1'b0,
            we: i_mreq_we[i_watch_req],
            row: ref_row(i_mreq_row[i_watch_req])
        };
      end else begin
        first_r.issued   <= first_r.issued || issue_first;
        first_r.answered <= first_r.answered || answer_first;
      end
      if (watch_take && mark_second) begin
        second_r <= '{
            taken: 1'b1,
            issued: 1'b0,
            answered: 1'b0,
            we: i_mreq_we[i_watch_req],
            row: ref_row(i_mreq_row[i_watch_req])
        };
      end else begin
        second_r.issued   <= second_r.issued || issue_second;
        second_r.answered <= second_r.answered || answer_second;
      end
      if (first_r.taken && !first_r.answered && int'(age_r) != DELIVER) begin
        age_r <= age_r + 1'b1;
      end
    end
  end

  // read-modify-write locks as the banks see them, one open row per bank
  logic [BANKS-1:0] lock_open_r;
  logic [BANKS-1:0][BANK_ROW_BITS-1:0] lock_row_r;
  logic owner_write;
  logic [BANKS-1:0] split_write;

  always_comb begin
    owner_write = 1'b0;
    for (int b = 0; b < BANKS; b++) begin
      split_write[b] = bank_valid[b] && bank_we[b] && lock_open_r[b]
        && (bank_row[b] == lock_row_r[b]) && (bank_tag[b][TAG_W-1:MREQ_ID_W] != REQ_IDX_W'(LOCK_REQ));
      if (bank_valid[b] && bank_we[b] && (bank_tag[b][TAG_W-1:MREQ_ID_W] == REQ_IDX_W'(LOCK_REQ))) begin
        owner_write = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lock_open_r <= '0;
    end else begin
      for (int b = 0; b < BANKS; b++) begin
        if (bank_valid[b] && !bank_we[b] && (bank_tag[b] == {REQ_IDX_W'(LOCK_REQ), MREQ_ID_LOCK})) begin
          lock_open_r[b] <= 1'b1;
          lock_row_r[b]  <= bank_row[b];
        end else if (owner_write) begin
          lock_open_r[b] <= 1'b0;
        end
      end
    end
  end

  // nothing reaches a bank before the sweep ends
  a_no_early_issue :
  assert property (@(posedge i_clk) !checking || LIVE || (&init_done_r) || (bank_valid == '0));

  // bank side: each marked request once, in order, to the mapped row
  a_issue_once :
  assert property (@(posedge i_clk)
    !checking || LIVE || !issue_first || (first_r.taken && !first_r.issued));
  a_issue_order :
  assert property (@(posedge i_clk)
    !checking || LIVE || !issue_second || (second_r.taken && !second_r.issued && first_r.issued));
  a_issue_row :
  assert property (@(posedge i_clk)
    !checking || LIVE || !issue_first ||
    ((bank_row[watch_bank_r] == first_r.row) && (bank_we[watch_bank_r] == first_r.we)));
  a_issue_wdata :
  assert property (@(posedge i_clk)
    !checking || LIVE || !issue || !bank_we[watch_bank_r] ||
    (bank_wdata[watch_bank_r][MREQ_ID_W-1:0] == issue_id));

  // requester side: one response for each access, in order, a write acknowledged as one
  a_answer_once :
  assert property (@(posedge i_clk)
    !checking || LIVE || !answer_first || (first_r.issued && !first_r.answered));
  a_answer_order :
  assert property (@(posedge i_clk)
    !checking || LIVE || !answer_second ||
    (second_r.issued && !second_r.answered && first_r.answered));
  a_answer_data :
  assert property (@(posedge i_clk)
    !checking || LIVE || !answer_first ||
    ((answer_row == first_r.row) && (answer_tag == {watch_req_r, ID_FIRST}) &&
     (answer.rdata[RD_BANK_LSB+:BANK_IDX_W] == watch_bank_r)));
  a_answer_ack :
  assert property (@(posedge i_clk)
    !checking || LIVE || !answer_first || (answer.ack == first_r.we));
  a_answer_owner :
  assert property (@(posedge i_clk)
    !checking || LIVE || !o_mrsp_valid[watch_req_r] ||
    (answer.rdata[RD_TAG_LSB+MREQ_ID_W+:REQ_IDX_W] == watch_req_r));

  // no other write reaches a row between the lock read and the owner's write
  a_no_write_in_rmw :
  assert property (@(posedge i_clk) !checking || LIVE || (split_write == '0));

  // a marked request is answered within the bound once the banks are ready
  a_deliver :
  assert property (@(posedge i_clk)
    !checking || !LIVE || !(&init_done_r) || (int'(age_r) < DELIVER));

endmodule
