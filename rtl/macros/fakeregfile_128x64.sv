// simulation model of the ASAP7 1R1W register-file macro, never synthesized
module fakeregfile_128x64 (
  input  logic          rclk,
  input  logic          ren_in,
  input  logic [6:0]   raddr_in,
  output logic [63:0]  rdata_out,
  input  logic          wclk,
  input  logic          wen_in,
  input  logic [6:0]   waddr_in,
  input  logic [63:0]  wdata_in,
  input  logic [63:0]  wmask_in
);

  logic [63:0] mem[128];

`ifndef SYNTHESIS
  // power-up contents are random, as in silicon
  initial begin
    for (int i = 0; i < 128; i++) begin
      mem[i] = 64'({
        $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom
      });
    end
  end
`endif

  // a read in the cycle of a write to the same row returns the old contents
  always @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= mem[raddr_in];
    end
  end

  always @(posedge wclk) begin
    if (wen_in) begin
      mem[waddr_in] <= (wdata_in & wmask_in) | (mem[waddr_in] & ~wmask_in);
    end
  end

endmodule
