module alp_pmp
  import alp_pkg::*;
(
  input  logic [7:0][7:0]  i_cfg,
  input  logic [7:0][29:0] i_addr,
  input  logic             i_priv_m,
  // one word address decides, as accesses never cross a 32-byte grain
  // verilator lint_off UNUSEDSIGNAL
  input  logic [31:0]      i_access_addr,
  // verilator lint_on UNUSEDSIGNAL
  input  logic             i_read,
  input  logic             i_write,
  input  logic             i_exec,
  output logic             o_fault
);

  localparam int unsigned ENTRIES = 8;
  localparam int unsigned PMP_ADDR_W = 30;

  // 32-byte granularity: region bounds are multiples of 8 words
  localparam int unsigned GRAIN_LSB = 3;

  localparam int unsigned CFG_R = 0;
  localparam int unsigned CFG_W = 1;
  localparam int unsigned CFG_X = 2;
  localparam int unsigned CFG_A_LSB = 3;
  localparam int unsigned CFG_L = 7;

  localparam logic [1:0] A_TOR = 2'b01;
  localparam logic [1:0] A_NAPOT = 2'b11;

  logic [PMP_ADDR_W-1:0] word_addr;
  logic [ENTRIES-1:0] match;
  logic [ENTRIES-1:0] allow;

  assign word_addr = i_access_addr[31:2];

  // top of range: lower bound from the entry below, 0 for entry 0
  logic [ENTRIES-1:0][PMP_ADDR_W-1:GRAIN_LSB] lower;

  always_comb begin
    lower[0] = '0;
    for (int i = 1; i < ENTRIES; i++) begin
      lower[i] = i_addr[i-1][PMP_ADDR_W-1:GRAIN_LSB];
    end
  end

  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      logic [1:0] mode;
      logic [PMP_ADDR_W-1:0] care;
      logic tor_hit;
      logic napot_hit;
      logic perm_ok;

      mode = i_cfg[i][CFG_A_LSB+:2];

      tor_hit = (word_addr[PMP_ADDR_W-1:GRAIN_LSB] >= lower[i])
             && (word_addr[PMP_ADDR_W-1:GRAIN_LSB] < i_addr[i][PMP_ADDR_W-1:GRAIN_LSB]);

      // Naturally aligned power of two: the trailing ones and the zero above them are don't-care.
      // The increment marks exactly those bits and lets synthesis build a carry network in place
      // of a chain of single bits.
      care = ~(i_addr[i] ^ (i_addr[i] + 1'b1));
      napot_hit = ((word_addr ^ i_addr[i]) & care) == '0;

      match[i] = ((mode == A_TOR) && tor_hit) || ((mode == A_NAPOT) && napot_hit);

      perm_ok = !(i_read && !i_cfg[i][CFG_R])
             && !(i_write && !i_cfg[i][CFG_W])
             && !(i_exec && !i_cfg[i][CFG_X]);
      allow[i] = (i_priv_m && !i_cfg[i][CFG_L]) || perm_ok;
    end
  end

  // lowest matching entry decides
  always_comb begin
    o_fault = !i_priv_m;
    for (int i = ENTRIES - 1; i >= 0; i--) begin
      if (match[i]) begin
        o_fault = !allow[i];
      end
    end
  end

endmodule
