-f dv/macro_models.f
-f rtl/hfg_formal.f
-f dv/checkers.f
+incdir+dv/tb
dv/models/hfg_olt_model.sv
dv/tb/tb_if.sv
dv/tb/tb_pkg.sv
dv/tb/tb_top.sv
