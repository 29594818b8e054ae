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

  localparam int unsigned PART_W = 66;

  typedef enum logic [2:0] {
    IDLE    = 3'd0,
    PREP    = 3'd1,
    ALIGN   = 3'd2,
    ITER    = 3'd3,
    RESTORE = 3'd4,
    PICK    = 3'd5,
    FIX     = 3'd6,
    DONE    = 3'd7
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
  logic [63:0] quot_r;
  logic [PART_W-1:0] part_r;
  logic [63:0] divisor_r;
  logic [63:0] result_r;
  logic carry_r;
  ftag_t tag_r;

  logic [63:0] dividend_ext;
  logic [63:0] divisor_ext;
  logic [63:0] dividend_mag;
  logic [63:0] divisor_mag;
  logic part_negative;
  logic [PART_W-1:0] part_shift;
  logic [PART_W-1:0] part_sum;
  logic [PART_W-1:0] part_diff;
  logic [PART_W-1:0] part_next;
  logic [PART_W-1:0] part_restored;
  logic [PART_W-1:0] divisor_wide;
  logic [63:0] pick_mag;
  logic pick_negate;
  logic [31:0] pick_low;
  logic [31:0] pick_high;
  logic pick_carry;
  logic [31:0] fix_high;
  logic [63:0] result_fix;
  logic [6:0] lead;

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

  // leading zeros of the dividend are skipped, so small dividends take few steps
  assign lead = lzc64(quot_r);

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

  // Non-restoring step: a negative partial remainder adds the divisor back in the next step
  // instead of being restored in this one. The quotient bit is the sign of the new partial
  // remainder, so no select waits for the carry out. Sum and difference are written apart so
  // that the sign can select late.
  assign part_negative = part_r[PART_W-1];
  assign part_shift = {part_r[PART_W-2:0], quot_r[63]};
  assign divisor_wide = {2'b00, divisor_r};
  assign part_sum = part_shift + divisor_wide;
  assign part_diff = part_shift - divisor_wide;
  assign part_next = part_negative ? part_sum : part_diff;
  assign part_restored = part_r + divisor_wide;

  // result select and low half of the negation
  always_comb begin
    if (div_zero_r) begin
      pick_mag = rem_r ? dividend_ext : '1;
      pick_negate = 1'b0;
    end else begin
      pick_mag = rem_r ? part_r[63:0] : quot_r;
      pick_negate = rem_r ? neg_rem_r : neg_quot_r;
    end
    pick_low   = pick_negate ? (~pick_mag[31:0] + 32'd1) : pick_mag[31:0];
    pick_high  = pick_negate ? ~pick_mag[63:32] : pick_mag[63:32];
    pick_carry = pick_negate && (pick_mag[31:0] == '0);
  end

  // high half of the negation and word sign extension
  always_comb begin
    fix_high = result_r[63:32] + {31'd0, carry_r};
    if (word_r) begin
      result_fix = {{32{result_r[31]}}, result_r[31:0]};
    end else begin
      result_fix = {fix_high, result_r[31:0]};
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
        state_nxt = (quot_r == '0) ? PICK : ITER;
      end
      ITER: begin
        if (count_r == 7'd1) begin
          state_nxt = RESTORE;
        end
      end
      RESTORE: begin
        state_nxt = PICK;
      end
      PICK: begin
        state_nxt = FIX;
      end
      FIX: begin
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
        part_r <= '0;
        quot_r <= word_r ? {dividend_mag[31:0], 32'd0} : dividend_mag;
      end
      ALIGN: begin
        quot_r  <= quot_r << lead;
        count_r <= (word_r ? 7'd32 : 7'd64) - lead;
      end
      ITER: begin
        count_r <= count_r - 1'b1;
        part_r  <= part_next;
        quot_r  <= {quot_r[62:0], !part_next[PART_W-1]};
      end
      RESTORE: begin
        if (part_negative) begin
          part_r <= part_restored;
        end
      end
      PICK: begin
        result_r <= {pick_high, pick_low};
        carry_r  <= pick_carry;
      end
      FIX: begin
        result_r <= result_fix;
      end
      default: begin
      end
    endcase
  end

  a_hold_result :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_valid && !i_taken |=> o_valid && $stable(
      o_data
  ) && $stable(
      o_tag
  ));
  a_taken_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_taken |-> o_valid);
  a_remainder_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r == ITER) |-> !part_restored[PART_W-1] && (part_negative || (part_r < divisor_wide)));
  a_remainder_restored :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r == PICK) && !div_zero_r |-> !part_negative && (part_r < divisor_wide));

endmodule
