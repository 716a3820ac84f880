rtl/build/large/hfg_build_pkg.sv
rtl/pkg/hfg_pkg.sv
rtl/classifier/hfg_classifier_pkg.sv
rtl/classifier/hfg_rx_admit.sv
dv/checkers/hfg_classifier_admit_checker.sv
dv/unit/classifier/hfg_rx_admit_tb.sv
