module alp_rr_arb #(
  parameter int unsigned N = 4,
  localparam int unsigned IDX_W = (N > 1) ? $clog2(N) : 1
) (
  input  logic             i_clk,
  input  logic             i_rst_n,

  input  logic [N-1:0]     i_req,
  input  logic             i_advance,
  output logic [N-1:0]     o_gnt,
  output logic [IDX_W-1:0] o_gnt_idx,
  output logic             o_valid
);

  // requesters above the last grant win first, then the rest from 0
  logic [N-1:0] mask_r;
  logic [N-1:0] masked_req;
  logic [N-1:0] masked_gnt;
  logic [N-1:0] plain_gnt;

  assign masked_req = i_req & mask_r;

  always_comb begin
    masked_gnt = '0;
    plain_gnt = '0;
    for (int i = N - 1; i >= 0; i--) begin
      if (masked_req[i]) begin
        masked_gnt = '0;
        masked_gnt[i] = 1'b1;
      end
      if (i_req[i]) begin
        plain_gnt = '0;
        plain_gnt[i] = 1'b1;
      end
    end
  end

  assign o_gnt = (masked_req != '0) ? masked_gnt : plain_gnt;
  assign o_valid = (i_req != '0);

  always_comb begin
    o_gnt_idx = '0;
    for (int i = 0; i < N; i++) begin
      if (o_gnt[i]) begin
        o_gnt_idx = IDX_W'(i);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mask_r <= '1;
    end else if (i_advance && o_valid) begin
      for (int i = 0; i < N; i++) begin
        mask_r[i] <= (i > int'(o_gnt_idx));
      end
    end
  end

  a_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_gnt));
  a_grant_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_gnt & ~i_req) == '0);
  a_grant_when_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_req != '0) |-> (o_gnt != '0));

endmodule
