`verilator_config

// The shared package holds constants for every unit and both builds, and each build uses a subset
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/hfg_pkg.sv"

// Macro columns past WIDTH are padding, so their read bits are left unused
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/hfg_ram_*.sv" -match "*read_data_padded*"
