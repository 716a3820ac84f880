[options]
mode bmc
depth 15
multiclock off

[engines]
smtbmc yices

[script]
! grep -v 'hfg_ram_sp.sv' rtl/hfg_formal.f > design.f
read_slang -D FRAME_ORDER --top hfg_formal_frame_once -f design.f formal/common/hfg_ram_sp_model.sv formal/common/hfg_formal_time.sv formal/common/hfg_formal_config.sv formal/frame_once/hfg_formal_frame_once.sv
prep -top hfg_formal_frame_once
memory_map
opt -fast

[files]
rtl
formal
