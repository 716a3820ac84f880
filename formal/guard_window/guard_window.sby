[options]
mode bmc
depth 16
multiclock off

[engines]
smtbmc yices

[script]
! grep -v 'hfg_ram_sp.sv' rtl/hfg_formal.f > design.f
read_slang --top hfg_formal_guard_window -f design.f formal/common/hfg_ram_sp_model.sv formal/common/hfg_formal_time.sv formal/common/hfg_formal_config.sv formal/common/hfg_formal_booker_bench.sv formal/guard_window/hfg_formal_guard_window.sv
prep -top hfg_formal_guard_window
memory_map
opt -fast

[files]
rtl
formal
