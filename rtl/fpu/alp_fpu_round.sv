module alp_fpu_round
  import alp_fpu_pkg::*;
(
  input logic             i_sign,
  input logic             i_dbl,
  input logic [      2:0] i_rm,
  input exp_t             i_exp,
  input logic [SIG_W-1:0] i_sig,
  input logic             i_sticky,

  output logic [       63:0] o_data,
  output logic [FLAGS_W-1:0] o_flags
);

  // i_sig holds the significand with its leading bit at SIG_W-1 and i_exp is the biased
  // exponent of that bit. A subnormal arrives with i_exp = 1 and a zero leading bit.
  logic lsb;
  logic guard;
  logic sticky;
  logic round_up;
  logic inexact;
  logic lsb_below;
  logic guard_below;
  logic sticky_below;
  logic ones_below;
  logic up_below;
  logic tiny;
  logic huge;
  logic [62:0] base_d;
  logic [62:0] next_d;
  logic [62:0] sum_d;
  logic [30:0] base_s;
  logic [30:0] next_s;
  logic [30:0] sum_s;
  logic carry_inf;
  logic overflow;
  logic to_inf;
  logic [63:0] rounded;

  function automatic logic rnd(logic [2:0] rm, logic sign, logic l, logic g, logic s);
    logic up;
    case (rm)
      RM_RNE:  up = g && (s || l);
      RM_RTZ:  up = 1'b0;
      RM_RDN:  up = sign && (g || s);
      RM_RUP:  up = !sign && (g || s);
      RM_RMM:  up = g;
      default: up = 1'b0;
    endcase
    return up;
  endfunction

  always_comb begin
    if (i_dbl) begin
      lsb = i_sig[2];
      guard = i_sig[1];
      sticky = i_sig[0] || i_sticky;
      lsb_below = i_sig[1];
      guard_below = i_sig[0];
      sticky_below = i_sticky;
      ones_below = &i_sig[SIG_W-2:1];
      huge = (i_exp >= exp_t'(12'sd2047));
    end else begin
      lsb = i_sig[31];
      guard = i_sig[30];
      sticky = (i_sig[29:0] != '0) || i_sticky;
      lsb_below = i_sig[30];
      guard_below = i_sig[29];
      sticky_below = (i_sig[28:0] != '0) || i_sticky;
      ones_below = &i_sig[SIG_W-2:30];
      huge = (i_exp >= exp_t'(12'sd255));
    end
    round_up = rnd(i_rm, i_sign, lsb, guard, sticky);
    inexact = guard || sticky;

    // tininess is judged after rounding to full precision with an unbounded exponent
    up_below = rnd(i_rm, i_sign, lsb_below, guard_below, sticky_below);
    tiny = !i_sig[SIG_W-1] && !(i_sig[SIG_W-2] && ones_below && up_below);

    // Both sums are formed before the rounding decision, which only selects between them, to
    // keep the sticky reduction out of the carry chain.
    base_d = {11'(i_exp - 1'b1), 52'd0} + {10'd0, i_sig[SIG_W-1:2]};
    next_d = base_d + 63'd1;
    base_s = {8'(i_exp - 1'b1), 23'd0} + {7'd0, i_sig[SIG_W-1:31]};
    next_s = base_s + 31'd1;
    sum_d = round_up ? next_d : base_d;
    sum_s = round_up ? next_s : base_s;
    if (i_dbl) begin
      carry_inf = round_up ? (next_d[62:52] == 11'h7FF) : (base_d[62:52] == 11'h7FF);
    end else begin
      carry_inf = round_up ? (next_s[30:23] == 8'hFF) : (base_s[30:23] == 8'hFF);
    end
    overflow = huge || carry_inf;

    case (i_rm)
      RM_RTZ:  to_inf = 1'b0;
      RM_RDN:  to_inf = i_sign;
      RM_RUP:  to_inf = !i_sign;
      default: to_inf = 1'b1;
    endcase

    if (overflow) begin
      if (i_dbl) begin
        rounded = to_inf ? {i_sign, 11'h7FF, 52'd0} : {i_sign, 63'h7FEF_FFFF_FFFF_FFFF};
      end else begin
        rounded = to_inf ? {32'hFFFF_FFFF, i_sign, 8'hFF, 23'd0} :
            {32'hFFFF_FFFF, i_sign, 31'h7F7F_FFFF};
      end
    end else if (i_dbl) begin
      rounded = {i_sign, sum_d};
    end else begin
      rounded = {32'hFFFF_FFFF, i_sign, sum_s};
    end

    o_data = rounded;
    o_flags = '0;
    o_flags[FLAG_NX] = inexact || overflow;
    o_flags[FLAG_OF] = overflow;
    o_flags[FLAG_UF] = tiny && inexact && !overflow;
  end

endmodule
