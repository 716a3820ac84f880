-f dv/macro_models.f
rtl/build/large/hfg_build_pkg.sv
rtl/pkg/hfg_pkg.sv
rtl/common/hfg_ram_sp.sv
rtl/buffer/hfg_round_robin.sv
rtl/buffer/hfg_bank_array.sv
rtl/buffer/hfg_link_ram.sv
rtl/buffer/hfg_free_list.sv
rtl/buffer/hfg_drop_walker.sv
rtl/buffer/hfg_tap_reader.sv
rtl/buffer/hfg_staging.sv
rtl/buffer/hfg_tap_crossbar.sv
rtl/buffer/hfg_cell_writer.sv
rtl/common/hfg_fifo.sv
rtl/buffer/hfg_cell_reader.sv
rtl/buffer/hfg_cell_buffer.sv
dv/checkers/hfg_ram_sp_checker.sv
dv/checkers/hfg_fifo_checker.sv
dv/checkers/hfg_cell_reader_checker.sv
dv/checkers/hfg_cell_reader_bind.sv
dv/checkers/hfg_cell_buffer_checker.sv
dv/checkers/hfg_cell_buffer_free_checker.sv
dv/checkers/hfg_cell_buffer_staging_checker.sv
dv/checkers/hfg_cell_writer_checker.sv
dv/checkers/hfg_cell_buffer_cover.sv
dv/checkers/hfg_cell_buffer_bind.sv
dv/unit/cell_buffer/hfg_cell_buffer_tb.sv
