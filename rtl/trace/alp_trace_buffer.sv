module alp_trace_buffer
  import alp_pkg::*;
#(
  parameter int unsigned ROWS = TRACE_ROWS,
  localparam int unsigned PTR_W = $clog2(ROWS * TRACE_ROW_RECORDS)
) (
  input logic i_clk,
  input logic i_rst_n,

  // records from the cluster merge, one a cycle, always taken
  input logic     i_valid,
  input trc_rec_t i_rec,

  // trace start, last partial row, tracing active
  input  logic             i_start,
  input  logic             i_flush,
  input  logic             i_active,
  output logic [PTR_W-1:0] o_wptr,
  output logic             o_wrapped,
  output logic             o_write_busy,

  // record at the read pointer, while tracing is not active
  input  logic [PTR_W-1:0] i_rptr,
  output logic [     63:0] o_data,
  output logic             o_data_valid,
  output logic [PTR_W-1:0] o_data_ptr
);

  localparam int unsigned ROW_ADDR_W = PTR_W - 2;
  localparam int unsigned ROW_BITS = TRACE_ROW_RECORDS * 64;

  logic [PTR_W-1:0] wptr_r;
  logic wrapped_r;
  logic [TRACE_ROW_RECORDS-1:0][63:0] row_r;
  logic write_r;
  logic [ROW_ADDR_W-1:0] write_row_r;
  logic [PTR_W-1:0] rptr_r;
  logic fetch_r;
  logic [ROW_ADDR_W-1:0] fetch_row_r;
  logic row_valid_r;
  logic [ROW_ADDR_W-1:0] row_addr_r;
  logic [63:0] data_r;
  logic data_valid_r;
  logic [PTR_W-1:0] data_ptr_r;

  logic [1:0] slot;
  logic [ROW_ADDR_W-1:0] wrow;
  logic [ROW_ADDR_W-1:0] rrow;
  logic row_hit;
  logic fetch;
  logic ram_ce;
  logic [ROW_ADDR_W-1:0] ram_addr;
  logic [ROW_BITS-1:0] ram_rdata;

  assign slot = wptr_r[1:0];
  assign wrow = wptr_r[PTR_W-1:2];
  assign rrow = rptr_r[PTR_W-1:2];

  // write pointer and the rows written
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wptr_r <= '0;
      wrapped_r <= 1'b0;
      write_r <= 1'b0;
      write_row_r <= '0;
    end else begin
      write_r <= 1'b0;
      if (i_start) begin
        wptr_r <= '0;
        wrapped_r <= 1'b0;
      end else if (i_valid) begin
        wptr_r <= wptr_r + 1'b1;
        if (wptr_r == '1) begin
          wrapped_r <= 1'b1;
        end
        if (slot == 2'd3) begin
          write_r <= 1'b1;
          write_row_r <= wrow;
        end
      end else if (i_flush && slot != 2'd0) begin
        write_r <= 1'b1;
        write_row_r <= wrow;
      end
    end
  end

  // A row is packed here while tracing and holds the row read while not. The macro writes the
  // row in the cycle after its last record, while the first record of the next row arrives,
  // and it samples the old contents at that edge. The unused records of the last row read 0.
  always_ff @(posedge i_clk) begin
    if (i_active) begin
      if (i_valid) begin
        row_r[slot] <= i_rec;
        if (slot == 2'd0) begin
          for (int r = 1; r < TRACE_ROW_RECORDS; r++) begin
            row_r[r] <= '0;
          end
        end
      end
    end else if (fetch_r) begin
      row_r <= ram_rdata;
    end
  end

  // reads, only while tracing is not active
  assign row_hit = row_valid_r && (row_addr_r == rrow);
  assign fetch = !i_active && !write_r && !fetch_r && !row_hit;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rptr_r <= '0;
      fetch_r <= 1'b0;
      fetch_row_r <= '0;
      row_valid_r <= 1'b0;
      row_addr_r <= '0;
      data_valid_r <= 1'b0;
      data_ptr_r <= '0;
    end else begin
      rptr_r <= i_rptr;
      fetch_r <= fetch;
      if (fetch) begin
        fetch_row_r <= rrow;
      end
      if (i_active) begin
        row_valid_r <= 1'b0;
      end else if (fetch_r) begin
        row_valid_r <= 1'b1;
        row_addr_r <= fetch_row_r;
      end
      data_valid_r <= !i_active && row_hit;
      data_ptr_r <= rptr_r;
    end
  end

  always_ff @(posedge i_clk) begin
    data_r <= row_r[rptr_r[1:0]];
  end

  // one single-port macro
  assign ram_ce = write_r || fetch;
  assign ram_addr = write_r ? write_row_r : rrow;

  alp_ram_sp #(
    .DEPTH(ROWS),
    .WIDTH(ROW_BITS)
  ) u_ram (
    .i_clk(i_clk),
    .i_ce(ram_ce),
    .i_we(write_r),
    .i_addr(ram_addr),
    .i_wdata(row_r),
    .o_rdata(ram_rdata)
  );

  assign o_wptr = wptr_r;
  assign o_wrapped = wrapped_r;
  assign o_write_busy = write_r;
  assign o_data = data_r;
  assign o_data_valid = data_valid_r;
  assign o_data_ptr = data_ptr_r;

  a_no_record_while_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> i_active);
  a_read_write_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fetch_r |-> !write_r);
  a_flush_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_flush |-> !i_valid && !write_r);
  a_write_while_active :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) write_r |-> i_active);

endmodule
