module alp_fpu_divsqrt
  import alp_pkg::*;
  import alp_fpu_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,

  input  logic         i_valid,
  output logic         o_ready,
  input  logic         i_sqrt,
  input  logic         i_dbl,
  input  logic  [ 2:0] i_rm,
  input  logic  [63:0] i_a,
  input  logic  [63:0] i_b,
  input  ftag_t        i_tag,

  output logic                o_valid,
  output logic  [       63:0] o_data,
  output logic  [FLAGS_W-1:0] o_flags,
  output ftag_t               o_tag,
  input  logic                i_taken
);

  localparam int unsigned REM_W = 60;
  localparam int unsigned ROOT_W = 56;
  localparam int unsigned RAD_W = 110;

  typedef enum logic [2:0] {
    IDLE  = 3'd0,
    PREP  = 3'd1,
    ITER  = 3'd2,
    NORM  = 3'd3,
    ROUND = 3'd4,
    DONE  = 3'd5
  } state_e;

  state_e state_r;
  state_e state_nxt;
  logic sqrt_r;
  logic dbl_r;
  logic [2:0] rm_r;
  logic [63:0] a_r;
  logic [63:0] b_r;
  ftag_t tag_r;
  logic [5:0] count_r;
  logic [REM_W-1:0] rem_r;
  logic [REM_W-1:0] trial_r;
  logic [ROOT_W-1:0] root_r;
  logic [RAD_W-1:0] rad_r;
  exp_t exp_r;
  logic sign_r;
  logic [SIG_W-1:0] sig_r;
  logic sticky_r;
  logic [63:0] data_r;
  logic [FLAGS_W-1:0] flags_r;

  // operand checks
  fp_t fa;
  fp_t fb;
  // only exponent and significand are used after normalization
  // verilator lint_off UNUSEDSIGNAL
  fp_t na;
  fp_t nb;
  // verilator lint_on UNUSEDSIGNAL
  logic special;
  logic [63:0] special_data;
  logic [FLAGS_W-1:0] special_flags;
  logic quot_sign;

  assign fa = unpack(a_r, dbl_r);
  assign fb = unpack(b_r, dbl_r);
  assign na = normalize(fa);
  assign nb = normalize(fb);
  assign quot_sign = fa.sign ^ fb.sign;

  always_comb begin
    special = 1'b1;
    special_data = '0;
    special_flags = '0;
    if (sqrt_r) begin
      if (fa.nan) begin
        special_data = canonical_nan(dbl_r);
        special_flags[FLAG_NV] = fa.snan;
      end else if (fa.zero) begin
        special_data = zero_value(fa.sign, dbl_r);
      end else if (fa.sign) begin
        special_data = canonical_nan(dbl_r);
        special_flags[FLAG_NV] = 1'b1;
      end else if (fa.infinite) begin
        special_data = infinity(1'b0, dbl_r);
      end else begin
        special = 1'b0;
      end
    end else begin
      if (fa.nan || fb.nan) begin
        special_data = canonical_nan(dbl_r);
        special_flags[FLAG_NV] = fa.snan || fb.snan;
      end else if ((fa.infinite && fb.infinite) || (fa.zero && fb.zero)) begin
        special_data = canonical_nan(dbl_r);
        special_flags[FLAG_NV] = 1'b1;
      end else if (fa.infinite) begin
        special_data = infinity(quot_sign, dbl_r);
      end else if (fb.zero) begin
        special_data = infinity(quot_sign, dbl_r);
        special_flags[FLAG_DZ] = 1'b1;
      end else if (fa.zero || fb.infinite) begin
        special_data = zero_value(quot_sign, dbl_r);
      end else begin
        special = 1'b0;
      end
    end
  end

  // One quotient or root bit per cycle from a shared subtractor. rem_r and trial_r already
  // hold the operands of the next step, so that the operation select stays off the
  // subtractor's inputs.
  logic [REM_W:0] diff;
  logic take;
  logic [REM_W-1:0] rest;
  logic [ROOT_W-1:0] root_next;

  always_comb begin
    diff = {1'b0, rem_r} - {1'b0, trial_r};
    take = !diff[REM_W];
    rest = take ? diff[REM_W-1:0] : rem_r;
    root_next = {root_r[ROOT_W-2:0], take};
  end

  // quotient position and subnormal alignment
  logic [SIG_W-1:0] sig_raw;
  logic sticky_raw;
  exp_t exp_top;
  exp_t exp_biased;
  logic [5:0] denorm;
  logic [2*SIG_W-1:0] denorm_wide;

  always_comb begin
    sticky_raw = (rem_r != '0);
    exp_top = exp_r;
    if (sqrt_r) begin
      sig_raw = dbl_r ? root_r[SIG_W-1:0] : {root_r[25:0], 29'd0};
    end else if (dbl_r) begin
      if (root_r[55]) begin
        sig_raw = root_r[55:1];
        sticky_raw = sticky_raw || root_r[0];
      end else begin
        sig_raw = root_r[54:0];
        exp_top = exp_r - exp_t'(1);
      end
    end else begin
      if (root_r[26]) begin
        sig_raw = {root_r[26:1], 29'd0};
        sticky_raw = sticky_raw || root_r[0];
      end else begin
        sig_raw = {root_r[25:0], 29'd0};
        exp_top = exp_r - exp_t'(1);
      end
    end
    exp_biased = exp_top + (dbl_r ? exp_t'(BIAS_D) : exp_t'(BIAS_S));
    if (exp_biased >= exp_t'(1)) begin
      denorm = '0;
    end else if (exp_biased < -exp_t'(SIG_W)) begin
      denorm = 6'(SIG_W + 1);
    end else begin
      denorm = 6'(exp_t'(1) - exp_biased);
    end
    denorm_wide = {sig_raw, {SIG_W{1'b0}}} >> denorm;
  end

  logic [63:0] round_data;
  logic [FLAGS_W-1:0] round_flags;

  alp_fpu_round u_round (
    .i_sign  (sign_r),
    .i_dbl   (dbl_r),
    .i_rm    (rm_r),
    .i_exp   (exp_r),
    .i_sig   (sig_r),
    .i_sticky(sticky_r),
    .o_data  (round_data),
    .o_flags (round_flags)
  );

  always_comb begin
    state_nxt = state_r;
    case (state_r)
      IDLE: begin
        if (i_valid) begin
          state_nxt = PREP;
        end
      end
      PREP: begin
        state_nxt = special ? DONE : ITER;
      end
      ITER: begin
        if (count_r == 6'd1) begin
          state_nxt = NORM;
        end
      end
      NORM: begin
        state_nxt = ROUND;
      end
      ROUND: begin
        state_nxt = DONE;
      end
      DONE: begin
        if (i_taken) begin
          state_nxt = IDLE;
        end
      end
      default: begin
        state_nxt = IDLE;
      end
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= IDLE;
    end else begin
      state_r <= state_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    case (state_r)
      IDLE: begin
        if (i_valid) begin
          sqrt_r <= i_sqrt;
          dbl_r <= i_dbl;
          rm_r <= i_rm;
          a_r <= i_a;
          b_r <= i_b;
          tag_r <= i_tag;
        end
      end
      PREP: begin
        data_r  <= special_data;
        flags_r <= special_flags;
        root_r  <= '0;
        if (sqrt_r) begin
          sign_r <= 1'b0;
          exp_r <= na.exp >>> 1;
          rem_r <= REM_W'(na.exp[0] ? na.mant[52:51] : {1'b0, na.mant[52]});
          trial_r <= REM_W'(1);
          rad_r <= na.exp[0] ? {na.mant[50:0], 59'd0} : {na.mant[51:0], 58'd0};
          count_r <= dbl_r ? 6'd55 : 6'd26;
        end else begin
          sign_r <= quot_sign;
          exp_r <= na.exp - nb.exp;
          rem_r <= REM_W'(na.mant);
          trial_r <= REM_W'(nb.mant);
          count_r <= dbl_r ? 6'd56 : 6'd27;
        end
      end
      ITER: begin
        count_r <= count_r - 1'b1;
        rad_r   <= rad_r << 2;
        root_r  <= root_next;
        if (sqrt_r) begin
          rem_r   <= {rest[REM_W-3:0], rad_r[RAD_W-1-:2]};
          trial_r <= {{(REM_W - ROOT_W - 2) {1'b0}}, root_next, 2'b01};
        end else begin
          rem_r <= rest << 1;
        end
      end
      NORM: begin
        sig_r <= denorm_wide[2*SIG_W-1:SIG_W];
        sticky_r <= sticky_raw || (denorm_wide[SIG_W-1:0] != '0);
        exp_r <= (denorm != '0) ? exp_t'(1) : exp_biased;
      end
      ROUND: begin
        data_r  <= round_data;
        flags_r <= round_flags;
      end
      default: begin
      end
    endcase
  end

  assign o_ready = (state_r == IDLE);
  assign o_valid = (state_r == DONE);
  assign o_data  = data_r;
  assign o_flags = flags_r;
  assign o_tag   = tag_r;

  a_hold_result :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_valid && !i_taken |=> o_valid && $stable(
      o_data
  ) && $stable(
      o_flags
  ));
  a_taken_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_taken |-> o_valid);
  a_root_lead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r == NORM) && sqrt_r |-> (dbl_r ? root_r[54] : root_r[25]));

endmodule
