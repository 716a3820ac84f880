[options]
mode prove
depth 1
multiclock off

[engines]
smtbmc bitwuzla

[script]
read_slang --top hfg_formal_guard_join -f rtl/hfg_formal.f formal/guard_window/hfg_formal_guard_facts.sv formal/guard_window/hfg_formal_guard_join.sv
prep -top hfg_formal_guard_join
opt -fast

[files]
rtl
formal
