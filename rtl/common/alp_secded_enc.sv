module alp_secded_enc
  import alp_pkg::*;
(
  input  logic [63:0]   i_data,
  input  logic          i_poison,
  output logic [CW_W-1:0] o_cw
);

  logic [CHK_W-1:0] check;

  always_comb begin
    check = '0;
    for (int i = 0; i < 64; i++) begin
      if (i_data[i]) begin
        check = check ^ SECDED_COLS[i];
      end
    end
  end

  // poison is a reserved check pattern whose syndrome is never a single error
  assign o_cw = {check ^ (i_poison ? POISON_CHK : '0), i_data};

endmodule
