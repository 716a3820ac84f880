rtl/build/large/hfg_build_pkg.sv
rtl/pkg/hfg_pkg.sv
rtl/common/hfg_fifo.sv
rtl/launcher/hfg_launch_pkg.sv
rtl/launcher/hfg_launch_queue.sv
rtl/launcher/hfg_launch_compare.sv
rtl/launcher/hfg_launch_pacer.sv
rtl/launcher/hfg_correction.sv
rtl/launcher/hfg_tap_window.sv
rtl/launcher/hfg_fcs_insert.sv
rtl/launcher/hfg_launch_port.sv
rtl/launcher/hfg_launcher.sv
dv/checkers/hfg_launcher_checker.sv
dv/checkers/hfg_launcher_bind.sv
dv/unit/launcher/hfg_launcher_tb.sv
