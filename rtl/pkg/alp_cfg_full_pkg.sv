// both builds declare one package name, so the file name differs from it by design
// verilator lint_off DECLFILENAME
package alp_cfg_pkg;
  // verilator lint_on DECLFILENAME

  localparam int unsigned NUM_QUADS = 8;
  localparam int unsigned NUM_SLICES = 8;
  localparam int unsigned NUM_BANKS = 8;

  // 32-byte rows per bank (256 KB)
  localparam int unsigned BANK_ROWS = 8192;

endpackage
