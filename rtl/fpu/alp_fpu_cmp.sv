module alp_fpu_cmp
  import alp_pkg::*;
  import alp_fpu_pkg::*;
(
  input fop_e        i_op,
  input logic        i_dbl,
  input logic [63:0] i_a,
  input logic [63:0] i_b,

  output logic [       63:0] o_data,
  output logic [FLAGS_W-1:0] o_flags
);

  // compares read the raw encodings and take only sign and class from the unpacked form
  // verilator lint_off UNUSEDSIGNAL
  fp_t fa;
  fp_t fb;
  // verilator lint_on UNUSEDSIGNAL
  logic [62:0] mag_a;
  logic [62:0] mag_b;
  logic [63:0] boxed_a;
  logic [63:0] boxed_b;
  logic both_zero;
  logic any_nan;
  logic any_snan;
  logic mag_lt;
  logic mag_eq;
  logic below;
  logic equal;
  logic less;

  assign fa = unpack(i_a, i_dbl);
  assign fb = unpack(i_b, i_dbl);

  always_comb begin
    if (i_dbl) begin
      mag_a   = i_a[62:0];
      mag_b   = i_b[62:0];
      boxed_a = i_a;
      boxed_b = i_b;
    end else begin
      mag_a   = {32'd0, i_a[30:0]};
      mag_b   = {32'd0, i_b[30:0]};
      boxed_a = {32'hFFFF_FFFF, i_a[31:0]};
      boxed_b = {32'hFFFF_FFFF, i_b[31:0]};
    end
    both_zero = fa.zero && fb.zero;
    any_nan = fa.nan || fb.nan;
    any_snan = fa.snan || fb.snan;
    mag_lt = (mag_a < mag_b);
    mag_eq = (mag_a == mag_b);

    // ordering with -0 below +0, as min and max need
    if (fa.sign != fb.sign) begin
      below = fa.sign;
    end else begin
      below = fa.sign ? (!mag_lt && !mag_eq) : mag_lt;
    end
    equal = !any_nan && ((mag_eq && (fa.sign == fb.sign)) || both_zero);
    less = !any_nan && below && !both_zero;

    o_data = '0;
    o_flags = '0;
    case (i_op)
      FOP_EQ: begin
        o_data[0] = equal;
        o_flags[FLAG_NV] = any_snan;
      end
      FOP_LT: begin
        o_data[0] = less;
        o_flags[FLAG_NV] = any_nan;
      end
      FOP_LE: begin
        o_data[0] = less || equal;
        o_flags[FLAG_NV] = any_nan;
      end
      default: begin
        if (fa.nan && fb.nan) begin
          o_data = canonical_nan(i_dbl);
        end else if (fa.nan) begin
          o_data = boxed_b;
        end else if (fb.nan) begin
          o_data = boxed_a;
        end else if ((i_op == FOP_MIN) == below) begin
          o_data = boxed_a;
        end else begin
          o_data = boxed_b;
        end
        o_flags[FLAG_NV] = any_snan;
      end
    endcase
  end

endmodule
