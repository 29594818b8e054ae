module alp_thread_fetch
  import alp_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,

  input logic                 i_enable,
  input logic                 i_redirect,
  input logic                 i_backward,
  input logic      [XLEN-1:0] i_redirect_pc,
  input logic                 i_flush,
  input logic                 i_transfer,
  input logic                 i_take,
  input mem_size_t            i_mem_size,

  input logic             i_priv_m,
  input logic [7:0][ 7:0] i_pmp_cfg,
  input logic [7:0][29:0] i_pmp_addr,

  output logic            o_valid,
  output logic [XLEN-1:0] o_pc,
  output logic [    31:0] o_insn,
  output logic            o_fault,

  output logic               o_fetch_valid,
  output row_t               o_fetch_addr,
  input  logic               i_fetch_ready,
  input  logic               i_fetch_rsp_valid,
  input  logic [FETCH_W-1:0] i_fetch_rsp_data,
  input  logic               i_fetch_rsp_err
);

  localparam int unsigned ENTRIES = 2;

  logic [XLEN-1:0] pc_r;
  logic [ENTRIES-1:0] valid_r;
  logic [ENTRIES-1:0] pending_r;
  logic [ENTRIES-1:0] drop_r;
  logic [ENTRIES-1:0] err_r;
  row_t [ENTRIES-1:0] row_r;
  logic [ENTRIES-1:0][FETCH_W-1:0] data_r;

  // entries of the requests in flight, oldest first
  logic [1:0] queue_count_r;
  logic [ENTRIES-1:0] queue_r;

  row_t cur_row;
  logic cur_local;
  logic [ENTRIES-1:0] hit;
  logic [ENTRIES-1:0] present;
  logic cur_present;
  logic hit_any;
  logic hit_entry;
  row_t want_row;
  row_t next_row;
  logic [31:0] cur_addr;
  logic [31:0] next_addr;
  logic next_local;
  logic cur_pmp_fault;
  logic next_pmp_fault;
  logic want_fetchable;
  logic [ENTRIES-1:0] free;
  logic [ENTRIES-1:0] loop_block;
  logic [ENTRIES-1:0] loop_end_r;
  logic fill_loop_end;
  logic free_entry;
  logic loop_valid_r;
  row_t loop_row_r;
  row_t last_row_r;
  logic request;
  logic handshake;
  logic response_entry;
  logic [FETCH_W-1:0] block;

  // current block
  assign cur_row = pc_r[OFFSET_W-1:5];
  assign cur_local = (pc_r[XLEN-1:32] == '0) && ((pc_r[31:0] & LOCAL_MASK) == LOCAL_BASE)
                  && ({1'b0, pc_r[OFFSET_W-1:0]} < i_mem_size);

  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      hit[e] = valid_r[e] && (row_r[e] == cur_row);
      present[e] = (valid_r[e] || (pending_r[e] && !drop_r[e])) && (row_r[e] == cur_row);
    end
  end

  assign hit_any = cur_local && (hit != '0);
  assign hit_entry = hit[1];
  assign cur_present = cur_local && (present != '0);

  // next block to request: the current one, else the one after it. Both are checked in
  // parallel, so that the PMP compares do not wait for the buffer lookup.
  assign next_row = row_t'(cur_row + 1'b1);
  assign next_addr = {pc_r[31:OFFSET_W], next_row, 5'd0};
  assign cur_addr = {pc_r[31:5], 5'd0};
  assign next_local = (pc_r[XLEN-1:32] == '0) && ((pc_r[31:0] & LOCAL_MASK) == LOCAL_BASE)
                   && ({1'b0, cur_row, 5'd0} + MEM_SIZE_W'(32) < i_mem_size);

  alp_pmp u_pmp_cur (
    .i_cfg        (i_pmp_cfg),
    .i_addr       (i_pmp_addr),
    .i_priv_m     (i_priv_m),
    .i_access_addr(cur_addr),
    .i_read       (1'b0),
    .i_write      (1'b0),
    .i_exec       (1'b1),
    .o_fault      (cur_pmp_fault)
  );

  alp_pmp u_pmp_next (
    .i_cfg        (i_pmp_cfg),
    .i_addr       (i_pmp_addr),
    .i_priv_m     (i_priv_m),
    .i_access_addr(next_addr),
    .i_read       (1'b0),
    .i_write      (1'b0),
    .i_exec       (1'b1),
    .o_fault      (next_pmp_fault)
  );

  assign want_row = cur_present ? next_row : cur_row;
  assign want_fetchable = cur_present ? (next_local && !next_pmp_fault)
                                      : (cur_local && !cur_pmp_fault);

  // A block that ends a short loop, with a branch or JAL back to no more than 64 bytes
  // before it and out of the block, keeps the block before it against sequential
  // prefetch. This spares the first turn of a loop the refetch of its first block.
  function automatic logic leaves_backward(input logic [31:0] insn, input int unsigned slot);
    logic branch;
    logic jump;
    logic [5:0] low;
    branch = (insn[6:0] == 7'b1100011) && insn[31] && insn[7] && (insn[30:26] == '1);
    jump = (insn[6:0] == 7'b1101111) && insn[31] && (insn[19:12] == '1) && insn[20]
        && (insn[30:26] == '1);
    low = branch ? {insn[25], insn[11:8], 1'b0} : {insn[25:21], 1'b0};
    return (branch || jump) && ({1'b0, low} < 7'(64 - 4 * slot));
  endfunction

  always_comb begin
    fill_loop_end = 1'b0;
    for (int i = 0; i < FETCH_W / 32; i++) begin
      fill_loop_end = fill_loop_end || leaves_backward(i_fetch_rsp_data[i*32+:32], i);
    end
  end

  // A backward branch marks its target block as the head of a loop, and sequential
  // prefetch does not evict it until the pc leaves the two blocks from there. Without this
  // a loop across a block boundary refetches both blocks on every iteration. The pc runs
  // past the end of the loop while the closing branch is in ID or EX, so a miss there keeps
  // both blocks of the loop until the transfer has resolved.
  always_comb begin
    logic [ENTRIES-1:0] wanted;
    logic [ENTRIES-1:0] allowed;
    logic [ENTRIES-1:0] previous;
    for (int e = 0; e < ENTRIES; e++) begin
      wanted[e] = (valid_r[e] || pending_r[e]) && (row_r[e] == want_row);
      free[e] = !pending_r[e] && !hit[e];
      loop_block[e] = loop_valid_r && valid_r[e]
                   && ((row_r[e] == loop_row_r) || (row_r[e] == row_t'(loop_row_r + 1'b1)));
      allowed[e] = free[e]
                && !(cur_present && loop_valid_r && valid_r[e] && (row_r[e] == loop_row_r))
                && !(!cur_present && i_transfer && loop_block[e])
                && !(hit_any && loop_end_r[hit_entry] && valid_r[e]
                     && (row_r[e] == row_t'(cur_row - 1'b1)));
      previous[e] = valid_r[e] && (row_r[e] == last_row_r);
    end
    free_entry = allowed[1] && (!allowed[0] || (previous[0] && !previous[1]));
    // a request in the cycle of a redirect is a harmless prefetch; leaving the redirect
    // out keeps the branch decision off the request port
    request = i_enable && !i_flush && (allowed != '0) && want_fetchable && (wanted == '0);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      loop_valid_r <= 1'b0;
      loop_row_r   <= '0;
      last_row_r   <= '0;
    end else begin
      if (o_valid && i_take) begin
        last_row_r <= cur_row;
      end
      if (i_redirect) begin
        loop_valid_r <= i_backward;
        loop_row_r   <= i_redirect_pc[OFFSET_W-1:5];
      end else if (o_valid && i_take && (cur_row != loop_row_r)
                   && (cur_row != row_t'(loop_row_r + 1'b1))) begin
        loop_valid_r <= 1'b0;
      end
    end
  end

  // The fetch port carries a fresh request every cycle. The I-cache takes a request only in
  // a cycle in which it returns ready, and a request not taken may be withdrawn or replaced
  // by one for another block, so a redirect never waits for a stale block.
  assign o_fetch_valid = request;
  assign o_fetch_addr = want_row;
  assign handshake = request && i_fetch_ready;
  assign response_entry = queue_r[0];

  // instruction at the current pc
  assign block = data_r[hit_entry];
  assign o_pc = pc_r;
  assign o_insn = block[pc_r[4:2]*32+:32];

  // a block outside local memory or denied by PMP is never requested and faults
  assign o_fault = hit_any ? err_r[hit_entry] : !cur_present && !want_fetchable;
  assign o_valid = i_enable && !i_redirect && (hit_any || o_fault);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pc_r <= '0;
    end else if (i_redirect) begin
      pc_r <= i_redirect_pc;
    end else if (o_valid && i_take) begin
      pc_r <= pc_r + 64'd4;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
      pending_r <= '0;
      drop_r <= '0;
      err_r <= '0;
      loop_end_r <= '0;
      row_r <= '0;
      queue_count_r <= '0;
      queue_r <= '0;
    end else begin
      if (i_fetch_rsp_valid) begin
        pending_r[response_entry] <= 1'b0;
        drop_r[response_entry] <= 1'b0;
        if (!drop_r[response_entry] && !i_flush) begin
          valid_r[response_entry] <= 1'b1;
          err_r[response_entry] <= i_fetch_rsp_err;
          loop_end_r[response_entry] <= fill_loop_end;
        end
      end

      if (handshake) begin
        valid_r[free_entry] <= 1'b0;
        pending_r[free_entry] <= 1'b1;
        drop_r[free_entry] <= 1'b0;
        row_r[free_entry] <= want_row;
      end

      if (i_flush) begin
        valid_r <= '0;
        drop_r  <= pending_r & ~(i_fetch_rsp_valid ? (ENTRIES'(1) << response_entry) : '0);
      end

      unique case ({
        handshake, i_fetch_rsp_valid
      })
        2'b10: begin
          queue_r[queue_count_r[0]] <= free_entry;
          queue_count_r <= queue_count_r + 1'b1;
        end
        2'b01: begin
          queue_r[0] <= queue_r[1];
          queue_count_r <= queue_count_r - 1'b1;
        end
        // a request needs an entry without one in flight, so one other is in flight here
        2'b11:   queue_r[0] <= free_entry;
        default: ;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_fetch_rsp_valid) begin
      data_r[response_entry] <= i_fetch_rsp_data;
    end
  end

  // a miss on the path past a loop leaves the loop alone
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   handshake && !cur_present && i_transfer |-> !loop_block[free_entry]);

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   handshake && hit_any && loop_end_r[hit_entry] |-> !(valid_r[free_entry]
                   && (row_r[free_entry] == row_t'(cur_row - 1'b1))));

  // a response always finds its request
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_fetch_rsp_valid |-> (queue_count_r != 2'd0));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) queue_count_r <= 2'd2);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   handshake && i_fetch_rsp_valid |-> (queue_count_r == 2'd1));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) handshake |-> !pending_r[free_entry]);
  // only a handshake leaves state behind, so a withdrawn request costs nothing
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $rose(
      pending_r[0]
  ) |-> $past(
      handshake && (free_entry == 1'b0)
  ));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $rose(
      pending_r[1]
  ) |-> $past(
      handshake && (free_entry == 1'b1)
  ));

endmodule
