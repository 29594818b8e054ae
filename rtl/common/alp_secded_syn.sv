module alp_secded_syn
  import alp_pkg::*;
(
  input  logic [CW_W-1:0]  i_cw,
  output logic [CHK_W-1:0] o_syndrome
);

  always_comb begin
    o_syndrome = i_cw[CW_W-1:64];
    for (int i = 0; i < 64; i++) begin
      if (i_cw[i]) begin
        o_syndrome = o_syndrome ^ SECDED_COLS[i];
      end
    end
  end

endmodule
