rtl/orb_ram_sp.v
rtl/orb_ram_1r1w.v
rtl/orb_ram_sp_macro.v
rtl/orb_ram_1r1w_macro.v
rtl/orb_aes_iter.v
rtl/orb_gf128_mul_serial.v
rtl/orb_install_engine.v
rtl/orb_key_store.v
rtl/orb_sync_fifo.v
rtl/orb_stats_bank.v
rtl/orb_stats_dir.v
rtl/orb_stats.v
