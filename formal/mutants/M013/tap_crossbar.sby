[options]
mode prove
depth 1
multiclock off

[engines]
smtbmc bitwuzla

[script]
read_slang --top hfg_miter_tap_crossbar hfg_build_pkg.sv hfg_pkg.sv hfg_tap_crossbar.sv hfg_tap_crossbar_mutant.sv hfg_miter_tap_crossbar.sv
prep -top hfg_miter_tap_crossbar
memory_map
opt -fast

[files]
rtl/build/formal/hfg_build_pkg.sv
rtl/pkg/hfg_pkg.sv
rtl/buffer/hfg_tap_crossbar.sv
hfg_tap_crossbar_mutant.sv mutant/rtl/buffer/hfg_tap_crossbar.sv
formal/mutants/M013/hfg_miter_tap_crossbar.sv
