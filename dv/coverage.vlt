`verilator_config

// Coverage exclusions, each with its reason. An exclusion by line numbers ends with a comment
// that quotes its first line, and make coverage fails when that line no longer holds the quote.

// Measure the RTL only: testbenches, checkers and RAM macro models are not shipped
coverage_off -file "*dv/*"

// Constant functions that choose the RAM macro, which run only at elaboration
coverage_off -file "*rtl/common/hfg_ram_sp.sv" -lines 25-74  // function automatic int unsigned macro_depth

// Defaults of state machines whose case names every state. The state register takes only named
// states, so a default is reached only through a fault.
coverage_off -file "*rtl/buffer/hfg_cell_reader.sv" -lines 261  // default: walk_state_d = WALK_IDLE;
coverage_off -file "*rtl/classifier/hfg_flow_table.sv" -lines 240-242  // default: begin
coverage_off -file "*rtl/launcher/hfg_launch_port.sv" -lines 312  // default: tap_state_q <= TAP_IDLE;
coverage_off -file "*rtl/launcher/hfg_launch_port.sv" -lines 540  // default: frame_state_d = FRAME_WAIT;
coverage_off -file "*rtl/pon/hfg_pon_commit.sv" -lines 119-121  // default: begin
coverage_off -file "*rtl/regs/hfg_regs_window.sv" -lines 170-172  // default: begin
coverage_off -file "*rtl/time/hfg_time_convert.sv" -lines 119-121  // default: begin
coverage_off -file "*rtl/time/hfg_time_scale.sv" -lines 154-156  // default: begin
