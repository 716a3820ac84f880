+define+TB_NETLIST
-f dv/macro_models.f
+incdir+dv/tb
dv/models/hfg_olt_model.sv
dv/tb/tb_if.sv
dv/tb/tb_pkg.sv
dv/tb/tb_top.sv
