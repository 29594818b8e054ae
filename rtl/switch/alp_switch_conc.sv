module alp_switch_conc
  import alp_pkg::*, alp_cfg_pkg::*;
#(
  parameter  int unsigned INPUTS = THREADS_PER_QUAD,
  parameter  int unsigned CREDITS = 2,
  localparam int unsigned IDX_W  = (INPUTS > 1) ? $clog2(INPUTS) : 1,
  localparam int unsigned CREDIT_W = $clog2(CREDITS + 1)
) (
  input logic i_clk,
  input logic i_rst_n,

  // requesters of this group that address this target
  input  logic  [INPUTS-1:0] i_valid,
  input  creq_t [INPUTS-1:0] i_req,
  output logic  [INPUTS-1:0] o_ready,
  input  logic  [INPUTS-1:0] i_kill,

  // toward the target buffer
  output logic  o_valid,
  output creq_t o_req,
  input  logic  i_credit
);

  logic [INPUTS-1:0] gnt;
  logic [IDX_W-1:0] gnt_idx;
  logic any_req;
  logic take;

  logic valid_r;
  logic fresh_r;
  logic [IDX_W-1:0] owner_r;
  creq_t req_r;
  logic [CREDIT_W-1:0] credit_r;

  logic [2**IDX_W-1:0] kill_pad;
  logic credit_avail;
  logic killed;
  logic send;
  logic free;

  // padded to a power of two, so that every index value reads a defined bit
  always_comb begin
    kill_pad = '0;
    kill_pad[INPUTS-1:0] = i_kill;
  end

  // a kill reaches the register only in its first cycle, while the request is fresh
  assign killed = valid_r && fresh_r && kill_pad[owner_r];
  assign credit_avail = (credit_r != '0) || i_credit;
  assign send = valid_r && credit_avail && !killed;
  assign free = !valid_r || send || killed;
  assign take = free && any_req && i_rst_n;

  alp_rr_arb #(
    .N(INPUTS)
  ) u_arb (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_req(i_valid),
    .i_advance(take),
    .o_gnt(gnt),
    .o_gnt_idx(gnt_idx),
    .o_valid(any_req)
  );

  assign o_ready = take ? gnt : '0;
  assign o_valid = send;
  assign o_req   = req_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r  <= 1'b0;
      fresh_r  <= 1'b0;
      owner_r  <= '0;
      credit_r <= CREDIT_W'(CREDITS);
    end else begin
      credit_r <= credit_r + CREDIT_W'(i_credit) - CREDIT_W'(send);
      if (take) begin
        valid_r <= 1'b1;
        fresh_r <= 1'b1;
        owner_r <= gnt_idx;
      end else begin
        fresh_r <= 1'b0;
        if (send || killed) begin
          valid_r <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (take) begin
      for (int i = 0; i < INPUTS; i++) begin
        if (gnt[i]) begin
          req_r <= i_req[i];
        end
      end
    end
  end

  a_credit_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    32'(credit_r) + 32'(i_credit) <= CREDITS);
  a_send_credit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) send |-> credit_avail);
  a_ready_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_ready));
  a_ready_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_ready & ~i_valid) == '0);
  a_no_overwrite :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take |-> free);
  a_held_until_sent :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    valid_r && !send && !killed |=> valid_r && $stable(
      req_r
  ) && !fresh_r);
  a_sent_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) send && !take |=> !valid_r);
  a_kill_fresh_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) killed |-> fresh_r);

endmodule
