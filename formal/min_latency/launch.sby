[options]
mode prove
depth 1
multiclock off

[engines]
smtbmc bitwuzla

[script]
! grep -v 'hfg_ram_sp.sv' rtl/hfg_formal.f > design.f
read_slang --top hfg_formal_launch_latency -f design.f formal/common/hfg_ram_sp_model.sv formal/common/hfg_formal_time.sv formal/common/hfg_formal_config.sv formal/common/hfg_formal_fifo_lemmas.sv formal/min_latency/hfg_formal_launch_latency.sv
prep -top hfg_formal_launch_latency
memory_map
opt -fast

[files]
rtl
formal
