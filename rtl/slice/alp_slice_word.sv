module alp_slice_word
  import alp_pkg::*;
  import alp_slice_pkg::*;
(
  // row of the selected way as read in S0, and the syndrome of the addressed word
  input beat_t              i_row,
  input logic  [ CHK_W-1:0] i_syndrome,
  input logic  [ WAY_W-1:0] i_way,
  input logic  [ROW_AW-1:0] i_row_addr,
  input logic  [       1:0] i_word,

  // writes of the last two edges, entry 0 the newer
  input logic [1:0] i_hist_valid,
  input wr_t  [1:0] i_hist,

  // word of the late write in S3 to this way and row, selected from registers
  input logic       i_late_valid,
  input logic [1:0] i_late_word,
  input cw_t        i_late_cw,
  input logic       i_late_poison,

  input size_e        i_size,
  input logic  [ 2:0] i_offset,
  input logic  [63:0] i_wdata,
  input logic         i_wpoison,

  output beat_t        o_row,
  output logic  [63:0] o_word,
  output logic         o_corrected,
  output logic         o_unc,
  output logic         o_poison,
  output logic  [63:0] o_load,
  output cw_t          o_store_cw,
  output logic         o_store_poison,
  output cw_t          o_scrub_cw
);

  logic [BEAT_WORDS-1:0] fwd;
  logic [BEAT_WORDS-1:0] fwd_poison;
  cw_t cw;
  logic [CHK_W-1:0] syndrome;
  logic [63:0] mask;
  logic [63:0] merged;

  // words written since the row was read replace the ones read
  always_comb begin
    o_row = i_row;
    fwd = '0;
    fwd_poison = '0;
    for (int e = 1; e >= 0; e--) begin
      if (i_hist_valid[e] && i_hist[e].ways[i_way] && (i_hist[e].row == i_row_addr)) begin
        for (int p = 0; p < BEAT_WORDS; p++) begin
          if (i_hist[e].words[p]) begin
            o_row[p*CW_W+:CW_W] = i_hist[e].data[p*CW_W+:CW_W];
            fwd[p] = 1'b1;
            fwd_poison[p] = i_hist[e].poison[p];
          end
        end
      end
    end
    if (i_late_valid) begin
      o_row[i_late_word*CW_W+:CW_W] = i_late_cw;
      fwd[i_late_word] = 1'b1;
      fwd_poison[i_late_word] = i_late_poison;
    end
  end

  // a written word is clean or carries the poison pattern
  assign cw = o_row[i_word*CW_W+:CW_W];
  assign syndrome = fwd[i_word] ? (fwd_poison[i_word] ? POISON_CHK : '0) : i_syndrome;

  alp_secded_fix u_fix (
    .i_cw(cw),
    .i_syndrome(syndrome),
    .o_data(o_word),
    .o_corrected(o_corrected),
    .o_uncorrectable(o_unc),
    .o_poison(o_poison)
  );

  // load alignment
  always_comb begin
    logic [63:0] shifted;
    shifted = o_word >> {i_offset, 3'b000};
    case (i_size)
      SIZE_B:  o_load = {56'd0, shifted[7:0]};
      SIZE_H:  o_load = {48'd0, shifted[15:0]};
      SIZE_W:  o_load = {32'd0, shifted[31:0]};
      default: o_load = shifted;
    endcase
  end

  // store merge, a partial store keeps poison
  assign mask = byte_mask(i_size, i_offset);
  assign merged = (o_word & ~mask) | ((i_wdata << {i_offset, 3'b000}) & mask);
  assign o_store_poison = (i_size == SIZE_D) ? i_wpoison : o_unc;

  alp_secded_enc u_store_enc (
    .i_data(merged),
    .i_poison(o_store_poison),
    .o_cw(o_store_cw)
  );

  alp_secded_enc u_scrub_enc (
    .i_data(o_word),
    .i_poison(o_unc),
    .o_cw(o_scrub_cw)
  );

endmodule
