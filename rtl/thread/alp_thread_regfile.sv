module alp_thread_regfile
  import alp_pkg::*;
#(
  parameter bit ZERO_REG = 1'b1,
  parameter int unsigned READ_PORTS = 2
) (
  input logic i_clk,
  input logic i_rst_n,

  input  logic [READ_PORTS-1:0][     4:0] i_raddr,
  output logic [READ_PORTS-1:0][XLEN-1:0] o_rdata,
  output logic [READ_PORTS-1:0]           o_rpoison,

  // port 0 in-order retire, port 1 late results
  input logic [1:0]           i_we,
  input logic [1:0][     4:0] i_waddr,
  input logic [1:0][XLEN-1:0] i_wdata,
  input logic [1:0]           i_wpoison
);

  localparam int unsigned REGS = 32;

  logic [REGS-1:0][XLEN-1:0] data_r;
  logic [REGS-1:0] poison_r;
  logic [1:0] write;

  // register 0 of the integer file reads zero and is never poisoned
  always_comb begin
    for (int p = 0; p < 2; p++) begin
      write[p] = i_we[p] && !(ZERO_REG && (i_waddr[p] == 5'd0));
    end
  end

  always_ff @(posedge i_clk) begin
    for (int p = 0; p < 2; p++) begin
      if (write[p]) begin
        data_r[i_waddr[p]] <= i_wdata[p];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      poison_r <= '0;
    end else begin
      for (int p = 0; p < 2; p++) begin
        if (write[p]) begin
          poison_r[i_waddr[p]] <= i_wpoison[p];
        end
      end
    end
  end

  // Reads see the in-order writes of the same cycle. A late result written through port 1
  // is still marked in the scoreboard in that cycle, so its readers take it from the slot
  // and the load answer stays off the read path.
  always_comb begin
    for (int r = 0; r < READ_PORTS; r++) begin
      if (ZERO_REG && (i_raddr[r] == 5'd0)) begin
        o_rdata[r]   = '0;
        o_rpoison[r] = 1'b0;
      end else if (write[0] && (i_waddr[0] == i_raddr[r])) begin
        o_rdata[r]   = i_wdata[0];
        o_rpoison[r] = i_wpoison[0];
      end else begin
        o_rdata[r]   = data_r[i_raddr[r]];
        o_rpoison[r] = poison_r[i_raddr[r]];
      end
    end
  end

  // the two ports never write one register in the same cycle
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   !(write[0] && write[1] && (i_waddr[0] == i_waddr[1])));

endmodule
