rtl/build/small/hfg_build_pkg.sv
rtl/pkg/hfg_pkg.sv
rtl/common/hfg_ram_sp.sv
-f dv/macro_models.f
rtl/booker/hfg_booker_pkg.sv
rtl/booker/hfg_window_table.sv
rtl/booker/hfg_window_tracker.sv
dv/checkers/hfg_ram_sp_checker.sv
dv/checkers/hfg_booker_table_checker.sv
dv/checkers/hfg_booker_tracker_checker.sv
dv/unit/windows/hfg_windows_tb.sv
