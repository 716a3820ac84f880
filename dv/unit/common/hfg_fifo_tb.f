rtl/common/hfg_fifo.sv
dv/checkers/hfg_fifo_checker.sv
dv/unit/common/hfg_fifo_tb.sv
