module alp_switch_rsp_src
  import alp_pkg::*, alp_cfg_pkg::*;
#(
  parameter  int unsigned DESTS    = NUM_QUADS + 1,
  parameter  int unsigned DEPTH    = 2,
  parameter  int unsigned CREDITS  = 2,
  localparam int unsigned DEST_W   = (DESTS > 1) ? $clog2(DESTS) : 1,
  localparam int unsigned CREDIT_W = $clog2(CREDITS + 1)
) (
  input logic i_clk,
  input logic i_rst_n,

  input  logic               i_valid,
  input  crsp_t              i_rsp,
  input  logic  [DEST_W-1:0] i_dest,
  output logic               o_ready,

  // first return stage, one send a cycle to one destination buffer
  output logic  [DESTS-1:0] o_valid,
  output crsp_t             o_rsp,
  input  logic  [DESTS-1:0] i_credit,
  output logic              o_sent
);

  typedef struct packed {
    logic [DEST_W-1:0] dest;
    crsp_t rsp;
  } entry_t;

  entry_t head;
  logic head_valid;
  logic full;
  logic take;
  logic send;

  logic [DESTS-1:0][CREDIT_W-1:0] credit_r;
  logic [DESTS-1:0] credit_avail;
  logic [2**DEST_W-1:0] credit_pad;

  always_comb begin
    for (int d = 0; d < DESTS; d++) begin
      credit_avail[d] = (credit_r[d] != '0) || i_credit[d];
    end
  end

  // padded to a power of two, so that every index value reads a defined bit
  always_comb begin
    credit_pad = '0;
    credit_pad[DESTS-1:0] = credit_avail;
  end

  assign o_ready = !full && i_rst_n;
  assign take = i_valid && o_ready;
  assign send = head_valid && credit_pad[head.dest];

  alp_switch_buf #(
    .WIDTH($bits(entry_t)),
    .DEPTH(DEPTH)
  ) u_queue (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_push(take),
    .i_data({i_dest, i_rsp}),
    .o_valid(head_valid),
    .o_data(head),
    .i_pop(send),
    .o_full(full),
    // the fill level is only needed as full
    /* verilator lint_off PINCONNECTEMPTY */
    .o_count()
    /* verilator lint_on PINCONNECTEMPTY */
  );

  always_comb begin
    o_valid = '0;
    o_valid[head.dest] = send;
  end
  assign o_rsp  = head.rsp;
  assign o_sent = send;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      credit_r <= {DESTS{CREDIT_W'(CREDITS)}};
    end else begin
      for (int d = 0; d < DESTS; d++) begin
        credit_r[d] <= credit_r[d] + CREDIT_W'(i_credit[d]) - CREDIT_W'(o_valid[d]);
      end
    end
  end

  for (genvar d = 0; d < DESTS; d++) begin : g_checks
    a_credit_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(credit_r[d]) + 32'(i_credit[d]) <= CREDITS);
  end

  a_dest_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> (int'(i_dest) < DESTS));
  a_send_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_valid));

endmodule
