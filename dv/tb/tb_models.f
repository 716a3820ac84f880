rtl/build/large/hfg_build_pkg.sv
rtl/pkg/hfg_pkg.sv
rtl/pon/hfg_pon_pkg.sv
rtl/time/hfg_time_pkg.sv
rtl/regs/hfg_regs_pkg.sv
+incdir+dv/tb
dv/tb/tb_if.sv
dv/tb/tb_pkg.sv
dv/tb/tb_models.sv
