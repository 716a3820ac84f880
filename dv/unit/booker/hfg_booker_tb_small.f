rtl/build/small/hfg_build_pkg.sv
rtl/pkg/hfg_pkg.sv
rtl/common/hfg_fifo.sv
rtl/booker/hfg_booker_pkg.sv
rtl/booker/hfg_calendar.sv
rtl/booker/hfg_booker.sv
dv/checkers/hfg_fifo_checker.sv
dv/checkers/hfg_booker_checker.sv
dv/checkers/hfg_booker_calendar_checker.sv
dv/unit/booker/hfg_booker_tb.sv
