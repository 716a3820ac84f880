rtl/build/formal/hfg_build_pkg.sv
rtl/pkg/hfg_pkg.sv
rtl/pon/hfg_pon_pkg.sv
rtl/pon/hfg_pon_commit.sv
rtl/pon/hfg_pon_table.sv
rtl/pon/hfg_pon_issue.sv
rtl/pon/hfg_pon_sched.sv
dv/checkers/hfg_pon_sched_checker.sv
dv/checkers/hfg_pon_sched_order_checker.sv
dv/checkers/hfg_pon_sched_bind.sv
dv/models/hfg_olt_model.sv
dv/unit/pon/hfg_pon_tb.sv
