`verilator_config

// Coverage exclusions, each with its reason

// Measure the RTL only: testbenches, checkers and RAM macro models are not shipped
coverage_off -file "*dv/*"
