module alp_fpu_f2i
  import alp_pkg::*;
  import alp_fpu_pkg::*;
(
  input logic i_clk,

  // zero is covered by the significand, and quiet and signaling NaNs convert alike
  // verilator lint_off UNUSEDSIGNAL
  input fp_t         i_src,
  // verilator lint_on UNUSEDSIGNAL
  input ifmt_e       i_ifmt,
  input logic  [2:0] i_rm,

  output logic [       63:0] o_data,
  output logic [FLAGS_W-1:0] o_flags
);

  // shift stage
  logic [127:0] fixed;
  logic [63:0] whole;
  logic guard;
  logic sticky;

  // round stage
  logic [63:0] whole_r;
  logic guard_r;
  logic sticky_r;
  logic sign_r;
  logic nan_r;
  logic big_r;
  ifmt_e ifmt_r;
  logic [2:0] rm_r;
  logic round_up;

  // increment stage
  typedef struct packed {
    logic  sign;
    logic  nan;
    logic  big;
    ifmt_e ifmt;
    logic  inexact;
  } range_t;

  logic [63:0] truncated_r;
  logic round_up_r;
  range_t range_r;

  // range stage
  logic [63:0] rounded_r;
  logic inexact_r;
  logic sign_q;
  logic nan_q;
  logic big_q;
  ifmt_e ifmt_q;
  logic [63:0] limit;
  logic out_of_range;
  logic [63:0] value;
  logic [63:0] saturated;

  always_comb begin
    fixed = {75'd0, i_src.mant} << 7'(i_src.exp + exp_t'(12));
    if (i_src.exp < -exp_t'(1)) begin
      whole  = '0;
      guard  = 1'b0;
      sticky = (i_src.mant != '0);
    end else begin
      whole  = fixed[127:64];
      guard  = fixed[63];
      sticky = (fixed[62:0] != '0);
    end
  end

  always_ff @(posedge i_clk) begin
    whole_r <= whole;
    guard_r <= guard;
    sticky_r <= sticky;
    sign_r <= i_src.sign;
    nan_r <= i_src.nan;
    big_r <= i_src.infinite || (i_src.exp > exp_t'(63));
    ifmt_r <= i_ifmt;
    rm_r <= i_rm;
  end

  always_comb begin
    case (rm_r)
      RM_RNE:  round_up = guard_r && (sticky_r || whole_r[0]);
      RM_RTZ:  round_up = 1'b0;
      RM_RDN:  round_up = sign_r && (guard_r || sticky_r);
      RM_RUP:  round_up = !sign_r && (guard_r || sticky_r);
      RM_RMM:  round_up = guard_r;
      default: round_up = 1'b0;
    endcase
  end

  always_ff @(posedge i_clk) begin
    truncated_r <= whole_r;
    round_up_r <= round_up;
    range_r <= '{
        sign: sign_r,
        nan: nan_r,
        big: big_r,
        ifmt: ifmt_r,
        inexact: guard_r || sticky_r
    };
  end

  // never carries out, because a 53-bit significand with fraction bits left is below 2**53
  always_ff @(posedge i_clk) begin
    rounded_r <= truncated_r + 64'(round_up_r);
    inexact_r <= range_r.inexact;
    sign_q <= range_r.sign;
    nan_q <= range_r.nan;
    big_q <= range_r.big;
    ifmt_q <= range_r.ifmt;
  end

  // NaN saturates like a positive overflow
  always_comb begin
    case (ifmt_q)
      IFMT_W: begin
        limit = sign_q ? 64'h0000_0000_8000_0000 : 64'h0000_0000_7FFF_FFFF;
        saturated = (sign_q && !nan_q) ? 64'hFFFF_FFFF_8000_0000 : 64'h0000_0000_7FFF_FFFF;
      end
      IFMT_WU: begin
        limit = sign_q ? 64'd0 : 64'h0000_0000_FFFF_FFFF;
        saturated = (sign_q && !nan_q) ? 64'd0 : 64'hFFFF_FFFF_FFFF_FFFF;
      end
      IFMT_L: begin
        limit = sign_q ? 64'h8000_0000_0000_0000 : 64'h7FFF_FFFF_FFFF_FFFF;
        saturated = (sign_q && !nan_q) ? 64'h8000_0000_0000_0000 : 64'h7FFF_FFFF_FFFF_FFFF;
      end
      default: begin
        limit = sign_q ? 64'd0 : 64'hFFFF_FFFF_FFFF_FFFF;
        saturated = (sign_q && !nan_q) ? 64'd0 : 64'hFFFF_FFFF_FFFF_FFFF;
      end
    endcase
    out_of_range = nan_q || big_q || (rounded_r > limit);
    value = sign_q ? -rounded_r : rounded_r;
    if ((ifmt_q == IFMT_W) || (ifmt_q == IFMT_WU)) begin
      value = {{32{value[31]}}, value[31:0]};
    end
    o_flags = '0;
    if (out_of_range) begin
      o_data = saturated;
      o_flags[FLAG_NV] = 1'b1;
    end else begin
      o_data = value;
      o_flags[FLAG_NX] = inexact_r;
    end
  end

endmodule
