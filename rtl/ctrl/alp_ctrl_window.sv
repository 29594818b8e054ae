module alp_ctrl_window
  import alp_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,

  input  logic           i_valid,
  output logic           o_ready,
  input  logic           i_write,
  input  offset_t        i_offset,
  input  logic    [31:0] i_wdata,
  input  logic    [ 3:0] i_wstrb,
  output logic           o_done,
  output logic           o_err,
  output logic    [31:0] o_rdata,

  output logic  o_mreq_valid,
  output mreq_t o_mreq,
  input  logic  i_mreq_ready,
  input  logic  i_mrsp_valid,
  // the window has one access outstanding, so the echoed id is not needed
  // verilator lint_off UNUSEDSIGNAL
  input  mrsp_t i_mrsp,
  // verilator lint_on UNUSEDSIGNAL

  output logic o_err_corrected,
  output logic o_err_uncorrected
);

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_READ,
    ST_READ_WAIT,
    ST_DECODE,
    ST_MERGE,
    ST_WRITE,
    ST_WRITE_WAIT
  } state_e;

  localparam int unsigned WORD_SEL_W = 2;

  state_e state_r;
  state_e state_nxt;

  logic write_r;
  // alignment is checked before the window starts
  // verilator lint_off UNUSEDSIGNAL
  offset_t offset_r;
  // verilator lint_on UNUSEDSIGNAL
  logic [31:0] wdata_r;
  logic [3:0] wstrb_r;
  beat_t row_r;

  logic [WORD_SEL_W-1:0] word_sel;
  cw_t old_cw;
  logic [63:0] dec_data;
  logic dec_corrected;
  logic dec_uncorrectable;
  logic dec_poison;

  logic [63:0] word_r;
  logic corrected_r;
  logic uncorrectable_r;
  logic poison_r;

  logic [63:0] merged;
  cw_t new_cw;

  logic done_r;
  logic err_r;
  logic [31:0] rdata_r;
  logic err_corrected_r;
  logic err_uncorrected_r;

  assign word_sel = offset_r[4:3];
  assign old_cw   = row_r[word_sel*CW_W+:CW_W];

  alp_secded_dec u_dec (
    .i_cw(old_cw),
    .o_data(dec_data),
    .o_corrected(dec_corrected),
    .o_uncorrectable(dec_uncorrectable),
    .o_poison(dec_poison)
  );

  // byte merge into the corrected word, an uncorrectable word stays poisoned
  always_comb begin
    merged = word_r;
    for (int b = 0; b < 4; b++) begin
      if (wstrb_r[b]) begin
        merged[{offset_r[2], 5'd0}+6'(8*b)+:8] = wdata_r[8*b+:8];
      end
    end
  end

  alp_secded_enc u_enc (
    .i_data(merged),
    .i_poison(uncorrectable_r),
    .o_cw(new_cw)
  );

  always_comb begin
    state_nxt = state_r;
    case (state_r)
      ST_IDLE: begin
        if (i_valid) begin
          state_nxt = ST_READ;
        end
      end
      ST_READ: begin
        if (i_mreq_ready) begin
          state_nxt = ST_READ_WAIT;
        end
      end
      ST_READ_WAIT: begin
        if (i_mrsp_valid) begin
          state_nxt = ST_DECODE;
        end
      end
      ST_DECODE: begin
        state_nxt = ST_MERGE;
      end
      ST_MERGE: begin
        state_nxt = write_r ? ST_WRITE : ST_IDLE;
      end
      ST_WRITE: begin
        if (i_mreq_ready) begin
          state_nxt = ST_WRITE_WAIT;
        end
      end
      ST_WRITE_WAIT: begin
        if (i_mrsp_valid) begin
          state_nxt = ST_IDLE;
        end
      end
      default: state_nxt = ST_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= ST_IDLE;
    end else begin
      state_r <= state_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == ST_IDLE && i_valid) begin
      write_r  <= i_write;
      offset_r <= i_offset;
      wdata_r  <= i_wdata;
      wstrb_r  <= i_wstrb;
    end
    if (state_r == ST_READ_WAIT && i_mrsp_valid) begin
      row_r <= i_mrsp.rdata;
    end
    if (state_r == ST_DECODE) begin
      word_r <= dec_data;
      corrected_r <= dec_corrected;
      uncorrectable_r <= dec_uncorrectable;
      poison_r <= dec_poison;
    end
    if (state_r == ST_MERGE) begin
      row_r[word_sel*CW_W+:CW_W] <= new_cw;
    end
  end

  // completion and error counts
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      done_r <= 1'b0;
      err_r <= 1'b0;
      rdata_r <= '0;
      err_corrected_r <= 1'b0;
      err_uncorrected_r <= 1'b0;
    end else begin
      done_r <= ((state_r == ST_MERGE) && !write_r) || ((state_r == ST_WRITE_WAIT) && i_mrsp_valid);
      if (state_r == ST_MERGE) begin
        err_r   <= uncorrectable_r;
        rdata_r <= offset_r[2] ? word_r[63:32] : word_r[31:0];
      end
      err_corrected_r   <= (state_r == ST_MERGE) && corrected_r;
      err_uncorrected_r <= (state_r == ST_MERGE) && uncorrectable_r && !poison_r;
    end
  end

  assign o_ready = (state_r == ST_IDLE);
  assign o_done = done_r;
  assign o_err = err_r;
  assign o_rdata = rdata_r;
  assign o_err_corrected = err_corrected_r;
  assign o_err_uncorrected = err_uncorrected_r;

  assign o_mreq_valid = (state_r == ST_READ) || (state_r == ST_WRITE);
  assign o_mreq.we = (state_r == ST_WRITE);
  assign o_mreq.row = offset_r[OFFSET_W-1:5];
  assign o_mreq.id = ((state_r == ST_READ) && write_r) ? MREQ_ID_LOCK : '0;
  assign o_mreq.wdata = row_r;

  a_one_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_mrsp_valid |-> (state_r == ST_READ_WAIT) || (state_r == ST_WRITE_WAIT));
  a_ack_matches :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_mrsp_valid |-> (i_mrsp.ack == (state_r == ST_WRITE_WAIT)));
  a_request_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_mreq_valid && !i_mreq_ready |=> o_mreq_valid && $stable(
      o_mreq
  ));
  a_valid_only_when_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> o_ready);

endmodule
