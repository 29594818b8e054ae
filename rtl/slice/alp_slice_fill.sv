module alp_slice_fill
  import alp_pkg::*;
(
  input  beat_t                             i_row,
  input  logic  [BEAT_WORDS-1:0][CHK_W-1:0] i_syndrome,
  output beat_t                             o_row,
  output logic  [BEAT_WORDS-1:0][     63:0] o_word,
  output logic  [BEAT_WORDS-1:0]            o_corrected,
  output logic  [BEAT_WORDS-1:0]            o_unc,
  output logic  [BEAT_WORDS-1:0]            o_poison
);

  // corrected words are written back corrected, uncorrectable ones as poison
  for (genvar p = 0; p < BEAT_WORDS; p++) begin : g_word
    alp_secded_fix u_fix (
      .i_cw(i_row[p*CW_W+:CW_W]),
      .i_syndrome(i_syndrome[p]),
      .o_data(o_word[p]),
      .o_corrected(o_corrected[p]),
      .o_uncorrectable(o_unc[p]),
      .o_poison(o_poison[p])
    );

    alp_secded_enc u_enc (
      .i_data(o_word[p]),
      .i_poison(o_unc[p]),
      .o_cw(o_row[p*CW_W+:CW_W])
    );
  end

endmodule
