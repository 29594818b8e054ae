module alp_fifo_formal #(
    parameter  int unsigned WIDTH = 4,
    parameter  int unsigned DEPTH = 3,
    localparam int unsigned CNT_W = $clog2(DEPTH + 1)
) (
    input logic             i_clk,
    input logic             i_rst_n,
    input logic             i_valid,
    input logic [WIDTH-1:0] i_data,
    input logic             i_ready
);

  logic             o_ready;
  logic             o_valid;
  logic [WIDTH-1:0] o_data;
  logic [CNT_W-1:0] o_count;

  alp_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_valid),
      .o_ready(o_ready),
      .i_data (i_data),
      .o_valid(o_valid),
      .i_ready(i_ready),
      .o_data (o_data),
      .o_count(o_count)
  );

  // start in reset
  logic reset_seen_r = 1'b0;

  always_ff @(posedge i_clk) begin
    reset_seen_r <= reset_seen_r || !i_rst_n;
  end

  always_comb begin
    if (!reset_seen_r) begin
      assume (!i_rst_n);
    end
  end

  // reference queue, head at entry 0
  logic [DEPTH-1:0][WIDTH-1:0] queue_r;
  logic [CNT_W-1:0] size_r;
  logic ref_push;
  logic ref_pop;

  assign ref_push = i_valid && (size_r != CNT_W'(DEPTH));
  assign ref_pop  = i_ready && (size_r != '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      size_r <= '0;
    end else begin
      size_r <= size_r + CNT_W'(ref_push) - CNT_W'(ref_pop);
      for (int i = 0; i < DEPTH; i++) begin
        if (ref_pop) begin
          queue_r[i] <= (i + 1 < DEPTH) ? queue_r[i+1] : queue_r[i];
        end
        if (ref_push && (CNT_W'(i) == size_r - CNT_W'(ref_pop))) begin
          queue_r[i] <= i_data;
        end
      end
    end
  end

  logic checking;
  assign checking = reset_seen_r;

  a_count :
  assert property (@(posedge i_clk) !checking || (o_count == size_r));
  a_valid :
  assert property (@(posedge i_clk) !checking || (o_valid == (size_r != '0)));
  a_ready :
  assert property (@(posedge i_clk) !checking || (o_ready == (size_r != CNT_W'(DEPTH))));
  a_order :
  assert property (@(posedge i_clk) !checking || !o_valid || (o_data == queue_r[0]));

  c_full :
  cover property (@(posedge i_clk) checking && i_rst_n && !o_ready && i_ready);

endmodule
