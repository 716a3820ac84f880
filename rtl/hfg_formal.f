rtl/build/formal/hfg_build_pkg.sv
rtl/pkg/hfg_pkg.sv
rtl/common/hfg_reset_sync.sv
rtl/common/hfg_ram_sp.sv
rtl/common/hfg_ram_1r1w.sv
rtl/common/hfg_fifo.sv
rtl/pon/hfg_pon_pkg.sv
rtl/pon/hfg_pon_commit.sv
rtl/pon/hfg_pon_table.sv
rtl/pon/hfg_pon_issue.sv
rtl/pon/hfg_pon_sched.sv
rtl/booker/hfg_booker_pkg.sv
rtl/booker/hfg_ram_queue.sv
rtl/booker/hfg_queue_age.sv
rtl/booker/hfg_window_table.sv
rtl/booker/hfg_window_tracker.sv
rtl/booker/hfg_window_check.sv
rtl/booker/hfg_calendar.sv
rtl/booker/hfg_booker.sv
rtl/mode/hfg_mode_pkg.sv
rtl/mode/hfg_mode_context.sv
rtl/mode/hfg_mode_release.sv
rtl/mode/hfg_mode_select.sv
rtl/launcher/hfg_launch_pkg.sv
rtl/launcher/hfg_launch_queue.sv
rtl/launcher/hfg_launch_compare.sv
rtl/launcher/hfg_launch_pacer.sv
rtl/launcher/hfg_correction.sv
rtl/launcher/hfg_tap_window.sv
rtl/launcher/hfg_fcs_insert.sv
rtl/launcher/hfg_launch_port.sv
rtl/launcher/hfg_launcher.sv
rtl/classifier/hfg_classifier_pkg.sv
rtl/classifier/hfg_parser.sv
rtl/classifier/hfg_header_queue.sv
rtl/classifier/hfg_lookup_arbiter.sv
rtl/classifier/hfg_flow_rate.sv
rtl/classifier/hfg_flow_table.sv
rtl/classifier/hfg_rx_admit.sv
rtl/classifier/hfg_classifier.sv
rtl/time/hfg_time_pkg.sv
rtl/regs/hfg_regs_pkg.sv
rtl/time/hfg_time_product.sv
rtl/time/hfg_time_byte_scale.sv
rtl/time/hfg_time_scale.sv
rtl/time/hfg_time_convert.sv
rtl/time/hfg_time_convert_arbiter.sv
rtl/time/hfg_time_base.sv
rtl/regs/hfg_stats_counter.sv
rtl/regs/hfg_stats.sv
rtl/regs/hfg_regs_time.sv
rtl/regs/hfg_regs_pon.sv
rtl/regs/hfg_regs_window.sv
rtl/regs/hfg_regs.sv
rtl/buffer/hfg_round_robin.sv
rtl/buffer/hfg_bank_array.sv
rtl/buffer/hfg_link_ram.sv
rtl/buffer/hfg_free_list.sv
rtl/buffer/hfg_drop_walker.sv
rtl/buffer/hfg_tap_reader.sv
rtl/buffer/hfg_staging.sv
rtl/buffer/hfg_tap_crossbar.sv
rtl/buffer/hfg_cell_writer.sv
rtl/buffer/hfg_cell_reader.sv
rtl/buffer/hfg_cell_buffer.sv
rtl/hfg_top.sv
