[options]
mode bmc
depth 9
multiclock off

[engines]
smtbmc yices

[script]
! python3 formal/guard_window/hfg_formal_plain_adders.py rtl/booker/hfg_booker_pkg.sv > hfg_booker_pkg_plain.sv
! grep -v 'hfg_ram_sp.sv\|hfg_window_tracker.sv' rtl/hfg_formal.f | sed 's|rtl/booker/hfg_booker_pkg.sv|hfg_booker_pkg_plain.sv|' > design.f
read_slang -G FACTS=10'b0000011001 --top hfg_formal_guard_window -f design.f formal/common/hfg_ram_sp_model.sv formal/common/hfg_formal_time.sv formal/common/hfg_formal_config.sv formal/common/hfg_formal_booker_bench.sv formal/guard_window/hfg_formal_window_view.sv formal/guard_window/hfg_formal_tracker_stand_in.sv formal/guard_window/hfg_formal_guard_facts.sv formal/guard_window/hfg_formal_guard_window.sv
prep -top hfg_formal_guard_window
memory_map
opt -fast

[files]
rtl
formal
