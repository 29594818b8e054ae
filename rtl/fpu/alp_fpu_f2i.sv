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

  // limit check and negation
  logic [63:0] limit;
  logic [63:0] saturated;
  logic [63:0] rounded;
  logic [63:0] negated;
  logic [63:0] value;
  logic above_limit;
  logic out_of_range;
  logic [63:0] data_r;
  logic [FLAGS_W-1:0] flags_r;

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

  // NaN saturates like a positive overflow
  always_comb begin
    case (range_r.ifmt)
      IFMT_W: begin
        limit = range_r.sign ? 64'h0000_0000_8000_0000 : 64'h0000_0000_7FFF_FFFF;
        saturated = (range_r.sign && !range_r.nan) ? 64'hFFFF_FFFF_8000_0000
                                                   : 64'h0000_0000_7FFF_FFFF;
      end
      IFMT_WU: begin
        limit = range_r.sign ? 64'd0 : 64'h0000_0000_FFFF_FFFF;
        saturated = (range_r.sign && !range_r.nan) ? 64'd0 : 64'hFFFF_FFFF_FFFF_FFFF;
      end
      IFMT_L: begin
        limit = range_r.sign ? 64'h8000_0000_0000_0000 : 64'h7FFF_FFFF_FFFF_FFFF;
        saturated = (range_r.sign && !range_r.nan) ? 64'h8000_0000_0000_0000
                                                   : 64'h7FFF_FFFF_FFFF_FFFF;
      end
      default: begin
        limit = range_r.sign ? 64'd0 : 64'hFFFF_FFFF_FFFF_FFFF;
        saturated = (range_r.sign && !range_r.nan) ? 64'd0 : 64'hFFFF_FFFF_FFFF_FFFF;
      end
    endcase
  end

  // The increment, its negation (~truncated + !round_up) and the limit check of the
  // truncated value run side by side, so that no carry chain follows another. The
  // increment never carries out, because a 53-bit significand with fraction bits left is
  // below 2**53.
  always_comb begin
    rounded = truncated_r + 64'(round_up_r);
    negated = ~truncated_r + 64'(!round_up_r);
    above_limit = (truncated_r > limit) || (round_up_r && (truncated_r == limit));
    out_of_range = range_r.nan || range_r.big || above_limit;
    value = range_r.sign ? negated : rounded;
    if ((range_r.ifmt == IFMT_W) || (range_r.ifmt == IFMT_WU)) begin
      value = {{32{value[31]}}, value[31:0]};
    end
  end

  always_ff @(posedge i_clk) begin
    flags_r <= '0;
    if (out_of_range) begin
      data_r <= saturated;
      flags_r[FLAG_NV] <= 1'b1;
    end else begin
      data_r <= value;
      flags_r[FLAG_NX] <= range_r.inexact;
    end
  end

  assign o_data  = data_r;
  assign o_flags = flags_r;

endmodule
