module alp_thread_mul
  import alp_pkg::*;
(
  input  logic i_clk,
  input  logic i_rst_n,

  input  logic            i_hold,
  input  logic            i_valid,
  input  logic [2:0]      i_funct3,
  input  logic            i_word,
  input  logic [XLEN-1:0] i_a,
  input  logic [XLEN-1:0] i_b,
  output logic [XLEN-1:0] o_result
);

  localparam int unsigned DIGIT_W = 16;
  localparam int unsigned DIGITS = XLEN / DIGIT_W;
  localparam int unsigned PART_W = 2 * DIGIT_W;
  localparam int unsigned PROD_W = 2 * XLEN;
  localparam int unsigned ROWS = 9;

  localparam logic [1:0] F3_MUL = 2'd0;
  localparam logic [1:0] F3_MULH = 2'd1;
  localparam logic [1:0] F3_MULHSU = 2'd2;

  // EX: operand register
  logic a_signed;
  logic b_signed;
  logic op_valid_r;
  logic [XLEN-1:0] a_r;
  logic [XLEN-1:0] b_r;
  logic a_signed_r;
  logic b_signed_r;
  logic op_high_r;
  logic op_word_r;

  assign a_signed = (i_funct3[1:0] == F3_MULH) || (i_funct3[1:0] == F3_MULHSU);
  assign b_signed = (i_funct3[1:0] == F3_MULH);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      op_valid_r <= 1'b0;
    end else if (!i_hold) begin
      op_valid_r <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_hold && i_valid) begin
      a_r <= i_a;
      b_r <= i_b;
      a_signed_r <= a_signed;
      b_signed_r <= b_signed;
      op_high_r <= (i_funct3[1:0] != F3_MUL) && !i_word;
      op_word_r <= i_word;
    end
  end

  // MEM: 16 x 16 digit products and the signed correction
  logic [DIGITS-1:0][DIGITS-1:0][PART_W-1:0] part;
  logic [XLEN-1:0] correction;

  always_comb begin
    for (int i = 0; i < DIGITS; i++) begin
      for (int j = 0; j < DIGITS; j++) begin
        part[i][j] = PART_W'(a_r[i*DIGIT_W+:DIGIT_W]) * PART_W'(b_r[j*DIGIT_W+:DIGIT_W]);
      end
    end
  end

  // a signed operand x contributes -2^64 * (other operand) when x is negative
  assign correction = ((a_signed_r && a_r[XLEN-1]) ? b_r : '0)
                    + ((b_signed_r && b_r[XLEN-1]) ? a_r : '0);

  logic [DIGITS-1:0][DIGITS-1:0][PART_W-1:0] part_r;
  logic [XLEN-1:0] correction_r;
  logic high_r;
  logic word_r;
  logic valid_r;

  // a held MEM sends a bubble to WB
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= 1'b0;
    end else begin
      valid_r <= op_valid_r && !i_hold;
    end
  end

  always_ff @(posedge i_clk) begin
    if (op_valid_r && !i_hold) begin
      part_r <= part;
      correction_r <= correction;
      high_r <= op_high_r;
      word_r <= op_word_r;
    end
  end

  // WB: pack digit products into rows, reduce, add
  // Products on diagonals d and d + 2 never overlap, so they share a row.
  // Rows 0-2 hold the even diagonals, rows 3-6 the odd ones.
  logic [ROWS-1:0][PROD_W-1:0] row;

  always_comb begin
    row = '0;
    for (int i = 0; i < DIGITS; i++) begin
      for (int j = 0; j < DIGITS; j++) begin
        if (i + j == 6) begin
          row[0][(i+j)*DIGIT_W+:PART_W] = part_r[i][j];
        end else if (i + j == 4) begin
          row[i-1][(i+j)*DIGIT_W+:PART_W] = part_r[i][j];
        end else if (i + j == 5) begin
          row[3+i-2][(i+j)*DIGIT_W+:PART_W] = part_r[i][j];
        end else if ((i + j) % 2 == 0) begin
          row[i][(i+j)*DIGIT_W+:PART_W] = part_r[i][j];
        end else begin
          row[3+i][(i+j)*DIGIT_W+:PART_W] = part_r[i][j];
        end
      end
    end
    // -c as ~c + 1 in the upper half
    row[7][PROD_W-1:XLEN] = ~correction_r;
    row[8][XLEN] = 1'b1;
  end

  function automatic logic [1:0][PROD_W-1:0] csa(
      input logic [PROD_W-1:0] a, input logic [PROD_W-1:0] b, input logic [PROD_W-1:0] c);
    logic [1:0][PROD_W-1:0] out;
    out[0] = a ^ b ^ c;
    out[1] = ((a & b) | (a & c) | (b & c)) << 1;
    return out;
  endfunction

  // carry-save tree, 9 rows to 2 in four levels
  logic [2:0][1:0][PROD_W-1:0] level1;
  logic [1:0][1:0][PROD_W-1:0] level2;
  logic [1:0][PROD_W-1:0] level3;
  logic [1:0][PROD_W-1:0] level4;

  assign level1[0] = csa(row[0], row[1], row[2]);
  assign level1[1] = csa(row[3], row[4], row[5]);
  assign level1[2] = csa(row[6], row[7], row[8]);
  assign level2[0] = csa(level1[0][0], level1[0][1], level1[1][0]);
  assign level2[1] = csa(level1[1][1], level1[2][0], level1[2][1]);
  assign level3 = csa(level2[0][0], level2[0][1], level2[1][0]);
  assign level4 = csa(level3[0], level3[1], level2[1][1]);

  logic [PROD_W-1:0] product;
  logic [XLEN-1:0] result;

  assign product = level4[0] + level4[1];

  always_comb begin
    if (word_r) begin
      result = {{(XLEN - 32) {product[31]}}, product[31:0]};
    end else if (high_r) begin
      result = product[PROD_W-1:XLEN];
    end else begin
      result = product[XLEN-1:0];
    end
  end

  // product register, written through the late port in the next cycle
  logic [XLEN-1:0] result_r;

  always_ff @(posedge i_clk) begin
    if (valid_r) begin
      result_r <= result;
    end
  end

  assign o_result = result_r;

  a_funct3_mul :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid && !i_hold |-> !i_funct3[2]);
  a_word_mul_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid && !i_hold && i_word |-> i_funct3[1:0] == F3_MUL);

endmodule
