[options]
mode prove
depth 5
multiclock off

[engines]
smtbmc bitwuzla

[script]
! grep -v 'hfg_ram_sp.sv' rtl/hfg_formal.f > design.f
read_slang --top hfg_formal_free_list -G GRANT_WAIT=1 -f design.f formal/common/hfg_ram_sp_model.sv formal/cell_ownership/hfg_formal_free_list.sv
prep -top hfg_formal_free_list
memory_map
opt -fast

[files]
rtl
formal
