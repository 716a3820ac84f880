[options]
mode bmc
depth 12
multiclock off

[engines]
smtbmc yices

[script]
! grep -v 'hfg_ram_sp.sv' rtl/hfg_formal.f > design.f
read_slang -G LEMMAS=0 --top hfg_formal_no_overlap -f design.f formal/common/hfg_ram_sp_model.sv formal/common/hfg_formal_time.sv formal/common/hfg_formal_config.sv formal/common/hfg_formal_booker_bench.sv formal/no_overlap/hfg_formal_no_overlap.sv
prep -top hfg_formal_no_overlap
memory_map
opt -fast

[files]
rtl
formal
