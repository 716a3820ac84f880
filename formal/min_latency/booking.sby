[options]
mode bmc
depth 11
multiclock off

[engines]
smtbmc bitwuzla

[script]
! grep -v 'hfg_ram_sp.sv' rtl/hfg_formal.f > design.f
read_slang -G LEMMAS=0 --top hfg_formal_book_latency -f design.f formal/common/hfg_ram_sp_model.sv formal/common/hfg_formal_time.sv formal/common/hfg_formal_config.sv formal/common/hfg_formal_booker_bench.sv formal/min_latency/hfg_formal_book_latency.sv
prep -top hfg_formal_book_latency
memory_map
opt -fast

[files]
rtl
formal
