# Files and options of the RX start-of-frame wake tests (vg_pwr_test_wake*.svh): the one bench
# of tb_vg_top, as in pwr_common.mk; the wake probe (bound into vg_tsn_mac) is in every build of
# it (top_common.mk, VG_TOP_PROBE_FILES).
PWR_WAKE_TB_FILES = $(PWR_TB_FILES)
PWR_WAKE_TB_ARGS  = $(PWR_TB_ARGS)
