rtl/stats/vg_stats_bin.v
rtl/stats/vg_stats_dec_tx.v
rtl/stats/vg_stats_dec_rx.v
rtl/stats/vg_stats_emit.v
rtl/stats/vg_stats_rmw.v
rtl/stats/vg_stats_pipe.v
rtl/stats/vg_stats_dir.v
rtl/stats/vg_stats_regs.v
rtl/stats/vg_stats_psf.v
rtl/stats/vg_stats.v
