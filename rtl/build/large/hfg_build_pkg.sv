// Build sizes, large build
package hfg_build_pkg;

  localparam int unsigned NUM_ETH_PORTS = 8;
  localparam int unsigned NUM_CELLS = 2048;
  localparam int unsigned NUM_FLOWS = 256;
  localparam int unsigned NUM_WINDOWS = 64;
  localparam int unsigned NUM_PON_PATTERNS = 16;

endpackage
