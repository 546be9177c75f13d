# Power, gateway at 25G: gating on at the reset hold with MERGE_EN and verification, express and
# preemptable classes, automatic PFC of the integration guide's example through the loopback,
# host RX and completion back-pressure, interrupt events, random idle gaps
# (vg_pwr_test_mix.svh).
TESTS += pwr_mix_25g
pwr_mix_25g_TOP      = tb_vg_top
pwr_mix_25g_FILES    = $(PWR_MIX_TB_FILES)
pwr_mix_25g_ARGS     = $(PWR_MIX_TB_ARGS) -GCFG=0
pwr_mix_25g_PLUSARGS = +TEST=pwr_mix_25g
pwr_mix_25g_SEEDS    = 1 2
pwr_mix_25g_COST     = 40
