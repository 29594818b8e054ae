module alp_slice_data
  import alp_pkg::*;
#(
  parameter int unsigned ROW_AW = 7
) (
  input logic i_clk,

  input  logic                              i_rd_en,
  input  logic  [    ROW_AW-1:0]            i_rd_row,
  input  logic  [           1:0]            i_rd_word,
  output beat_t [SLICE_WAYS-1:0]            o_row,
  output logic  [SLICE_WAYS-1:0][CHK_W-1:0] o_syndrome,

  input logic  [SLICE_WAYS-1:0] i_wr_en,
  input logic  [    ROW_AW-1:0] i_wr_row,
  input beat_t                  i_wr_data
);

  logic [1:0] word_r;

  always_ff @(posedge i_clk) begin
    if (i_rd_en) begin
      word_r <= i_rd_word;
    end
  end

  for (genvar w = 0; w < SLICE_WAYS; w++) begin : g_way
    cw_t word;

    alp_rf_1r1w #(
      .DEPTH(2 * SLICE_SETS),
      .WIDTH(BEAT_W)
    ) u_ram (
      .i_clk(i_clk),
      .i_re(i_rd_en),
      .i_raddr(i_rd_row),
      .o_rdata(o_row[w]),
      .i_we(i_wr_en[w]),
      .i_waddr(i_wr_row),
      .i_wdata(i_wr_data)
    );

    assign word = o_row[w][word_r*CW_W+:CW_W];

    alp_secded_syn u_syn (
      .i_cw(word),
      .o_syndrome(o_syndrome[w])
    );
  end

endmodule
