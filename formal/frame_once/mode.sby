[options]
mode prove
depth 2
multiclock off

[engines]
smtbmc bitwuzla

[script]
read_slang --top hfg_formal_frame_mode -f rtl/hfg_formal.f formal/frame_once/hfg_formal_frame_mode.sv
prep -top hfg_formal_frame_mode
memory_map
opt -fast

[files]
rtl
formal
