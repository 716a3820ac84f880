// Build sizes, small build
package hfg_build_pkg;

  localparam int unsigned NUM_ETH_PORTS = 4;
  localparam int unsigned NUM_CELLS = 1024;
  localparam int unsigned NUM_FLOWS = 64;
  localparam int unsigned NUM_WINDOWS = 32;
  localparam int unsigned NUM_PON_PATTERNS = 8;

endpackage
