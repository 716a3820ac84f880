rtl/build/large/hfg_build_pkg.sv
rtl/pkg/hfg_pkg.sv
rtl/common/hfg_reset_sync.sv
rtl/common/hfg_ram_sp.sv
rtl/common/hfg_ram_1r1w.sv
rtl/common/hfg_fifo.sv
rtl/common/hfg_crc32.sv
