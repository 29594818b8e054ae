module alp_trace_merge
  import alp_pkg::*;
#(
  parameter int unsigned INPUTS = 4
) (
  input logic i_clk,
  input logic i_rst_n,

  input  logic     [INPUTS-1:0] i_valid,
  output logic     [INPUTS-1:0] o_ready,
  input  trc_rec_t [INPUTS-1:0] i_rec,

  output logic     o_valid,
  input  logic     i_ready,
  output trc_rec_t o_rec
);

  localparam int unsigned IDX_W = (INPUTS > 1) ? $clog2(INPUTS) : 1;

  logic valid_r;
  trc_rec_t rec_r;
  logic load;
  logic [INPUTS-1:0] gnt;
  logic [IDX_W-1:0] gnt_idx;
  logic any;

  assign load = !valid_r || i_ready;

  alp_rr_arb #(
    .N(INPUTS)
  ) u_arb (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_req(i_valid),
    .i_advance(load),
    .o_gnt(gnt),
    .o_gnt_idx(gnt_idx),
    .o_valid(any)
  );

  assign o_ready = load ? gnt : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= 1'b0;
    end else if (load) begin
      valid_r <= any;
    end
  end

  always_ff @(posedge i_clk) begin
    if (load && any) begin
      rec_r <= i_rec[gnt_idx];
    end
  end

  assign o_valid = valid_r;
  assign o_rec = rec_r;

  a_one_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_ready));
  a_taken_offered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_ready & ~i_valid) == '0);
  a_output_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_valid && !i_ready |=> o_valid && $stable(
      o_rec
  ));
  a_input_taken_when_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_valid != '0) && load |-> (o_ready != '0));

endmodule
