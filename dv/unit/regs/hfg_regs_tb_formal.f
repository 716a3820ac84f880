rtl/build/formal/hfg_build_pkg.sv
rtl/pkg/hfg_pkg.sv
rtl/pon/hfg_pon_pkg.sv
rtl/booker/hfg_booker_pkg.sv
rtl/time/hfg_time_pkg.sv
rtl/regs/hfg_regs_pkg.sv
rtl/time/hfg_time_product.sv
rtl/time/hfg_time_byte_scale.sv
rtl/time/hfg_time_scale.sv
rtl/time/hfg_time_convert.sv
rtl/time/hfg_time_convert_arbiter.sv
rtl/time/hfg_time_base.sv
rtl/regs/hfg_stats_counter.sv
rtl/regs/hfg_stats.sv
rtl/regs/hfg_regs_time.sv
rtl/regs/hfg_regs_pon.sv
rtl/regs/hfg_regs_window.sv
rtl/regs/hfg_regs.sv
dv/checkers/hfg_regs_checker.sv
dv/checkers/hfg_time_base_checker.sv
dv/checkers/hfg_stats_checker.sv
dv/checkers/hfg_regs_bind.sv
dv/checkers/hfg_time_base_bind.sv
dv/checkers/hfg_stats_bind.sv
dv/unit/regs/hfg_regs_header.c
dv/unit/regs/hfg_regs_tb.sv
