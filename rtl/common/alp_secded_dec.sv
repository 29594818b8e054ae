module alp_secded_dec
  import alp_pkg::*;
(
  input  logic [CW_W-1:0] i_cw,
  output logic [63:0]     o_data,
  output logic            o_corrected,
  output logic            o_uncorrectable,
  output logic            o_poison
);

  logic [CHK_W-1:0] syndrome;

  alp_secded_syn u_syn (
    .i_cw(i_cw),
    .o_syndrome(syndrome)
  );

  alp_secded_fix u_fix (
    .i_cw(i_cw),
    .i_syndrome(syndrome),
    .o_data(o_data),
    .o_corrected(o_corrected),
    .o_uncorrectable(o_uncorrectable),
    .o_poison(o_poison)
  );

endmodule
