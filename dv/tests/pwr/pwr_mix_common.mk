# Files and options of the mixed power test (vg_pwr_test_mix.svh): the one bench of tb_vg_top,
# as in pwr_common.mk.
PWR_MIX_TB_FILES = $(PWR_TB_FILES)
PWR_MIX_TB_ARGS  = $(PWR_TB_ARGS)
