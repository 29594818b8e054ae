package alp_fpu_pkg;

  import alp_pkg::*;

  localparam int unsigned THREAD_W = $clog2(THREADS_PER_QUAD);
  localparam int unsigned FLAGS_W = 5;
  localparam int unsigned EXP_W = 14;
  localparam int unsigned MANT_W = 53;
  localparam int unsigned SIG_W = 55;

  // fflags bit positions
  localparam int unsigned FLAG_NX = 0;
  localparam int unsigned FLAG_UF = 1;
  localparam int unsigned FLAG_OF = 2;
  localparam int unsigned FLAG_DZ = 3;
  localparam int unsigned FLAG_NV = 4;

  localparam logic [2:0] RM_RNE = 3'd0;
  localparam logic [2:0] RM_RTZ = 3'd1;
  localparam logic [2:0] RM_RDN = 3'd2;
  localparam logic [2:0] RM_RUP = 3'd3;
  localparam logic [2:0] RM_RMM = 3'd4;

  localparam logic [63:0] CNAN_D = 64'h7FF8_0000_0000_0000;
  localparam logic [63:0] CNAN_S = 64'hFFFF_FFFF_7FC0_0000;

  localparam int signed BIAS_D = 1023;
  localparam int signed BIAS_S = 127;
  localparam int signed EMIN_D = -1022;
  localparam int signed EMIN_S = -126;

  typedef logic signed [EXP_W-1:0] exp_t;

  // unpacked operand: value = mant * 2**(exp - 52)
  typedef struct packed {
    logic sign;
    exp_t exp;
    logic [MANT_W-1:0] mant;
    logic zero;
    logic infinite;
    logic nan;
    logic snan;
  } fp_t;

  // where a result goes back to
  typedef struct packed {
    logic [THREAD_W-1:0] thread;
    logic [4:0] rd;
    logic rd_fp;
  } ftag_t;

  function automatic logic is_iterative(fop_e op);
    return (op == FOP_DIV) || (op == FOP_SQRT) || (op == FOP_IDIV) || (op == FOP_IDIVU) ||
        (op == FOP_IREM) || (op == FOP_IREMU);
  endfunction

  function automatic logic is_fdiv(fop_e op);
    return (op == FOP_DIV) || (op == FOP_SQRT);
  endfunction

  // an improperly boxed binary32 operand reads as the canonical NaN
  function automatic fp_t unpack(logic [63:0] raw, logic dbl);
    fp_t f;
    logic [10:0] expo;
    logic [51:0] frac;
    logic exp_ones;
    logic exp_zero;
    logic quiet;
    if (dbl) begin
      f.sign = raw[63];
      expo = raw[62:52];
      frac = raw[51:0];
      exp_ones = (expo == 11'h7FF);
      exp_zero = (expo == 11'h000);
      quiet = frac[51];
      f.mant = {!exp_zero, frac};
      f.exp = exp_zero ? exp_t'(EMIN_D) : exp_t'($signed({3'b000, expo})) - exp_t'(BIAS_D);
    end else begin
      if (raw[63:32] == 32'hFFFF_FFFF) begin
        f.sign = raw[31];
        expo   = {3'b000, raw[30:23]};
        frac   = {raw[22:0], 29'd0};
      end else begin
        f.sign = 1'b0;
        expo   = 11'h0FF;
        frac   = {23'h40_0000, 29'd0};
      end
      exp_ones = (expo[7:0] == 8'hFF);
      exp_zero = (expo[7:0] == 8'h00);
      quiet = frac[51];
      f.mant = {!exp_zero, frac};
      f.exp = exp_zero ? exp_t'(EMIN_S) : exp_t'($signed({3'b000, expo})) - exp_t'(BIAS_S);
    end
    f.zero = exp_zero && (frac == '0);
    f.infinite = exp_ones && (frac == '0);
    f.nan = exp_ones && (frac != '0);
    f.snan = f.nan && !quiet;
    return f;
  endfunction

  function automatic logic [5:0] lzc53(logic [MANT_W-1:0] value);
    logic [5:0] count;
    count = 6'd53;
    for (int i = 0; i < MANT_W; i++) begin
      if (value[i]) begin
        count = 6'(MANT_W - 1 - i);
      end
    end
    return count;
  endfunction

  // subnormal inputs are normalized so that mant[52] is set for every nonzero value
  function automatic fp_t normalize(fp_t f);
    fp_t n;
    logic [5:0] shift;
    n = f;
    shift = lzc53(f.mant);
    if (!f.zero && !f.infinite && !f.nan) begin
      n.mant = f.mant << shift;
      n.exp  = f.exp - exp_t'(shift);
    end
    return n;
  endfunction

  function automatic logic [63:0] canonical_nan(logic dbl);
    return dbl ? CNAN_D : CNAN_S;
  endfunction

  function automatic logic [63:0] infinity(logic sign, logic dbl);
    return dbl ? {sign, 11'h7FF, 52'd0} : {32'hFFFF_FFFF, sign, 8'hFF, 23'd0};
  endfunction

  function automatic logic [63:0] zero_value(logic sign, logic dbl);
    return dbl ? {sign, 63'd0} : {32'hFFFF_FFFF, sign, 31'd0};
  endfunction

endpackage
