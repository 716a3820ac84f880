# Highlander-FHGW timing constraints

# Times are in ps and loads in fF, the units of the ASAP7 cell libraries.

# Core clock, 425 MHz
set clock_period 2353
create_clock -name clk -period $clock_period [get_ports clk]

# The logic beyond every port runs on a tree like this one, so the port delays
# count from a virtual clock that stands for the clock at the far registers.
# Layout gives it the latency of this tree.
create_clock -name clk_io -period $clock_period

# Every port but the clock, the reset included
set reset_port [get_ports rst_n]
set port_inputs [all_inputs -no_clocks]
set port_outputs [all_outputs]

# Interface budget. The logic outside the block may take up to 30% of the
# period before an input and after an output (706 ps). The minimum delays are
# 0 ps, so the block alone keeps hold at every port. The reset of a unit comes
# from the last flop of the reset synchronizer, a register on the same tree, so
# it takes the same budget as any other input.
set port_budget_max [expr {round(0.30 * $clock_period)}]
set port_budget_min 0
set_input_delay -clock clk_io -max $port_budget_max $port_inputs
set_input_delay -clock clk_io -min $port_budget_min $port_inputs
set_output_delay -clock clk_io -max $port_budget_max $port_outputs
set_output_delay -clock clk_io -min $port_budget_min $port_outputs

# Port electrical environment
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $port_inputs
set_load 4 $port_outputs

# Designs whose rst_n is the raw reset pin. Synthesis answers current_design
# with an object and layout with the name itself, which begins with hfg_.
set raw_reset_designs {hfg_top hfg_reset_sync}
set design_name [current_design]
if {![string match hfg_* $design_name]} {
  set design_name [get_name $design_name]
}

# The raw reset pin is asserted and released asynchronously, and only the
# synchronizer reads it, so no path from it has to meet the clock. Elsewhere
# rst_n is timed as a synchronous input, with recovery and removal at every
# asynchronously reset register. The pin keeps its port delays all the same,
# so every port has a minimum and a maximum.
if {$design_name in $raw_reset_designs} {
  set_false_path -from $reset_port
}
