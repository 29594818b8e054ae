module alp_fpu_mul
  import alp_fpu_pkg::*;
#(
  parameter int unsigned WIDTH = 163
) (
  input logic i_clk,

  input logic [MANT_W-1:0] i_x,
  input logic [MANT_W-1:0] i_y,

  input  logic [WIDTH-1:0] i_addend,
  output logic [WIDTH-1:0] o_sum,
  output logic [WIDTH-1:0] o_carry
);

  localparam int unsigned DIGIT_W = 16;
  localparam int unsigned DIGITS = 4;
  localparam int unsigned ROWS = DIGITS * DIGITS + 1;
  localparam int unsigned LEVELS = 6;
  localparam int unsigned LEVEL_ROWS[LEVELS+1] = '{17, 12, 8, 6, 4, 3, 2};
  localparam int unsigned LEVEL_GROUPS[LEVELS] = '{5, 4, 2, 2, 1, 1};

  logic [DIGITS-1:0][DIGIT_W-1:0] x_digit;
  logic [DIGITS-1:0][DIGIT_W-1:0] y_digit;
  logic [DIGITS-1:0][DIGITS-1:0][2*DIGIT_W-1:0] part_r;
  logic [ROWS-1:0][WIDTH-1:0] rows;
  logic [ROWS-1:0][WIDTH-1:0] next;

  assign x_digit = {11'd0, i_x};
  assign y_digit = {11'd0, i_y};

  // partial products of 16-bit digits
  always_ff @(posedge i_clk) begin
    for (int i = 0; i < DIGITS; i++) begin
      for (int j = 0; j < DIGITS; j++) begin
        part_r[i][j] <= x_digit[i] * y_digit[j];
      end
    end
  end

  // carry-save tree over the placed products and the addend
  always_comb begin
    rows = '0;
    for (int i = 0; i < DIGITS; i++) begin
      for (int j = 0; j < DIGITS; j++) begin
        rows[i*DIGITS+j] = WIDTH'(part_r[i][j]) << (DIGIT_W * (i + j));
      end
    end
    rows[ROWS-1] = i_addend;

    for (int level = 0; level < LEVELS; level++) begin
      next = '0;
      for (int g = 0; g < LEVEL_GROUPS[level]; g++) begin
        next[2*g] = rows[3*g] ^ rows[3*g+1] ^ rows[3*g+2];
        next[2*g+1] = ((rows[3*g] & rows[3*g+1]) | (rows[3*g] & rows[3*g+2]) |
                       (rows[3*g+1] & rows[3*g+2])) << 1;
      end
      for (int k = 3 * LEVEL_GROUPS[level]; k < LEVEL_ROWS[level]; k++) begin
        next[k-LEVEL_GROUPS[level]] = rows[k];
      end
      rows = next;
    end

    o_sum   = rows[0];
    o_carry = rows[1];
  end

endmodule
