[tasks]
prove

[options]
prove: mode prove
prove: depth 3
multiclock off

[engines]
smtbmc yices

[script]
read_slang --top hfg_time_split_formal hfg_build_pkg.sv hfg_pkg.sv hfg_time_pkg.sv hfg_time_product.sv hfg_time_byte_scale.sv hfg_time_scale.sv hfg_time_convert.sv hfg_time_convert_arbiter.sv hfg_time_base.sv hfg_time_split_formal.sv
prep -top hfg_time_split_formal
opt -fast

[files]
rtl/build/formal/hfg_build_pkg.sv
rtl/pkg/hfg_pkg.sv
rtl/time/hfg_time_pkg.sv
rtl/time/hfg_time_product.sv
rtl/time/hfg_time_byte_scale.sv
rtl/time/hfg_time_scale.sv
rtl/time/hfg_time_convert.sv
rtl/time/hfg_time_convert_arbiter.sv
rtl/time/hfg_time_base.sv
dv/unit/regs/formal/hfg_time_split_formal.sv
