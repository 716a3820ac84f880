rtl/build/small/hfg_build_pkg.sv
rtl/pkg/hfg_pkg.sv
rtl/common/hfg_fifo.sv
rtl/common/hfg_ram_sp.sv
-f dv/macro_models.f
rtl/booker/hfg_booker_pkg.sv
rtl/booker/hfg_ram_queue.sv
rtl/booker/hfg_queue_age.sv
rtl/booker/hfg_window_table.sv
rtl/booker/hfg_window_tracker.sv
rtl/booker/hfg_window_check.sv
rtl/booker/hfg_calendar.sv
rtl/booker/hfg_booker.sv
dv/checkers/hfg_fifo_checker.sv
dv/checkers/hfg_ram_queue_checker.sv
dv/checkers/hfg_ram_sp_checker.sv
dv/checkers/hfg_booker_checker.sv
dv/checkers/hfg_booker_calendar_checker.sv
dv/checkers/hfg_booker_table_checker.sv
dv/checkers/hfg_booker_tracker_checker.sv
dv/unit/booker/hfg_booker_tb.sv
