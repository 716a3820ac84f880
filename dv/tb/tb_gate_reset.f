-f dv/macro_models.f
dv/tb/tb_reset_x.sv
