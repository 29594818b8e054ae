module alp_switch_rsp_src
  import alp_pkg::*, alp_cfg_pkg::*;
#(
  parameter  int unsigned DESTS  = NUM_QUADS + 1,
  localparam int unsigned DEST_W = (DESTS > 1) ? $clog2(DESTS) : 1
) (
  input logic i_clk,
  input logic i_rst_n,

  input  logic               i_valid,
  input  crsp_t              i_rsp,
  input  logic  [DEST_W-1:0] i_dest,
  output logic               o_ready,

  // first return stage, one send a cycle to one destination buffer
  output logic  [DESTS-1:0] o_valid,
  output crsp_t             o_rsp,
  input  logic  [DESTS-1:0] i_credit
);

  logic valid_r;
  crsp_t rsp_r;
  logic [DEST_W-1:0] dest_r;
  logic [DESTS-1:0] credit_r;
  logic [DESTS-1:0] credit_avail;
  logic [2**DEST_W-1:0] credit_pad;
  logic send;
  logic take;

  assign credit_avail = credit_r | i_credit;

  // padded to a power of two, so that every index value reads a defined bit
  always_comb begin
    credit_pad = '0;
    credit_pad[DESTS-1:0] = credit_avail;
  end

  assign send = valid_r && credit_pad[dest_r];
  assign o_ready = (!valid_r || send) && i_rst_n;
  assign take = i_valid && o_ready;

  always_comb begin
    o_valid = '0;
    o_valid[dest_r] = send;
  end
  assign o_rsp = rsp_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r  <= 1'b0;
      dest_r   <= '0;
      credit_r <= '1;
    end else begin
      credit_r <= credit_avail & ~o_valid;
      if (take) begin
        valid_r <= 1'b1;
        dest_r  <= i_dest;
      end else if (send) begin
        valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (take) begin
      rsp_r <= i_rsp;
    end
  end

  a_credit_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (credit_r & i_credit) == '0);
  a_dest_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> (int'(i_dest) < DESTS));
  a_send_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_valid));

endmodule
