dv/checkers/hfg_cell_reader_bind.sv
dv/checkers/hfg_cell_reader_checker.sv
dv/checkers/hfg_fifo_checker.sv
dv/checkers/hfg_ram_queue_checker.sv
dv/checkers/hfg_ram_1r1w_checker.sv
dv/checkers/hfg_ram_sp_checker.sv
dv/checkers/hfg_reset_sync_checker.sv
dv/checkers/hfg_booker_checker.sv
dv/checkers/hfg_booker_calendar_checker.sv
dv/checkers/hfg_mode_select_checker.sv
dv/checkers/hfg_mode_release_checker.sv
dv/checkers/hfg_launcher_checker.sv
dv/checkers/hfg_launcher_bind.sv
dv/checkers/hfg_classifier_admit_checker.sv
dv/checkers/hfg_classifier_checker.sv
dv/checkers/hfg_classifier_queue_checker.sv
dv/checkers/hfg_classifier_table_checker.sv
dv/checkers/hfg_classifier_bind.sv
dv/checkers/hfg_classifier_admit_bind.sv
dv/checkers/hfg_pon_sched_checker.sv
dv/checkers/hfg_pon_sched_order_checker.sv
dv/checkers/hfg_pon_sched_bind.sv
dv/checkers/hfg_regs_checker.sv
dv/checkers/hfg_regs_bind.sv
dv/checkers/hfg_time_base_checker.sv
dv/checkers/hfg_time_base_bind.sv
dv/checkers/hfg_stats_checker.sv
dv/checkers/hfg_stats_bind.sv
dv/checkers/hfg_cell_buffer_checker.sv
dv/checkers/hfg_cell_buffer_free_checker.sv
dv/checkers/hfg_cell_buffer_staging_checker.sv
dv/checkers/hfg_cell_writer_checker.sv
dv/checkers/hfg_cell_buffer_cover.sv
dv/checkers/hfg_cell_buffer_bind.sv
dv/checkers/hfg_booker_table_checker.sv
dv/checkers/hfg_booker_tracker_checker.sv
dv/checkers/hfg_formal_props_free_list.sv
dv/checkers/hfg_formal_props_free_list_bind.sv
dv/checkers/hfg_formal_props_launcher.sv
dv/checkers/hfg_formal_props_launcher_bind.sv
dv/checkers/hfg_formal_props_mode.sv
dv/checkers/hfg_formal_props_mode_bind.sv
dv/checkers/hfg_formal_props_booker.sv
dv/checkers/hfg_formal_props_booker_bind.sv
dv/checkers/hfg_formal_props_windows.sv
dv/checkers/hfg_formal_props_windows_bind.sv
dv/checkers/hfg_top_cover.sv
dv/checkers/hfg_top_cover_bind.sv
dv/checkers/hfg_top_release_checker.sv
