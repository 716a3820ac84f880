[options]
mode prove
depth 1
multiclock off

[engines]
smtbmc bitwuzla

[script]
read_slang --top hfg_formal_split_arith -f rtl/hfg_formal.f formal/guard_window/hfg_formal_split_arith.sv
prep -top hfg_formal_split_arith
opt -fast

[files]
rtl
formal
