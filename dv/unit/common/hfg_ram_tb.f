-f dv/macro_models.f
rtl/common/hfg_ram_sp.sv
rtl/common/hfg_ram_1r1w.sv
dv/checkers/hfg_ram_sp_checker.sv
dv/checkers/hfg_ram_1r1w_checker.sv
dv/unit/common/hfg_ram_sp_exerciser.sv
dv/unit/common/hfg_ram_1r1w_exerciser.sv
dv/unit/common/hfg_ram_tb.sv
