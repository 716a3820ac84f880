[options]
mode prove
depth 1
multiclock off

[engines]
smtbmc bitwuzla

[script]
read_slang --top hfg_miter_launch_queue hfg_build_pkg.sv hfg_pkg.sv hfg_launch_pkg.sv hfg_launch_queue.sv hfg_launch_queue_mutant.sv hfg_miter_launch_queue.sv
prep -top hfg_miter_launch_queue
memory_map
opt -fast

[files]
rtl/build/formal/hfg_build_pkg.sv
rtl/pkg/hfg_pkg.sv
rtl/launcher/hfg_launch_pkg.sv
rtl/launcher/hfg_launch_queue.sv
hfg_launch_queue_mutant.sv mutant/rtl/launcher/hfg_launch_queue.sv
formal/mutants/M028/hfg_miter_launch_queue.sv
