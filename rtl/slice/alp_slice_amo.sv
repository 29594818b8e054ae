module alp_slice_amo
  import alp_pkg::*;
(
  input  amo_e        i_op,
  input  logic        i_word,
  input  logic        i_upper,
  input  logic [63:0] i_old,
  input  logic [63:0] i_operand,
  output logic [63:0] o_new
);

  logic [63:0] a;
  logic [63:0] b;
  logic [63:0] result;
  logic less_signed;
  logic less_unsigned;

  // a 32-bit operation works on the addressed half, sign-extended for the compares
  always_comb begin
    if (i_word) begin
      a = i_upper ? {{32{i_old[63]}}, i_old[63:32]} : {{32{i_old[31]}}, i_old[31:0]};
      b = {{32{i_operand[31]}}, i_operand[31:0]};
    end else begin
      a = i_old;
      b = i_operand;
    end
  end

  assign less_unsigned = i_word ? (a[31:0] < b[31:0]) : (a < b);
  assign less_signed   = $signed(a) < $signed(b);

  always_comb begin
    case (i_op)
      AMO_SWAP: result = b;
      AMO_ADD:  result = a + b;
      AMO_XOR:  result = a ^ b;
      AMO_AND:  result = a & b;
      AMO_OR:   result = a | b;
      AMO_MIN:  result = less_signed ? a : b;
      AMO_MAX:  result = less_signed ? b : a;
      AMO_MINU: result = less_unsigned ? a : b;
      AMO_MAXU: result = less_unsigned ? b : a;
      default:  result = b;
    endcase
  end

  always_comb begin
    o_new = i_old;
    if (!i_word) begin
      o_new = result;
    end else if (i_upper) begin
      o_new[63:32] = result[31:0];
    end else begin
      o_new[31:0] = result[31:0];
    end
  end

endmodule
