`verilator_config

// The shared package holds constants for every unit and both builds, and each build uses a subset
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/hfg_pkg.sv"

// Macro columns past WIDTH are padding, so their read bits are left unused
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/hfg_ram_*.sv" -match "*read_data_padded*"

// The synchronizer's output is the asynchronous reset of the whole block, so its flops feed an async clear by design
lint_off -rule SYNCASYNCNET -file "*rtl/common/hfg_reset_sync.sv" -match "*stages_q*"
