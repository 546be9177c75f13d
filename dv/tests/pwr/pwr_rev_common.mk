# Files and options of the power tests of the amended rules of the power page (classes
# vg_pwr_test_rev_*.svh): the one bench of tb_vg_top, as in pwr_common.mk; the quiesce
# wake-sweep probe (bound into vg_pwr) and the list-write probe (bound into vg_tsel_gcl_mem) are
# in every build of it (top_common.mk, VG_TOP_PROBE_FILES).
PWR_REV_TB_FILES = $(PWR_TB_FILES)
PWR_REV_TB_ARGS  = $(PWR_TB_ARGS)
