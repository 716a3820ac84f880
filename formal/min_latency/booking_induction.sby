[options]
mode prove
depth 2
multiclock off

[engines]
smtbmc bitwuzla

[script]
! python3 formal/guard_window/hfg_formal_plain_adders.py rtl/booker/hfg_booker_pkg.sv > hfg_booker_pkg_plain.sv
! grep -v 'hfg_ram_sp.sv' rtl/hfg_formal.f | sed 's|rtl/booker/hfg_booker_pkg.sv|hfg_booker_pkg_plain.sv|' > design.f
read_slang -G FREE_QUEUE_READS=1 --top hfg_formal_book_latency -f design.f formal/common/hfg_ram_sp_model.sv formal/common/hfg_formal_time.sv formal/common/hfg_formal_config.sv formal/common/hfg_formal_booker_bench.sv formal/common/hfg_formal_fifo_lemmas.sv formal/common/hfg_formal_ram_queue_lemmas.sv formal/min_latency/hfg_formal_book_latency.sv
prep -top hfg_formal_book_latency
memory_map
cutpoint w:bench.booker.g_calendar*.view w:bench.booker.g_calendar*.committed
cutpoint w:bench.booker.g_calendar*.calendar.tail_pass w:bench.booker.g_calendar*.calendar.header_pass
cutpoint w:bench.booker.g_calendar*.calendar.tail_block w:bench.booker.g_calendar*.calendar.tail_block_stop
cutpoint w:bench.booker.g_calendar*.calendar.tail_block_deadline w:bench.booker.g_calendar*.calendar.tail_over
cutpoint w:bench.booker.g_calendar*.calendar.protected_queue.storage.read_data_q
cutpoint w:bench.booker.g_calendar*.calendar.best_effort_queue.storage.read_data_q
opt_clean
opt -fast

[files]
rtl
formal
