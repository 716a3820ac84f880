rtl/common/hfg_crc32.sv
dv/checkers/hfg_crc32_checker.sv
dv/unit/common/hfg_crc32_tb.sv
