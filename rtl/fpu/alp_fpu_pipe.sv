module alp_fpu_pipe
  import alp_pkg::*;
  import alp_fpu_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,

  input logic                 i_valid,
  input logic  [THREAD_W-1:0] i_thread,
  input freq_t                i_req,

  output logic                         o_valid,
  output logic  [        THREAD_W-1:0] o_thread,
  output logic  [THREADS_PER_QUAD-1:0] o_filled,
  output frsp_t                        o_rsp
);

  // sum field: the addend enters at bits 160:108 before alignment, the product at 105:0
  localparam int unsigned FIELD_W = 162;
  localparam int unsigned ADD_W = FIELD_W + 1;
  localparam int unsigned SEGS = 6;
  localparam int unsigned SEG_W = ADD_W / SEGS;
  localparam int unsigned LOW_W = ADD_W - (SEGS - 1) * SEG_W;
  localparam int unsigned LZ_W = 8;
  localparam int unsigned WIDE_W = FIELD_W - 1 + MANT_W;
  localparam int unsigned MAX_ALIGN = FIELD_W - 1;

  typedef logic [LZ_W-1:0] lz_t;

  function automatic lz_t lzc_field(logic [FIELD_W-1:0] value);
    lz_t count;
    count = lz_t'(FIELD_W);
    for (int i = 0; i < FIELD_W; i++) begin
      if (value[i]) begin
        count = lz_t'(FIELD_W - 1 - i);
      end
    end
    return count;
  endfunction

  // fields every stage carries
  typedef struct packed {
    ftag_t tag;
    logic dbl;
    logic [2:0] rm;
    logic bypass;
    logic [63:0] byp_data;
    logic [FLAGS_W-1:0] byp_flags;
  } ctl_t;

  // stage I
  // Add, subtract and the format conversion multiply by the constant 1.0. An absent addend
  // takes the sign of the product, so that an exact zero keeps that sign.
  localparam fp_t FP_ONE = '{
      sign: 1'b0,
      exp: '0,
      mant: {1'b1, 52'd0},
      zero: 1'b0,
      infinite : 1'b0,
      nan: 1'b0,
      snan: 1'b0
  };

  fop_e op;
  logic src_dbl;
  fp_t fa;
  fp_t fb;
  fp_t fc;
  fp_t fx;
  fp_t fy;
  fp_t fz;
  logic z_absent;
  logic neg_prod;
  logic neg_add;
  logic prod_sign;
  logic add_sign;
  logic nan_in;
  logic snan_in;
  logic inv_mul;
  logic prod_inf;
  logic inv_add;
  logic [63:0] int_src;
  logic int_neg;
  logic [63:0] int_mag;
  logic [63:0] cmp_data;
  logic [FLAGS_W-1:0] cmp_flags;
  ctl_t ctl_i;

  assign op = i_req.op;
  assign src_dbl = (op == FOP_F2F) ? !i_req.dbl : i_req.dbl;
  assign fa = unpack(i_req.a, src_dbl);
  assign fb = unpack(i_req.b, i_req.dbl);
  assign fc = unpack(i_req.c, i_req.dbl);

  alp_fpu_cmp u_cmp (
    .i_op   (op),
    .i_dbl  (i_req.dbl),
    .i_a    (i_req.a),
    .i_b    (i_req.b),
    .o_data (cmp_data),
    .o_flags(cmp_flags)
  );

  always_comb begin
    fx = fa;
    fy = fb;
    fz = fc;
    z_absent = 1'b0;
    neg_prod = 1'b0;
    neg_add = 1'b0;
    case (op)
      FOP_ADD, FOP_SUB: begin
        fy = FP_ONE;
        fz = fb;
        neg_add = (op == FOP_SUB);
      end
      FOP_MUL: begin
        z_absent = 1'b1;
      end
      FOP_MSUB: begin
        neg_add = 1'b1;
      end
      FOP_NMSUB: begin
        neg_prod = 1'b1;
      end
      FOP_NMADD: begin
        neg_prod = 1'b1;
        neg_add  = 1'b1;
      end
      FOP_F2F: begin
        fy = FP_ONE;
        z_absent = 1'b1;
      end
      default: begin
      end
    endcase
    if (z_absent) begin
      fz = '0;
      fz.zero = 1'b1;
      fz.exp = exp_t'(EMIN_D);
    end
    prod_sign = fx.sign ^ fy.sign ^ neg_prod;
    add_sign = z_absent ? prod_sign : (fz.sign ^ neg_add);

    nan_in = fx.nan || fy.nan || fz.nan;
    snan_in = fx.snan || fy.snan || fz.snan;
    inv_mul = (fx.infinite && fy.zero) || (fx.zero && fy.infinite);
    prod_inf = (fx.infinite || fy.infinite) && !fx.nan && !fy.nan && !inv_mul;
    inv_add = prod_inf && fz.infinite && (prod_sign != add_sign);

    // integer source of a conversion to FP
    case (i_req.ifmt)
      IFMT_W:  int_src = {{32{i_req.a[31]}}, i_req.a[31:0]};
      IFMT_WU: int_src = {32'd0, i_req.a[31:0]};
      default: int_src = i_req.a;
    endcase
    int_neg = ((i_req.ifmt == IFMT_W) || (i_req.ifmt == IFMT_L)) && int_src[63];
    int_mag = int_neg ? -int_src : int_src;
  end

  // results that skip the arithmetic
  always_comb begin
    ctl_i.tag = '{thread: i_thread, rd: i_req.rd, rd_fp: i_req.rd_fp};
    ctl_i.dbl = i_req.dbl;
    ctl_i.rm = i_req.rm;
    ctl_i.bypass = 1'b0;
    ctl_i.byp_data = '0;
    ctl_i.byp_flags = '0;
    case (op)
      FOP_MIN, FOP_MAX, FOP_EQ, FOP_LT, FOP_LE: begin
        ctl_i.bypass = 1'b1;
        ctl_i.byp_data = cmp_data;
        ctl_i.byp_flags = cmp_flags;
      end
      FOP_F2I, FOP_I2F: begin
      end
      default: begin
        if (nan_in || inv_mul || inv_add) begin
          ctl_i.bypass = 1'b1;
          ctl_i.byp_data = canonical_nan(i_req.dbl);
          ctl_i.byp_flags[FLAG_NV] = snan_in || inv_mul || inv_add;
        end else if (prod_inf) begin
          ctl_i.bypass   = 1'b1;
          ctl_i.byp_data = infinity(prod_sign, i_req.dbl);
        end else if (fz.infinite) begin
          ctl_i.bypass   = 1'b1;
          ctl_i.byp_data = infinity(add_sign, i_req.dbl);
        end
      end
    endcase
  end

  logic valid_1_r;
  ctl_t ctl_1_r;
  logic f2i_1_r;
  logic i2f_1_r;
  fp_t x_1_r;
  // the class bits of y and z were used up in stage I
  // verilator lint_off UNUSEDSIGNAL
  fp_t y_1_r;
  fp_t z_1_r;
  // verilator lint_on UNUSEDSIGNAL
  logic prod_sign_1_r;
  logic add_sign_1_r;
  logic int_neg_1_r;
  logic [63:0] int_mag_1_r;
  ifmt_e ifmt_1_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_1_r <= 1'b0;
    end else begin
      valid_1_r <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    ctl_1_r <= ctl_i;
    f2i_1_r <= (op == FOP_F2I);
    i2f_1_r <= (op == FOP_I2F);
    x_1_r <= normalize(fx);
    y_1_r <= normalize(fy);
    z_1_r <= fz;
    prod_sign_1_r <= prod_sign;
    add_sign_1_r <= add_sign;
    int_neg_1_r <= int_neg;
    int_mag_1_r <= int_mag;
    ifmt_1_r <= i_req.ifmt;
  end

  // stage M
  // partial products and addend alignment
  logic prod_zero;
  exp_t exp_sum;
  exp_t align_raw;
  logic [7:0] align;
  exp_t base;
  logic [WIDE_W-1:0] wide;
  logic [FIELD_W-2:0] addend;
  logic addend_sticky;
  logic [MANT_W-1:0] mul_x;
  logic [MANT_W-1:0] mul_y;
  logic [ADD_W-1:0] mul_addend;
  logic [ADD_W-1:0] mul_sum;
  logic [ADD_W-1:0] mul_carry;
  logic [63:0] f2i_data;
  logic [FLAGS_W-1:0] f2i_flags;

  always_comb begin
    prod_zero = x_1_r.zero || y_1_r.zero || i2f_1_r;
    exp_sum   = x_1_r.exp + y_1_r.exp;
    align_raw = exp_sum - z_1_r.exp + exp_t'(56);
    if (z_1_r.zero) begin
      align = 8'(MAX_ALIGN);
    end else if (prod_zero || (align_raw < 0)) begin
      align = '0;
    end else if (align_raw > exp_t'(MAX_ALIGN)) begin
      align = 8'(MAX_ALIGN);
    end else begin
      align = 8'(align_raw);
    end

    if (i2f_1_r) begin
      base = '0;
    end else if (z_1_r.zero || (!prod_zero && (align_raw >= 0))) begin
      base = exp_sum - exp_t'(104);
    end else begin
      base = z_1_r.exp - exp_t'(160);
    end

    wide = {z_1_r.mant, {(FIELD_W - 1) {1'b0}}} >> align;
    addend = i2f_1_r ? {{(FIELD_W - 65) {1'b0}}, int_mag_1_r} : wide[WIDE_W-1:MANT_W];
    addend_sticky = !i2f_1_r && (wide[MANT_W-1:0] != '0);
    mul_x = i2f_1_r ? '0 : x_1_r.mant;
    mul_y = y_1_r.mant;
  end

  alp_fpu_mul #(
    .WIDTH(ADD_W)
  ) u_mul (
    .i_clk   (i_clk),
    .i_x     (mul_x),
    .i_y     (mul_y),
    .i_addend(mul_addend),
    .o_sum   (mul_sum),
    .o_carry (mul_carry)
  );

  alp_fpu_f2i u_f2i (
    .i_clk  (i_clk),
    .i_src  (x_1_r),
    .i_ifmt (ifmt_1_r),
    .i_rm   (ctl_1_r.rm),
    .o_data (f2i_data),
    .o_flags(f2i_flags)
  );

  logic valid_2_r;
  ctl_t ctl_2_r;
  logic f2i_2_r;
  logic [FIELD_W-2:0] addend_2_r;
  logic sticky_2_r;
  logic sub_2_r;
  logic prod_sign_2_r;
  logic add_sign_2_r;
  exp_t base_2_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_2_r <= 1'b0;
    end else begin
      valid_2_r <= valid_1_r;
    end
  end

  always_ff @(posedge i_clk) begin
    ctl_2_r <= ctl_1_r;
    f2i_2_r <= f2i_1_r;
    addend_2_r <= addend;
    sticky_2_r <= addend_sticky;
    sub_2_r <= i2f_1_r ? 1'b0 : (prod_sign_1_r != add_sign_1_r);
    prod_sign_2_r <= i2f_1_r ? int_neg_1_r : prod_sign_1_r;
    add_sign_2_r <= i2f_1_r ? int_neg_1_r : add_sign_1_r;
    base_2_r <= base;
  end

  // stage T
  // An effective subtraction adds the inverted addend. Its +1 is dropped when aligned bits
  // fell into the sticky, which leaves the sum one below the truncated difference. The +1
  // is registered as bit 0 of the carry vector, which the tree always leaves at zero, so
  // the low part of stage A adds two operands and has no carry in.
  assign mul_addend = sub_2_r ? ~{2'b00, addend_2_r} : {2'b00, addend_2_r};

  logic valid_3_r;
  ctl_t ctl_3_r;
  logic f2i_3_r;
  logic [ADD_W-1:0] sum_3_r;
  logic [ADD_W-1:0] carry_3_r;
  logic sticky_3_r;
  logic sub_3_r;
  logic prod_sign_3_r;
  logic add_sign_3_r;
  exp_t base_3_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_3_r <= 1'b0;
    end else begin
      valid_3_r <= valid_2_r;
    end
  end

  always_ff @(posedge i_clk) begin
    ctl_3_r <= ctl_2_r;
    f2i_3_r <= f2i_2_r;
    sum_3_r <= mul_sum;
    carry_3_r <= {mul_carry[ADD_W-1:1], sub_2_r && !sticky_2_r};
    sticky_3_r <= sticky_2_r;
    sub_3_r <= sub_2_r;
    prod_sign_3_r <= prod_sign_2_r;
    add_sign_3_r <= add_sign_2_r;
    base_3_r <= base_2_r;
  end

  // stage A
  // The add is split into six segments. The low one is added as it is, every other one
  // with and without a carry in, and the carries into the segments are resolved here, so
  // that stage L only chooses. The low segment is also formed negated, as ~sum + ~carry + 1
  // with bit 0 of the inverted carry forced to one, which undoes the +1 held in that bit.
  // A negative total only comes from a subtraction with that +1 set, so this is the low
  // segment of -total. A segment of -total is its inverted candidate without carry in when
  // the negated segments below carry out, and the inverted candidate with carry in
  // otherwise. The negated segment carries out exactly when the candidate that it inverts
  // does not.
  logic [LOW_W:0] low_total;
  logic [LOW_W:0] low_negated;
  logic [SEGS-1:1][SEG_W:0] seg_plain;
  logic [SEGS-1:1][SEG_W:0] seg_one;
  logic [SEGS-1:1] seg_carry;
  logic [SEGS-1:1] seg_negated_carry;

  assign low_total = {1'b0, sum_3_r[LOW_W-1:0]} + {1'b0, carry_3_r[LOW_W-1:0]};
  assign low_negated = {1'b0, ~sum_3_r[LOW_W-1:0]} + {1'b0, ~carry_3_r[LOW_W-1:1], 1'b1}
                     + (LOW_W + 1)'(1);

  always_comb begin
    for (int k = 1; k < SEGS; k++) begin
      seg_plain[k] = {1'b0, sum_3_r[LOW_W+(k-1)*SEG_W+:SEG_W]}
                   + {1'b0, carry_3_r[LOW_W+(k-1)*SEG_W+:SEG_W]};
      seg_one[k] = {1'b0, sum_3_r[LOW_W+(k-1)*SEG_W+:SEG_W]}
                 + {1'b0, carry_3_r[LOW_W+(k-1)*SEG_W+:SEG_W]} + (SEG_W + 1)'(1);
    end
  end

  // carries into each segment, of the sum and of its negation
  always_comb begin
    logic carry;
    logic negated_carry;
    carry = low_total[LOW_W];
    negated_carry = low_negated[LOW_W];
    for (int k = 1; k < SEGS; k++) begin
      seg_carry[k] = carry;
      seg_negated_carry[k] = negated_carry;
      carry = carry ? seg_one[k][SEG_W] : seg_plain[k][SEG_W];
      negated_carry = negated_carry ? !seg_plain[k][SEG_W] : !seg_one[k][SEG_W];
    end
  end

  logic valid_4_r;
  ctl_t ctl_4_r;
  logic f2i_4_r;
  logic [LOW_W-1:0] low_4_r;
  logic [LOW_W-1:0] low_negated_4_r;
  logic [SEGS-1:1][SEG_W-1:0] plain_4_r;
  logic [SEGS-1:1][SEG_W-1:0] one_4_r;
  logic [SEGS-1:1] carry_4_r;
  logic [SEGS-1:1] negated_carry_4_r;
  logic sticky_4_r;
  logic sub_4_r;
  logic prod_sign_4_r;
  logic add_sign_4_r;
  exp_t base_4_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_4_r <= 1'b0;
    end else begin
      valid_4_r <= valid_3_r;
    end
  end

  always_ff @(posedge i_clk) begin
    ctl_4_r <= ctl_3_r;
    f2i_4_r <= f2i_3_r;
    low_4_r <= low_total[LOW_W-1:0];
    low_negated_4_r <= low_negated[LOW_W-1:0];
    for (int k = 1; k < SEGS; k++) begin
      plain_4_r[k] <= seg_plain[k][SEG_W-1:0];
      one_4_r[k] <= seg_one[k][SEG_W-1:0];
    end
    carry_4_r <= seg_carry;
    negated_carry_4_r <= seg_negated_carry;
    sticky_4_r <= sticky_3_r;
    sub_4_r <= sub_3_r;
    prod_sign_4_r <= prod_sign_3_r;
    add_sign_4_r <= add_sign_3_r;
    base_4_r <= base_3_r;
  end

  // stage L
  // The sum is negative only when the addend was not shifted past the product, so no
  // sticky bits are set and the negated segments give the magnitude exactly.
  logic [ADD_W-1:0] total;
  logic [ADD_W-1:0] negated;
  logic negative;
  logic [FIELD_W-1:0] magnitude;
  lz_t lead_zeros;
  ctl_t ctl_l;

  always_comb begin
    total[LOW_W-1:0] = low_4_r;
    negated[LOW_W-1:0] = low_negated_4_r;
    for (int k = 1; k < SEGS; k++) begin
      total[LOW_W+(k-1)*SEG_W+:SEG_W] = carry_4_r[k] ? one_4_r[k] : plain_4_r[k];
      negated[LOW_W+(k-1)*SEG_W+:SEG_W] = ~(negated_carry_4_r[k] ? plain_4_r[k] : one_4_r[k]);
    end
  end

  // both candidates are counted, so that the sign selects only the finished counts
  assign negative = total[ADD_W-1];
  assign magnitude = negative ? negated[FIELD_W-1:0] : total[FIELD_W-1:0];
  assign lead_zeros = negative ? lzc_field(negated[FIELD_W-1:0]) : lzc_field(total[FIELD_W-1:0]);

  always_comb begin
    ctl_l = ctl_4_r;
    if (f2i_4_r) begin
      ctl_l.bypass = 1'b1;
      ctl_l.byp_data = f2i_data;
      ctl_l.byp_flags = f2i_flags;
    end
  end

  logic valid_5_r;
  ctl_t ctl_5_r;
  logic [FIELD_W-1:0] magnitude_5_r;
  lz_t lead_zeros_5_r;
  logic sticky_5_r;
  logic sign_5_r;
  logic negative_5_r;
  logic zero_sign_5_r;
  exp_t base_5_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_5_r <= 1'b0;
    end else begin
      valid_5_r <= valid_4_r;
    end
  end

  always_ff @(posedge i_clk) begin
    ctl_5_r <= ctl_l;
    magnitude_5_r <= magnitude;
    lead_zeros_5_r <= lead_zeros;
    sticky_5_r <= sticky_4_r;
    sign_5_r <= negative ? add_sign_4_r : prod_sign_4_r;
    negative_5_r <= negative;
    zero_sign_5_r <= sub_4_r ? (ctl_4_r.rm == RM_RDN) : prod_sign_4_r;
    base_5_r <= base_4_r;
  end

  // stage N
  // The shift stops at the subnormal boundary. A field wholly below it is only sticky.
  exp_t limit;
  exp_t top_exp;
  logic below_range;
  logic clipped;
  logic [7:0] shift;
  logic [FIELD_W-1:0] shifted;
  logic [SIG_W-1:0] sig;
  logic sig_sticky;
  exp_t sig_exp;
  logic exact_zero;

  always_comb begin
    top_exp = base_5_r + exp_t'(FIELD_W - 1);
    if (ctl_5_r.dbl) begin
      limit = top_exp - exp_t'(EMIN_D);
    end else begin
      limit = top_exp - exp_t'(EMIN_S);
    end
    below_range = (limit < 0);
    clipped = (exp_t'({6'd0, lead_zeros_5_r}) > limit);
    shift = clipped ? 8'(limit) : lead_zeros_5_r;
    shifted = magnitude_5_r << shift;
    exact_zero = (magnitude_5_r == '0) && !sticky_5_r;
    if (below_range) begin
      sig = '0;
      sig_sticky = 1'b1;
      sig_exp = exp_t'(1);
    end else begin
      sig = shifted[FIELD_W-1-:SIG_W];
      sig_sticky = sticky_5_r || (shifted[FIELD_W-1-SIG_W:0] != '0);
      if (clipped) begin
        sig_exp = exp_t'(1);
      end else if (ctl_5_r.dbl) begin
        sig_exp = top_exp - exp_t'({6'd0, lead_zeros_5_r}) + exp_t'(BIAS_D);
      end else begin
        sig_exp = top_exp - exp_t'({6'd0, lead_zeros_5_r}) + exp_t'(BIAS_S);
      end
    end
  end

  logic valid_6_r;
  ctl_t ctl_6_r;
  logic [SIG_W-1:0] sig_6_r;
  logic sticky_6_r;
  exp_t exp_6_r;
  logic sign_6_r;
  logic zero_6_r;
  logic zero_sign_6_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_6_r <= 1'b0;
    end else begin
      valid_6_r <= valid_5_r;
    end
  end

  always_ff @(posedge i_clk) begin
    ctl_6_r <= ctl_5_r;
    sig_6_r <= sig;
    sticky_6_r <= sig_sticky;
    exp_6_r <= sig_exp;
    sign_6_r <= sign_5_r;
    zero_6_r <= exact_zero;
    zero_sign_6_r <= zero_sign_5_r;
  end

  // stage R
  logic [63:0] round_data;
  logic [FLAGS_W-1:0] round_flags;

  alp_fpu_round u_round (
    .i_sign  (sign_6_r),
    .i_dbl   (ctl_6_r.dbl),
    .i_rm    (ctl_6_r.rm),
    .i_exp   (exp_6_r),
    .i_sig   (sig_6_r),
    .i_sticky(sticky_6_r),
    .o_data  (round_data),
    .o_flags (round_flags)
  );

  assign o_valid = valid_6_r;

  // a thread owns every stage, so each of the next six result slots is its own
  always_comb begin
    for (int t = 0; t < THREADS_PER_QUAD; t++) begin
      o_filled[t] = valid_1_r && (ctl_1_r.tag.thread == THREAD_W'(t)) &&
          valid_2_r && (ctl_2_r.tag.thread == THREAD_W'(t)) &&
          valid_3_r && (ctl_3_r.tag.thread == THREAD_W'(t)) &&
          valid_4_r && (ctl_4_r.tag.thread == THREAD_W'(t)) &&
          valid_5_r && (ctl_5_r.tag.thread == THREAD_W'(t)) &&
          valid_6_r && (ctl_6_r.tag.thread == THREAD_W'(t));
    end
  end
  assign o_thread = ctl_6_r.tag.thread;
  assign o_rsp.rd = ctl_6_r.tag.rd;
  assign o_rsp.rd_fp = ctl_6_r.tag.rd_fp;

  always_comb begin
    if (ctl_6_r.bypass) begin
      o_rsp.data  = ctl_6_r.byp_data;
      o_rsp.flags = ctl_6_r.byp_flags;
    end else if (zero_6_r) begin
      o_rsp.data  = zero_value(zero_sign_6_r, ctl_6_r.dbl);
      o_rsp.flags = '0;
    end else begin
      o_rsp.data  = round_data;
      o_rsp.flags = round_flags;
    end
  end

  a_tree_carry_low :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid_2_r |-> !mul_carry[0]);
  a_unknown_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {valid_1_r, valid_2_r, valid_3_r, valid_4_r, valid_5_r, valid_6_r}
  ));
  a_known_result :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> !$isunknown(o_rsp));
  a_negative_exact :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    valid_5_r && !ctl_5_r.bypass && negative_5_r |-> !sticky_5_r);
  a_negated_halves :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    valid_4_r && !ctl_4_r.bypass && !f2i_4_r && negative |-> negated == -total);
  a_no_overflow_sum :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    valid_4_r && !ctl_4_r.bypass && !f2i_4_r && !sub_4_r |-> !total[ADD_W-1]);

endmodule
