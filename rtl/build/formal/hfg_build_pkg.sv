// Build sizes, formal build
package hfg_build_pkg;

  localparam int unsigned NUM_ETH_PORTS = 1;
  localparam int unsigned NUM_CELLS = 16;
  localparam int unsigned NUM_FLOWS = 4;
  localparam int unsigned NUM_WINDOWS = 4;
  localparam int unsigned NUM_PON_PATTERNS = 1;

endpackage
