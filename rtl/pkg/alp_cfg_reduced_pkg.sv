// both builds declare one package name, so the file name differs from it by design
// verilator lint_off DECLFILENAME
package alp_cfg_pkg;
  // verilator lint_on DECLFILENAME

  localparam int unsigned NUM_QUADS = 2;
  localparam int unsigned NUM_SLICES = 2;
  localparam int unsigned NUM_BANKS = 2;

  // 32-byte rows per bank (16 KB)
  localparam int unsigned BANK_ROWS = 512;

endpackage
