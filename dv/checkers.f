dv/checkers/hfg_cell_reader_bind.sv
dv/checkers/hfg_cell_reader_checker.sv
dv/checkers/hfg_crc32_checker.sv
dv/checkers/hfg_fifo_checker.sv
dv/checkers/hfg_ram_1r1w_checker.sv
dv/checkers/hfg_ram_sp_checker.sv
dv/checkers/hfg_reset_sync_checker.sv
