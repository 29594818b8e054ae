module alp_block_rows
  import alp_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,
  input logic i_clear,

  // bank reads of the active command, in row order
  input  logic                 i_read_go,
  input  logic                 i_grant,
  output logic                 o_read_offer,
  output logic [BLK_ROW_W-1:0] o_read_row,
  output logic [BLK_BUF_W-1:0] o_read_slot,
  output logic                 o_read_pending,

  // read data of the command path
  input  logic                  i_rsp_read,
  input  logic [ BLK_BUF_W-1:0] i_rsp_slot,
  input  beat_t                 i_rsp_data,
  output logic                  o_rsp_bad,
  output logic [BEAT_WORDS-1:0] o_err_corrected,
  output logic [BEAT_WORDS-1:0] o_err_uncorrected,

  // row buffer
  output logic       [BLK_BUF_ROWS-1:0]                 o_busy,
  output logic       [BLK_BUF_ROWS-1:0]                 o_full,
  output blk_words_t [BLK_BUF_ROWS-1:0]                 o_data,
  output logic       [BLK_BUF_ROWS-1:0][BEAT_WORDS-1:0] o_bad,
  input  logic       [BLK_BUF_ROWS-1:0]                 i_release,

  // row write ids
  input  logic                      i_write_issue,
  input  logic                      i_write_ack,
  input  logic [BLK_WRITE_ID_W-1:0] i_write_ack_id,
  output logic [BLK_WRITE_ID_W-1:0] o_write_id,
  output logic                      o_write_room,
  output logic                      o_writes_idle
);

  logic [BLK_ROW_W:0] rd_next_r;
  logic [BLK_BUF_ROWS-1:0] buf_busy_r;
  logic [BLK_BUF_ROWS-1:0] buf_full_r;
  blk_words_t [BLK_BUF_ROWS-1:0] buf_data_r;
  logic [BLK_BUF_ROWS-1:0][BEAT_WORDS-1:0] buf_bad_r;
  logic [BLK_BUF_W-1:0] rd_slot;
  logic rd_issue;

  assign rd_slot = rd_next_r[BLK_BUF_W-1:0];
  assign o_read_offer = i_read_go && (rd_next_r < (BLK_ROW_W + 1)'(BLK_ROWS))
                        && !buf_busy_r[rd_slot];
  assign rd_issue = o_read_offer && i_grant;
  assign o_read_row = rd_next_r[BLK_ROW_W-1:0];
  assign o_read_slot = rd_slot;
  assign o_read_pending = ((buf_busy_r & ~buf_full_r) != '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      rd_next_r <= '0;
    end else if (rd_issue) begin
      rd_next_r <= rd_next_r + 1'b1;
    end
  end

  // read data decode
  blk_words_t rsp_words;
  logic [BEAT_WORDS-1:0] rsp_corrected;
  logic [BEAT_WORDS-1:0] rsp_unc;
  logic [BEAT_WORDS-1:0] rsp_poison;

  for (genvar w = 0; w < BEAT_WORDS; w++) begin : g_dec
    alp_secded_dec u_dec (
      .i_cw(i_rsp_data[w*CW_W+:CW_W]),
      .o_data(rsp_words[w]),
      .o_corrected(rsp_corrected[w]),
      .o_uncorrectable(rsp_unc[w]),
      .o_poison(rsp_poison[w])
    );
  end

  assign o_rsp_bad = i_rsp_read && (rsp_unc != '0);

  logic [BEAT_WORDS-1:0] err_corrected_r;
  logic [BEAT_WORDS-1:0] err_uncorrected_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_corrected_r <= '0;
      err_uncorrected_r <= '0;
    end else begin
      err_corrected_r <= i_rsp_read ? rsp_corrected : '0;
      err_uncorrected_r <= i_rsp_read ? (rsp_unc & ~rsp_poison) : '0;
    end
  end

  assign o_err_corrected = err_corrected_r;
  assign o_err_uncorrected = err_uncorrected_r;

  always_ff @(posedge i_clk) begin
    if (i_rsp_read) begin
      buf_data_r[i_rsp_slot] <= rsp_words;
      buf_bad_r[i_rsp_slot]  <= rsp_unc;
    end
  end

  // buffer slots: taken at the read, filled by the response, freed by W or the packet tail
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      buf_busy_r <= '0;
      buf_full_r <= '0;
    end else begin
      if (rd_issue) begin
        buf_busy_r[rd_slot] <= 1'b1;
      end
      if (i_rsp_read) begin
        buf_full_r[i_rsp_slot] <= 1'b1;
      end
      for (int s = 0; s < BLK_BUF_ROWS; s++) begin
        if (i_release[s]) begin
          buf_busy_r[s] <= 1'b0;
          buf_full_r[s] <= 1'b0;
        end
      end
    end
  end

  assign o_busy = buf_busy_r;
  assign o_full = buf_full_r;
  assign o_data = buf_data_r;
  assign o_bad  = buf_bad_r;

  // row writes in flight; acknowledgments return in any order, so a write takes the lowest free id
  logic [BLK_WRITE_IDS-1:0] wr_busy_r;
  always_comb begin
    o_write_id = '0;
    for (int i = BLK_WRITE_IDS - 1; i >= 0; i--) begin
      if (!wr_busy_r[i]) begin
        o_write_id = BLK_WRITE_ID_W'(i);
      end
    end
  end

  assign o_write_room  = (wr_busy_r != '1);
  assign o_writes_idle = (wr_busy_r == '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_busy_r <= '0;
    end else begin
      if (i_write_issue) begin
        wr_busy_r[o_write_id] <= 1'b1;
      end
      if (i_write_ack) begin
        wr_busy_r[i_write_ack_id] <= 1'b0;
      end
    end
  end

  a_read_into_taken_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rsp_read |-> buf_busy_r[i_rsp_slot] && !buf_full_r[i_rsp_slot]);
  a_release_taken_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_release & ~buf_full_r) == '0);
  a_write_into_free_id :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_write_issue |-> o_write_room);
  a_ack_of_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_write_ack |-> wr_busy_r[i_write_ack_id]);

endmodule
