module alp_rr_arb_formal #(
    parameter int unsigned N = 4,
    localparam int unsigned IDX_W = (N > 1) ? $clog2(N) : 1
) (
    input logic             i_clk,
    input logic             i_rst_n,
    input logic [    N-1:0] i_req,
    input logic             i_advance,
    input logic [IDX_W-1:0] i_watch
);

  logic [    N-1:0] o_gnt;
  logic [IDX_W-1:0] o_gnt_idx;
  logic             o_valid;

  alp_rr_arb #(
      .N(N)
  ) u_arb (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_req    (i_req),
      .i_advance(i_advance),
      .o_gnt    (o_gnt),
      .o_gnt_idx(o_gnt_idx),
      .o_valid  (o_valid)
  );

  // start in reset
  logic reset_seen_r = 1'b0;

  always_ff @(posedge i_clk) begin
    reset_seen_r <= reset_seen_r || !i_rst_n;
  end

  // one arbitrary input is watched for the whole run
  logic [IDX_W-1:0] watch_r;

  always_ff @(posedge i_clk) begin
    watch_r <= i_watch;
  end

  always_comb begin
    if (!reset_seen_r) begin
      assume (!i_rst_n);
    end else begin
      assume (i_watch == watch_r);
    end
    assume (int'(i_watch) < N);
  end

  // grants taken by others while the watched input keeps requesting
  localparam int unsigned WAIT_W = $clog2(N + 1);

  logic [WAIT_W-1:0] waited_r;
  logic              granted;

  assign granted = i_advance && o_gnt[watch_r];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_req[watch_r] || granted) begin
      waited_r <= '0;
    end else if (i_advance && o_valid && waited_r != WAIT_W'(N)) begin
      waited_r <= waited_r + 1'b1;
    end
  end

  logic checking;
  assign checking = reset_seen_r && i_rst_n;

  a_onehot :
  assert property (@(posedge i_clk) !checking || ((o_gnt & (o_gnt - 1'b1)) == '0));
  a_grant_requested :
  assert property (@(posedge i_clk) !checking || ((o_gnt & ~i_req) == '0));
  a_grant_when_request :
  assert property (@(posedge i_clk) !checking || (o_valid == (o_gnt != '0)));
  a_grant_index :
  assert property (@(posedge i_clk) !checking || !o_valid || o_gnt[o_gnt_idx]);
  a_bounded_wait :
  assert property (@(posedge i_clk) !checking || (int'(waited_r) < N));

endmodule
