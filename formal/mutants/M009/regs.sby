[options]
mode prove
depth 1
multiclock off

[engines]
smtbmc bitwuzla

[script]
read_slang --top hfg_miter_regs hfg_build_pkg.sv hfg_pkg.sv hfg_pon_pkg.sv hfg_booker_pkg.sv hfg_time_pkg.sv hfg_regs_pkg.sv hfg_regs_time.sv hfg_regs_pon.sv hfg_regs_window.sv hfg_regs.sv hfg_regs_window_mutant.sv hfg_regs_mutant.sv hfg_miter_regs.sv
prep -top hfg_miter_regs
memory_map
opt -fast

[files]
rtl/build/formal/hfg_build_pkg.sv
rtl/pkg/hfg_pkg.sv
rtl/pon/hfg_pon_pkg.sv
rtl/booker/hfg_booker_pkg.sv
rtl/time/hfg_time_pkg.sv
rtl/regs/hfg_regs_pkg.sv
rtl/regs/hfg_regs_time.sv
rtl/regs/hfg_regs_pon.sv
rtl/regs/hfg_regs_window.sv
rtl/regs/hfg_regs.sv
hfg_regs_window_mutant.sv mutant/rtl/regs/hfg_regs_window.sv
hfg_regs_mutant.sv mutant/rtl/regs/hfg_regs.sv
formal/mutants/M009/hfg_miter_regs.sv
