[options]
mode prove
depth 1
multiclock off

[engines]
smtbmc bitwuzla

[script]
read_slang --top hfg_miter_time_scale hfg_build_pkg.sv hfg_pkg.sv hfg_time_pkg.sv hfg_time_scale.sv hfg_time_scale_mutant.sv hfg_miter_time_scale.sv
prep -top hfg_miter_time_scale
memory_map
opt -fast

[files]
rtl/build/formal/hfg_build_pkg.sv
rtl/pkg/hfg_pkg.sv
rtl/time/hfg_time_pkg.sv
rtl/time/hfg_time_scale.sv
hfg_time_scale_mutant.sv mutant/rtl/time/hfg_time_scale.sv
formal/mutants/M008/hfg_miter_time_scale.sv
