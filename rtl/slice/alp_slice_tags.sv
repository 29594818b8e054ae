module alp_slice_tags
  import alp_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,

  // S1 compare
  input  logic [     SET_W-1:0]             i_set,
  input  logic [    CTAG_W-1:0]             i_ctag,
  input  logic                              i_compare,
  output logic [SLICE_WAYS-1:0]             o_hit,
  output logic [SLICE_WAYS-1:0]             o_terr,
  output logic [SLICE_WAYS-1:0]             o_lost,
  output logic [SLICE_WAYS-1:0][CTAG_W-1:0] o_good,

  // current state of the S2 set and of the walker's set
  input  logic [     SET_W-1:0] i_s2_set,
  output logic [SLICE_WAYS-1:0] o_s2_valid,
  output logic [SLICE_WAYS-1:0] o_s2_dirty,
  input  logic [     SET_W-1:0] i_walk_set,
  output logic [SLICE_WAYS-1:0] o_walk_valid,
  output logic [SLICE_WAYS-1:0] o_walk_dirty,

  // updates of the S2 set
  input logic                  i_fill,
  input logic [     WAY_W-1:0] i_fill_way,
  input logic [    CTAG_W-1:0] i_fill_tag,
  input logic [SLICE_WAYS-1:0] i_inval,
  input logic                  i_set_dirty,
  input logic [     WAY_W-1:0] i_set_dirty_way,
  input logic                  i_clear_dirty,
  input logic [     WAY_W-1:0] i_clear_dirty_way
);

  // two copies of {parity, tag}
  logic [SLICE_SETS-1:0][SLICE_WAYS-1:0][CTAG_W:0] tag_a_r;
  logic [SLICE_SETS-1:0][SLICE_WAYS-1:0][CTAG_W:0] tag_b_r;
  logic [SLICE_SETS-1:0][SLICE_WAYS-1:0] valid_r;
  logic [SLICE_SETS-1:0][SLICE_WAYS-1:0] dirty_r;
  logic [SLICE_WAYS-1:0] valid;

  assign valid = valid_r[i_set];

  always_comb begin
    for (int w = 0; w < SLICE_WAYS; w++) begin
      logic [CTAG_W:0] a;
      logic [CTAG_W:0] b;
      logic ok_a;
      logic ok_b;
      a = tag_a_r[i_set][w];
      b = tag_b_r[i_set][w];
      ok_a = !(^a);
      ok_b = !(^b);
      o_terr[w] = valid[w] && !(ok_a && ok_b && (a[CTAG_W-1:0] == b[CTAG_W-1:0]));
      // both copies failed, or both passed and disagree
      o_lost[w] = o_terr[w] && (ok_a == ok_b);
      o_good[w] = ok_a ? a[CTAG_W-1:0] : b[CTAG_W-1:0];
      o_hit[w] = i_compare && valid[w] && !o_terr[w] && (a[CTAG_W-1:0] == i_ctag);
    end
  end

  assign o_s2_valid   = valid_r[i_s2_set];
  assign o_s2_dirty   = dirty_r[i_s2_set];
  assign o_walk_valid = valid_r[i_walk_set];
  assign o_walk_dirty = dirty_r[i_walk_set];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
      dirty_r <= '0;
    end else begin
      if (i_fill) begin
        valid_r[i_s2_set][i_fill_way] <= 1'b1;
        dirty_r[i_s2_set][i_fill_way] <= 1'b0;
      end
      for (int w = 0; w < SLICE_WAYS; w++) begin
        if (i_inval[w]) begin
          valid_r[i_s2_set][w] <= 1'b0;
          dirty_r[i_s2_set][w] <= 1'b0;
        end
      end
      if (i_set_dirty) begin
        dirty_r[i_s2_set][i_set_dirty_way] <= 1'b1;
      end
      if (i_clear_dirty) begin
        dirty_r[i_s2_set][i_clear_dirty_way] <= 1'b0;
      end
    end
  end

  // tag copies are written only together with the valid bit
  always_ff @(posedge i_clk) begin
    if (i_fill) begin
      tag_a_r[i_s2_set][i_fill_way] <= {^i_fill_tag, i_fill_tag};
      tag_b_r[i_s2_set][i_fill_way] <= {^i_fill_tag, i_fill_tag};
    end
  end

  a_fill_not_inval :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_fill |-> !i_inval[i_fill_way]);
  a_dirty_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_set_dirty |-> valid_r[i_s2_set][i_set_dirty_way]);

endmodule
