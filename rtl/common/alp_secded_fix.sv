module alp_secded_fix
  import alp_pkg::*;
(
  // the check bits have done their work in the syndrome
  // verilator lint_off UNUSEDSIGNAL
  input  logic [CW_W-1:0]  i_cw,
  // verilator lint_on UNUSEDSIGNAL
  input  logic [CHK_W-1:0] i_syndrome,
  output logic [63:0]      o_data,
  output logic             o_corrected,
  output logic             o_uncorrectable,
  output logic             o_poison
);

  logic [63:0] flip;
  logic check_bit_error;

  always_comb begin
    flip = '0;
    for (int i = 0; i < 64; i++) begin
      flip[i] = (i_syndrome == SECDED_COLS[i]);
    end
  end

  // a syndrome of one bit names a check bit
  always_comb begin
    check_bit_error = 1'b0;
    for (int j = 0; j < CHK_W; j++) begin
      check_bit_error = check_bit_error || (i_syndrome == CHK_W'(1 << j));
    end
  end

  assign o_data = i_cw[63:0] ^ flip;
  assign o_corrected = (flip != '0) || check_bit_error;
  assign o_uncorrectable = (i_syndrome != '0) && !o_corrected;
  assign o_poison = (i_syndrome == POISON_CHK);

endmodule
