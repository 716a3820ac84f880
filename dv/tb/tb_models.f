rtl/build/large/hfg_build_pkg.sv
rtl/pkg/hfg_pkg.sv
+incdir+dv/tb
dv/tb/tb_if.sv
dv/tb/tb_pkg.sv
dv/tb/tb_models.sv
