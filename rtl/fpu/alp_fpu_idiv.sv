module alp_fpu_idiv
  import alp_pkg::*;
  import alp_fpu_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,

  input  logic         i_valid,
  output logic         o_ready,
  input  fop_e         i_op,
  input  ifmt_e        i_ifmt,
  input  logic  [63:0] i_a,
  input  logic  [63:0] i_b,
  input  ftag_t        i_tag,

  output logic         o_valid,
  output logic  [63:0] o_data,
  output ftag_t        o_tag,
  input  logic         i_taken
);

  // Three bits above the 64-bit divisor: two for the doubled partial remainder and its sign,
  // and one so that the four-bit digit estimate cannot wrap.
  localparam int unsigned PART_W = 67;
  localparam int unsigned LOW_W = 34;
  localparam int unsigned HIGH_W = PART_W - LOW_W;
  localparam int unsigned SHIFT_W = 6;

  typedef enum logic [2:0] {
    IDLE     = 3'd0,
    PREP     = 3'd1,
    ALIGN    = 3'd2,
    ITER     = 3'd3,
    ADD_LOW  = 3'd4,
    ADD_HIGH = 3'd5,
    PICK     = 3'd6,
    DONE     = 3'd7
  } state_e;

  state_e state_r;
  state_e state_nxt;
  logic [6:0] count_r;
  logic [63:0] a_r;
  logic [63:0] b_r;
  logic word_r;
  logic signed_r;
  logic rem_r;
  logic div_zero_r;
  logic neg_quot_r;
  logic neg_rem_r;
  logic [63:0] dividend_r;
  logic [63:0] divisor_r;
  logic [SHIFT_W-1:0] shift_r;
  logic [PART_W-1:0] divisor_pos_r;
  logic [PART_W-1:0] divisor_neg_r;
  logic [PART_W-1:0] entry_r;
  logic [PART_W-1:0] sum_r;
  logic [PART_W-1:0] carry_r;
  logic [63:0] quot_r;
  logic [63:0] quot_minus_r;
  logic [63:0] quot_plus_r;
  logic [LOW_W-1:0] keep_low_r;
  logic [LOW_W-1:0] restore_low_r;
  logic keep_cy_r;
  logic restore_cy_r;
  logic sign_cy_r;
  logic [PART_W-1:0] remainder_r;
  logic rem_negative_r;
  logic [63:0] result_r;
  ftag_t tag_r;

  logic [63:0] dividend_ext;
  logic [63:0] divisor_ext;
  logic [63:0] dividend_mag;
  logic [63:0] divisor_mag;
  logic [6:0] lead;
  logic [6:0] divisor_lead;
  logic [63:0] divisor_norm;
  logic [PART_W-1:0] sum_shift;
  logic [PART_W-1:0] carry_shift;
  logic [3:0] estimate;
  logic digit_plus;
  logic digit_minus;
  logic [PART_W-1:0] addend;
  logic [PART_W-1:0] carry_fed;
  logic [PART_W-1:0] sum_nxt;
  logic [PART_W-1:0] carry_nxt;
  logic quot_up;
  logic quot_down;
  logic [PART_W-1:0] neg_mask;
  logic [PART_W-1:0] keep_sum;
  logic [PART_W-1:0] keep_carry;
  logic [PART_W-1:0] fold_sum;
  logic [PART_W-1:0] fold_carry;
  logic [PART_W-1:0] restore_sum;
  logic [PART_W-1:0] restore_carry;
  logic [LOW_W:0] keep_low;
  logic [LOW_W:0] restore_low;
  logic [LOW_W:0] sign_low;
  logic [HIGH_W-1:0] keep_high;
  logic [HIGH_W-1:0] restore_high;
  logic [HIGH_W-1:0] sign_high;
  logic rem_negative;
  logic [63:0] rem_shifted;
  logic [63:0] quot_pick;
  logic [63:0] pick_value;
  logic signed [PART_W-1:0] part_value;
  logic [PART_W-1:0] remainder_mag;

  function automatic logic [6:0] lzc64(logic [63:0] value);
    logic [6:0] count;
    count = 7'd64;
    for (int i = 0; i < 64; i++) begin
      if (value[i]) begin
        count = 7'(63 - i);
      end
    end
    return count;
  endfunction

  function automatic logic [PART_W-1:0] majority(logic [PART_W-1:0] x, logic [PART_W-1:0] y,
                                                 logic [PART_W-1:0] z);
    return (x & y) | (x & z) | (y & z);
  endfunction

  assign o_ready = (state_r == IDLE);
  assign o_valid = (state_r == DONE);
  assign o_data = result_r;
  assign o_tag = tag_r;

  // operands widened to 64 bits by the signedness of the operation
  always_comb begin
    if (word_r) begin
      dividend_ext = signed_r ? {{32{a_r[31]}}, a_r[31:0]} : {32'd0, a_r[31:0]};
      divisor_ext  = signed_r ? {{32{b_r[31]}}, b_r[31:0]} : {32'd0, b_r[31:0]};
    end else begin
      dividend_ext = a_r;
      divisor_ext  = b_r;
    end
    dividend_mag = (signed_r && dividend_ext[63]) ? -dividend_ext : dividend_ext;
    divisor_mag  = (signed_r && divisor_ext[63]) ? -divisor_ext : divisor_ext;
  end

  // leading zeros of the dividend are skipped, so small dividends take few steps
  assign lead = lzc64(dividend_r);
  assign divisor_lead = lzc64(divisor_r);
  assign divisor_norm = divisor_r << divisor_lead;

  // Radix-2 SRT step on a carry-save partial remainder. The partial remainder is kept shifted left by the divisor's leading zeros, so that the
  // top four bits of its halves select the digit as for a divisor in [1/2, 1). Its bits below
  // that shift stay zero, which leaves a free slot at entry_r for the next dividend bit and
  // for the one that completes the negated divisor.
  assign sum_shift = {sum_r[PART_W-2:0], 1'b0} | (entry_r & {PART_W{dividend_r[63]}});
  assign carry_shift = {carry_r[PART_W-2:0], 1'b0};
  assign estimate = sum_shift[PART_W-1-:4] + carry_shift[PART_W-1-:4];
  assign digit_plus = !estimate[3];
  assign digit_minus = estimate[3] && (estimate != 4'b1111);

  always_comb begin
    addend = '0;
    carry_fed = carry_shift;
    if (digit_plus) begin
      addend = divisor_neg_r;
      carry_fed = carry_shift | entry_r;
    end else if (digit_minus) begin
      addend = divisor_pos_r;
    end
  end

  assign sum_nxt = sum_shift ^ carry_fed ^ addend;
  assign carry_nxt = majority(sum_shift, carry_fed, addend) << 1;

  // negative quotients are built from negated digits, so no negation follows
  assign quot_up = neg_quot_r ? digit_minus : digit_plus;
  assign quot_down = neg_quot_r ? digit_plus : digit_minus;

  // Final remainder and its restored value, both less one and inverted for a negative
  // remainder. The carry-propagate adds are split over two cycles at bit LOW_W.
  assign neg_mask = {PART_W{neg_rem_r}};
  assign keep_sum = sum_r ^ carry_r ^ neg_mask;
  assign keep_carry = majority(sum_r, carry_r, neg_mask) << 1;
  assign fold_sum = sum_r ^ carry_r ^ divisor_pos_r;
  assign fold_carry = majority(sum_r, carry_r, divisor_pos_r) << 1;
  assign restore_sum = fold_sum ^ fold_carry ^ neg_mask;
  assign restore_carry = majority(fold_sum, fold_carry, neg_mask) << 1;

  assign keep_low = keep_sum[LOW_W-1:0] + keep_carry[LOW_W-1:0];
  assign restore_low = restore_sum[LOW_W-1:0] + restore_carry[LOW_W-1:0];
  assign sign_low = sum_r[LOW_W-1:0] + carry_r[LOW_W-1:0];

  assign keep_high = keep_sum[PART_W-1:LOW_W] + keep_carry[PART_W-1:LOW_W] + HIGH_W'(keep_cy_r);
  assign restore_high = restore_sum[PART_W-1:LOW_W] + restore_carry[PART_W-1:LOW_W]
      + HIGH_W'(restore_cy_r);
  assign sign_high = sum_r[PART_W-1:LOW_W] + carry_r[PART_W-1:LOW_W] + HIGH_W'(sign_cy_r);
  assign rem_negative = sign_high[HIGH_W-1];

  // result select
  assign rem_shifted = 64'($signed(remainder_r) >>> shift_r);

  always_comb begin
    if (rem_negative_r) begin
      quot_pick = neg_quot_r ? quot_plus_r : quot_minus_r;
    end else begin
      quot_pick = quot_r;
    end

    if (div_zero_r) begin
      pick_value = rem_r ? dividend_ext : '1;
    end else begin
      pick_value = rem_r ? rem_shifted : quot_pick;
    end
  end

  always_comb begin
    state_nxt = state_r;
    case (state_r)
      IDLE: begin
        if (i_valid) begin
          state_nxt = PREP;
        end
      end
      PREP: begin
        state_nxt = (divisor_ext == '0) ? PICK : ALIGN;
      end
      ALIGN: begin
        state_nxt = (dividend_r == '0) ? PICK : ITER;
      end
      ITER: begin
        if (count_r == 7'd1) begin
          state_nxt = ADD_LOW;
        end
      end
      ADD_LOW: begin
        state_nxt = ADD_HIGH;
      end
      ADD_HIGH: begin
        state_nxt = PICK;
      end
      PICK: begin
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
          a_r <= i_a;
          b_r <= i_b;
          word_r <= (i_ifmt == IFMT_W) || (i_ifmt == IFMT_WU);
          signed_r <= (i_op == FOP_IDIV) || (i_op == FOP_IREM);
          rem_r <= (i_op == FOP_IREM) || (i_op == FOP_IREMU);
          tag_r <= i_tag;
        end
      end
      PREP: begin
        div_zero_r <= (divisor_ext == '0);
        neg_quot_r <= signed_r && (dividend_ext[63] ^ divisor_ext[63]);
        neg_rem_r <= signed_r && dividend_ext[63];
        divisor_r <= divisor_mag;
        dividend_r <= word_r ? {dividend_mag[31:0], 32'd0} : dividend_mag;
        sum_r <= '0;
        carry_r <= '0;
        quot_r <= '0;
        quot_minus_r <= '1;
        quot_plus_r <= 64'd1;
        remainder_r <= '0;
        rem_negative_r <= 1'b0;
      end
      ALIGN: begin
        dividend_r <= dividend_r << lead;
        count_r <= (word_r ? 7'd32 : 7'd64) - lead;
        shift_r <= divisor_lead[SHIFT_W-1:0];
        divisor_pos_r <= {3'b000, divisor_norm};
        divisor_neg_r <= ~{3'b000, divisor_norm} & ({PART_W{1'b1}} << divisor_lead);
        entry_r <= PART_W'(1) << divisor_lead;
      end
      ITER: begin
        count_r <= count_r - 1'b1;
        dividend_r <= {dividend_r[62:0], 1'b0};
        sum_r <= sum_nxt;
        carry_r <= carry_nxt;
        if (quot_up) begin
          quot_r <= {quot_r[62:0], 1'b1};
          quot_minus_r <= {quot_r[62:0], 1'b0};
          quot_plus_r <= {quot_plus_r[62:0], 1'b0};
        end else if (quot_down) begin
          quot_r <= {quot_minus_r[62:0], 1'b1};
          quot_minus_r <= {quot_minus_r[62:0], 1'b0};
          quot_plus_r <= {quot_r[62:0], 1'b0};
        end else begin
          quot_r <= {quot_r[62:0], 1'b0};
          quot_minus_r <= {quot_minus_r[62:0], 1'b1};
          quot_plus_r <= {quot_r[62:0], 1'b1};
        end
      end
      ADD_LOW: begin
        {keep_cy_r, keep_low_r} <= keep_low;
        {restore_cy_r, restore_low_r} <= restore_low;
        sign_cy_r <= sign_low[LOW_W];
      end
      ADD_HIGH: begin
        rem_negative_r <= rem_negative;
        if (rem_negative) begin
          remainder_r <= {restore_high, restore_low_r} ^ neg_mask;
        end else begin
          remainder_r <= {keep_high, keep_low_r} ^ neg_mask;
        end
      end
      PICK: begin
        result_r <= word_r ? {{32{pick_value[31]}}, pick_value[31:0]} : pick_value;
      end
      default: begin
      end
    endcase
  end

  // checks of the digit recurrence
  assign part_value = $signed(sum_r + carry_r);
  assign remainder_mag = neg_rem_r ? -remainder_r : remainder_r;

  a_hold_result :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_valid && !i_taken |=> o_valid && $stable(
      o_data
  ) && $stable(
      o_tag
  ));
  a_taken_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_taken |-> o_valid);
  a_estimate_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (state_r == ITER) |-> ($signed(
      estimate
  ) >= -4'sd5) && ($signed(
      estimate
  ) <= 4'sd3));
  a_remainder_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r == ITER) |-> (part_value >= -$signed(
      divisor_pos_r
  )) && (part_value < $signed(
      divisor_pos_r
  )));
  a_entry_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r == ITER) |-> ((sum_r & (entry_r - 1'b1)) == '0)
        && ((carry_r & ((entry_r << 1) - 1'b1)) == '0));
  a_remainder_restored :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r == PICK) && !div_zero_r |-> remainder_mag < divisor_pos_r);

endmodule
