rtl/common/hfg_reset_sync.sv
dv/checkers/hfg_reset_sync_checker.sv
dv/unit/common/hfg_reset_sync_tb.sv
