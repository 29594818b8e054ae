module alp_slice_rq
  import alp_pkg::*;
#(
  parameter  int unsigned DEPTH = 4,
  parameter  int unsigned KEY_W = 17,
  localparam int unsigned PTR_W = $clog2(DEPTH),
  localparam int unsigned CNT_W = $clog2(DEPTH + 1)
) (
  input logic i_clk,
  input logic i_rst_n,

  input logic              i_push,
  input creq_t             i_push_req,
  input logic  [KEY_W-1:0] i_push_key,
  input logic              i_push_missed,
  input logic              i_pop,

  // the head's retry missed again
  input logic i_head_missed,

  // entries from the head whose retries are in flight
  input logic [CNT_W-1:0] i_ahead,

  // an older request of this line is waiting
  input  logic [KEY_W-1:0] i_key,
  output logic             o_match,

  output logic              o_valid,
  output logic  [PTR_W-1:0] o_head_idx,
  output creq_t             o_next,
  output logic              o_next_missed,
  output logic  [PTR_W-1:0] o_next_idx,
  output logic  [CNT_W-1:0] o_count
);

  creq_t [DEPTH-1:0] req_r;
  logic [DEPTH-1:0][KEY_W-1:0] key_r;
  logic [DEPTH-1:0] missed_r;
  logic [DEPTH-1:0] used_r;
  logic [PTR_W-1:0] head_r;
  logic [CNT_W-1:0] count_r;
  logic [PTR_W-1:0] tail;
  logic [PTR_W-1:0] next;

  assign tail = head_r + PTR_W'(count_r);
  assign next = head_r + PTR_W'(i_ahead);
  assign o_valid = (count_r != '0);
  assign o_head_idx = head_r;
  assign o_next = req_r[next];
  assign o_next_missed = missed_r[next];
  assign o_next_idx = next;
  assign o_count = count_r;

  always_comb begin
    o_match = 1'b0;
    for (int i = 0; i < DEPTH; i++) begin
      if (used_r[i] && (key_r[i] == i_key)) begin
        o_match = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      used_r  <= '0;
      head_r  <= '0;
      count_r <= '0;
    end else begin
      if (i_push) begin
        used_r[tail] <= 1'b1;
      end
      if (i_pop) begin
        used_r[head_r] <= 1'b0;
        head_r <= head_r + 1'b1;
      end
      if (i_push && !i_pop) begin
        count_r <= count_r + 1'b1;
      end else if (i_pop && !i_push) begin
        count_r <= count_r - 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_head_missed) begin
      missed_r[head_r] <= 1'b1;
    end
    if (i_push) begin
      req_r[tail] <= i_push_req;
      key_r[tail] <= i_push_key;
      missed_r[tail] <= i_push_missed;
    end
  end

  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_push |-> (count_r != CNT_W'(DEPTH)) || i_pop);
  a_pop_nonempty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> o_valid);
  a_ahead_queued :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_ahead <= count_r);
  a_mark_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_head_missed |-> o_valid && !i_pop);

endmodule
