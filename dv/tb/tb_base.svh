// Testbench base types, log and CRC

// Model time in units of 2^-40 ns, never wrapped
typedef bit [127:0] tb_time_t;
localparam int unsigned TB_TIME_FRAC = 40;
localparam tb_time_t TB_NS = tb_time_t'(1) << TB_TIME_FRAC;

// Frame outcomes
typedef enum int {
  DROP_NONE,
  DROP_LOOKUP_MISS,
  DROP_FLOW,
  DROP_DISABLED,
  DROP_RESERVE,
  DROP_FCS,
  DROP_RUNT,
  DROP_OVERSIZE,
  DROP_NO_CELL,
  DROP_OVERFLOW,
  DROP_QUEUE_FULL,
  DROP_NO_GAP,
  DROP_CT_BAD_TAIL,
  DROP_ADMIT,
  DROP_LATE,
  DROP_RESET,
  DROP_TAP_FAULT,
  DROP_REASONS
} tb_drop_e;

// Cut-through expectation of one frame
typedef enum int {
  CT_NEVER,
  CT_MUST,
  CT_EITHER
} tb_ct_e;

// Error count and log
class tb_log;
  static int errors = 0;
  static int warnings = 0;
  static int error_limit = 30;
  static string test_name = "";

  // A check of the checks provokes errors on purpose
  static bit expecting = 0;

  static function void error(string message);
    errors++;
    if (expecting) begin
      $display("[%0t] provoked: %s", $time, message);
      return;
    end
    $display("[%0t] ERROR %s", $time, message);
    if (errors >= error_limit) $fatal(1, "%s: stopped after %0d errors", test_name, errors);
  endfunction

  static function void warning(string message);
    warnings++;
    $display("[%0t] WARNING %s", $time, message);
  endfunction

  static function void info(string message);
    $display("[%0t] %s", $time, message);
  endfunction
endclass

// Ethernet CRC-32, reflected, bit by bit from the polynomial
class tb_crc;
  static bit [31:0] table_[256];
  static bit table_ready = 0;

  static function void build();
    bit [31:0] value;
    for (int i = 0; i < 256; i++) begin
      value = i;
      for (int b = 0; b < 8; b++) value = value[0] ? ((value >> 1) ^ 32'hEDB8_8320) : (value >> 1);
      table_[i] = value;
    end
    table_ready = 1;
  endfunction

  // Return the CRC of bytes [first, first + count)
  static function bit [31:0] crc(const ref byte unsigned data[$], input int first, input int count);
    bit [31:0] state = 32'hFFFF_FFFF;
    if (!table_ready) build();
    for (int i = first; i < first + count; i++) state = (state >> 8) ^ table_[(state ^ data[i]) & 8'hFF];
    return ~state;
  endfunction
endclass
