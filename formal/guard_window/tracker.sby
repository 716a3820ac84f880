[options]
mode prove
depth 3
multiclock off

[engines]
smtbmc bitwuzla

[script]
! grep -v 'hfg_ram_sp.sv' rtl/hfg_formal.f > design.f
read_slang --top hfg_formal_tracker_view -f design.f formal/common/hfg_ram_sp_model.sv formal/guard_window/hfg_formal_window_view.sv formal/guard_window/hfg_formal_tracker_view.sv
prep -top hfg_formal_tracker_view
memory_map
opt -fast

[files]
rtl
formal
