module alp_icache_miss
  import alp_pkg::*, alp_cfg_pkg::*;
#(
  parameter int unsigned PORTS = 8,
  parameter int unsigned ENTRIES = 4,
  localparam int unsigned PORT_W = (PORTS > 1) ? $clog2(PORTS) : 1,
  localparam int unsigned ENTRY_W = (ENTRIES > 1) ? $clog2(ENTRIES) : 1,
  localparam int unsigned WAYS = 8,
  localparam int unsigned WAY_IDX_W = 3,
  localparam int unsigned SET_IDX_W = 6,
  localparam int unsigned DATA_ROW_W = SET_IDX_W + 1
) (
  input logic i_clk,
  input logic i_rst_n,

  // lookup of the request in F1; a match is an entry that is not stale
  input  line_t                   i_lookup_line,
  input  logic                    i_lookup_half,
  output logic                    o_lookup_match,
  output logic                    o_lookup_arrived,
  output logic                    o_lookup_written,
  output logic                    o_lookup_filling,
  output logic    [WAY_IDX_W-1:0] o_lookup_way,
  output logic    [     WAYS-1:0] o_lookup_pending,
  output logic                    o_free,

  // allocation by a missing request in F1, or a merge into the matching entry
  input logic                 i_alloc,
  input logic                 i_merge,
  input logic [   PORT_W-1:0] i_alloc_port,
  input logic                 i_alloc_half,
  input logic [WAY_IDX_W-1:0] i_alloc_way,
  input logic                 i_alloc_stale,

  input logic i_inval,

  // fill write into the data ways, and the answer to the missing thread
  output logic                  o_fill_write,
  output logic [ WAY_IDX_W-1:0] o_fill_way,
  output logic [DATA_ROW_W-1:0] o_fill_row,
  output logic [   FETCH_W-1:0] o_fill_data,
  output logic [     PORTS-1:0] o_fill_answer,
  output logic                  o_fill_err,

  // end of a fill
  output logic                 o_release,
  output logic                 o_install,
  output logic [SET_IDX_W-1:0] o_install_set,
  output logic [WAY_IDX_W-1:0] o_install_way,

  output logic  o_mreq_valid,
  output mreq_t o_mreq,
  input  logic  i_mreq_ready,
  input  logic  i_mrsp_valid,
  input  mrsp_t i_mrsp,

  output logic o_err_corrected,
  output logic o_err_uncorrected
);

  // miss entries
  logic [ENTRIES-1:0] active_r;
  line_t [ENTRIES-1:0] line_r;
  logic [ENTRIES-1:0] half_r;
  logic [ENTRIES-1:0][WAY_IDX_W-1:0] way_r;
  logic [ENTRIES-1:0] stale_r;
  logic [ENTRIES-1:0][1:0] issued_r;
  logic [ENTRIES-1:0][1:0] got_r;
  logic [ENTRIES-1:0][1:0] bad_r;

  // threads waiting on each entry, and the half each of them asked for
  logic [ENTRIES-1:0][PORTS-1:0] waiter_r;
  logic [PORTS-1:0] waiter_half_r;
  logic [PORTS-1:0] answered;

  logic [ENTRY_W-1:0] alloc_idx;
  logic [ENTRIES-1:0] free;
  logic [ENTRY_W-1:0] match_idx;

  // memory request selection
  logic [ENTRIES-1:0] want;
  logic [ENTRIES-1:0] want_sel;
  logic [ENTRY_W-1:0] issue_idx;
  logic issue_half;
  logic issue_any;
  logic issue;
  logic lock_r;
  logic [ENTRY_W-1:0] lock_idx_r;

  // fill pipeline: M1 holds the beat, M2 the decoded row
  logic m1_valid_r;
  logic [ENTRY_W-1:0] m1_entry_r;
  logic m1_half_r;
  beat_t m1_beat_r;

  logic [BEAT_WORDS-1:0][63:0] dec_data;
  logic [BEAT_WORDS-1:0] dec_corrected;
  logic [BEAT_WORDS-1:0] dec_uncorrectable;
  logic [BEAT_WORDS-1:0] dec_poison;

  logic m2_valid_r;
  logic [ENTRY_W-1:0] m2_entry_r;
  logic m2_half_r;
  logic [FETCH_W-1:0] m2_data_r;
  logic m2_bad_r;
  logic m2_corrected_r;
  logic m2_uncorrected_r;
  logic m2_last;

  // lookup
  always_comb begin
    o_lookup_match   = 1'b0;
    o_lookup_pending = '0;
    match_idx = '0;
    for (int e = 0; e < ENTRIES; e++) begin
      if (active_r[e] && !stale_r[e] && (line_r[e] == i_lookup_line)) begin
        o_lookup_match = 1'b1;
        match_idx = ENTRY_W'(e);
      end
      if (active_r[e] && (line_r[e][SET_IDX_W-1:0] == i_lookup_line[SET_IDX_W-1:0])) begin
        o_lookup_pending[way_r[e]] = 1'b1;
      end
    end
  end

  // the half is in the way already, or is being written this cycle
  assign o_lookup_arrived = o_lookup_match && got_r[match_idx][i_lookup_half];
  assign o_lookup_written = o_lookup_arrived && !bad_r[match_idx][i_lookup_half];
  assign o_lookup_filling = o_lookup_match && m2_valid_r && (m2_entry_r == match_idx) &&
                            (m2_half_r == i_lookup_half);
  assign o_lookup_way = way_r[match_idx];

  assign free   = ~active_r;
  assign o_free = |free;

  always_comb begin
    alloc_idx = '0;
    for (int e = ENTRIES - 1; e >= 0; e--) begin
      if (free[e]) begin
        alloc_idx = ENTRY_W'(e);
      end
    end
  end

  // the requested half goes out first
  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      want[e] = active_r[e] && (issued_r[e] != 2'b11);
    end
    want_sel = want;
    if (lock_r) begin
      want_sel = '0;
      want_sel[lock_idx_r] = 1'b1;
    end
    issue_idx = '0;
    issue_any = 1'b0;
    for (int e = ENTRIES - 1; e >= 0; e--) begin
      if (want_sel[e]) begin
        issue_idx = ENTRY_W'(e);
        issue_any = 1'b1;
      end
    end
    issue_half = issued_r[issue_idx][half_r[issue_idx]] ? !half_r[issue_idx] : half_r[issue_idx];
  end

  assign o_mreq_valid = issue_any && i_rst_n;
  assign issue = o_mreq_valid && i_mreq_ready;

  always_comb begin
    o_mreq = '0;
    o_mreq.we = 1'b0;
    o_mreq.row = {line_r[issue_idx], issue_half};
    o_mreq.id = MREQ_ID_W'({issue_idx, issue_half});
  end

  // decode
  for (genvar k = 0; k < BEAT_WORDS; k++) begin : g_dec
    alp_secded_dec u_dec (
      .i_cw(m1_beat_r[k*CW_W+:CW_W]),
      .o_data(dec_data[k]),
      .o_corrected(dec_corrected[k]),
      .o_uncorrectable(dec_uncorrectable[k]),
      .o_poison(dec_poison[k])
    );
  end

  assign m2_last = m2_valid_r && got_r[m2_entry_r][!m2_half_r];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r <= '0;
      stale_r <= '0;
      issued_r <= '0;
      got_r <= '0;
      bad_r <= '0;
      waiter_r <= '0;
      lock_r <= 1'b0;
      lock_idx_r <= '0;
      m1_valid_r <= 1'b0;
      m2_valid_r <= 1'b0;
      m2_corrected_r <= 1'b0;
      m2_uncorrected_r <= 1'b0;
    end else begin
      lock_r <= issue_any && !i_mreq_ready;
      lock_idx_r <= issue_idx;

      if (issue) begin
        issued_r[issue_idx][issue_half] <= 1'b1;
      end

      if (i_inval) begin
        stale_r <= '1;
      end

      m1_valid_r <= i_mrsp_valid && !i_mrsp.ack;
      m2_valid_r <= m1_valid_r;
      m2_corrected_r <= m1_valid_r && (|dec_corrected);
      m2_uncorrected_r <= m1_valid_r && (|(dec_uncorrectable & ~dec_poison));

      if (m2_valid_r) begin
        got_r[m2_entry_r][m2_half_r] <= 1'b1;
        bad_r[m2_entry_r][m2_half_r] <= m2_bad_r;
        waiter_r[m2_entry_r] <= waiter_r[m2_entry_r] & ~answered;
      end
      if (m2_last) begin
        active_r[m2_entry_r] <= 1'b0;
      end

      if (i_merge) begin
        waiter_r[match_idx][i_alloc_port] <= 1'b1;
      end

      if (i_alloc) begin
        active_r[alloc_idx] <= 1'b1;
        stale_r[alloc_idx] <= i_alloc_stale || i_inval;
        issued_r[alloc_idx] <= '0;
        got_r[alloc_idx] <= '0;
        bad_r[alloc_idx] <= '0;
        waiter_r[alloc_idx] <= PORTS'(1) << i_alloc_port;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_alloc) begin
      line_r[alloc_idx] <= i_lookup_line;
      half_r[alloc_idx] <= i_alloc_half;
      way_r[alloc_idx]  <= i_alloc_way;
    end
    if (i_alloc || i_merge) begin
      waiter_half_r[i_alloc_port] <= i_alloc_half;
    end
    if (i_mrsp_valid) begin
      m1_entry_r <= i_mrsp.id[ENTRY_W:1];
      m1_half_r  <= i_mrsp.id[0];
      m1_beat_r  <= i_mrsp.rdata;
    end
    if (m1_valid_r) begin
      m2_entry_r <= m1_entry_r;
      m2_half_r  <= m1_half_r;
      m2_data_r  <= dec_data;
      m2_bad_r   <= |dec_uncorrectable;
    end
  end

  // fill outputs
  assign o_fill_write = m2_valid_r;
  assign o_fill_way = way_r[m2_entry_r];
  assign o_fill_row = {line_r[m2_entry_r][SET_IDX_W-1:0], m2_half_r};
  assign o_fill_data = m2_data_r;
  always_comb begin
    for (int p = 0; p < PORTS; p++) begin
      answered[p] = m2_valid_r && waiter_r[m2_entry_r][p] && (waiter_half_r[p] == m2_half_r);
    end
  end

  assign o_fill_answer = answered;
  assign o_fill_err = m2_bad_r;

  // a line with any bad word is dropped, so that the next fetch reads memory again
  assign o_release = m2_last;
  assign o_install = m2_last && !stale_r[m2_entry_r] && !i_inval && !bad_r[m2_entry_r][!m2_half_r] &&
                     !m2_bad_r;
  assign o_install_set = line_r[m2_entry_r][SET_IDX_W-1:0];
  assign o_install_way = way_r[m2_entry_r];

  assign o_err_corrected = m2_corrected_r;
  assign o_err_uncorrected = m2_uncorrected_r;

  a_alloc_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_alloc |-> o_free);
  a_fill_active :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_mrsp_valid |-> !i_mrsp.ack && (i_mrsp.id[MREQ_ID_W-1:ENTRY_W+1] == '0) &&
                     active_r[i_mrsp.id[ENTRY_W:1]] &&
                     issued_r[i_mrsp.id[ENTRY_W:1]][i_mrsp.id[0]]);
  a_fill_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    m2_valid_r |-> !got_r[m2_entry_r][m2_half_r]);
  a_mreq_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_mreq_valid && !i_mreq_ready |=> o_mreq_valid && $stable(
      o_mreq
  ));
  a_no_double_alloc :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_alloc |-> !o_lookup_match);
  a_merge_match :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_merge |-> o_lookup_match && !o_lookup_filling && !o_lookup_arrived && !i_alloc);
  a_release_no_waiter :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    m2_last |-> (waiter_r[m2_entry_r] & ~answered) == '0);
  for (genvar p = 0; p < PORTS; p++) begin : g_checks
    logic [ENTRIES-1:0] waiting_on;

    for (genvar e = 0; e < ENTRIES; e++) begin : g_entry
      assign waiting_on[e] = waiter_r[e][p];
    end

    a_one_entry :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(waiting_on));
  end

endmodule
