[options]
mode prove
depth 1
multiclock off

[engines]
smtbmc bitwuzla

[script]
read_slang --top hfg_formal_queue_entries rtl/build/formal/hfg_build_pkg.sv rtl/pkg/hfg_pkg.sv rtl/booker/hfg_booker_pkg.sv rtl/booker/hfg_ram_queue.sv formal/common/hfg_ram_sp_model.sv formal/common/hfg_formal_ram_queue_lemmas.sv formal/no_overlap/hfg_formal_queue_entries.sv
prep -top hfg_formal_queue_entries
memory_map
opt -fast

[files]
rtl
formal
