module alp_refmodel_ecc_tb
  import alp_pkg::*;
(
    input  logic [    63:0] i_data,
    input  logic            i_poison,
    output logic [CW_W-1:0] o_cw,
    input  logic [CW_W-1:0] i_cw,
    output logic [    63:0] o_data,
    output logic            o_corrected,
    output logic            o_uncorrectable,
    output logic            o_poison
);

  alp_secded_enc u_enc (
      .i_data  (i_data),
      .i_poison(i_poison),
      .o_cw    (o_cw)
  );

  alp_secded_dec u_dec (
      .i_cw           (i_cw),
      .o_data         (o_data),
      .o_corrected    (o_corrected),
      .o_uncorrectable(o_uncorrectable),
      .o_poison       (o_poison)
  );

endmodule
