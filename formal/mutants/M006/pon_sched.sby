[options]
mode prove
depth 1
multiclock off

[engines]
smtbmc bitwuzla

[script]
read_slang --top hfg_miter_pon_sched hfg_build_pkg.sv hfg_pkg.sv hfg_pon_pkg.sv hfg_pon_commit.sv hfg_pon_table.sv hfg_pon_issue.sv hfg_pon_sched.sv hfg_pon_sched_mutant.sv hfg_miter_pon_sched.sv
prep -top hfg_miter_pon_sched
memory_map
opt -fast

[files]
rtl/build/formal/hfg_build_pkg.sv
rtl/pkg/hfg_pkg.sv
rtl/pon/hfg_pon_pkg.sv
rtl/pon/hfg_pon_commit.sv
rtl/pon/hfg_pon_table.sv
rtl/pon/hfg_pon_issue.sv
rtl/pon/hfg_pon_sched.sv
hfg_pon_sched_mutant.sv mutant/rtl/pon/hfg_pon_sched.sv
formal/mutants/M006/hfg_miter_pon_sched.sv
