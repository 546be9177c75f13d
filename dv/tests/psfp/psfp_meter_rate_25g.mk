# Flow meter accuracy, gateway at 25G, link partner: back-to-back 64, 1518 and mixed frames, at
# least 2,000 each from the first red frame on, uncoupled (CIR) and coupled (CIR + EIR): passed
# rate within 1 %; METRIC psfp_meter_rate_<run> and psfp_meter_rate_<run>_ppm
# (dv/tests/psfp/vg_psfp_test_meter_rate.svh).
TESTS += psfp_meter_rate_25g
psfp_meter_rate_25g_TOP      = tb_vg_top
psfp_meter_rate_25g_FILES    = $(PSFP_TB_FILES)
psfp_meter_rate_25g_ARGS     = $(PSFP_TB_ARGS) -GCFG=0
psfp_meter_rate_25g_PLUSARGS = +TEST=psfp_meter_rate_25g
psfp_meter_rate_25g_SEEDS    = 1
psfp_meter_rate_25g_COST     = 200
