# Flow meters, gateway at 25G, link partner: colour-blind and colour-aware (DEI), coupling,
# DropOnYellow, MarkAllFramesRed and its clear, DEI set on passed yellow frames, untagged frames;
# per frame against the model's MEF 10.3 arithmetic (dv/tests/psfp/vg_psfp_test_meter.svh).
TESTS += psfp_meter_25g
psfp_meter_25g_TOP      = tb_vg_top
psfp_meter_25g_FILES    = $(PSFP_TB_FILES)
psfp_meter_25g_ARGS     = $(PSFP_TB_ARGS) -GCFG=0
psfp_meter_25g_PLUSARGS = +TEST=psfp_meter_25g
psfp_meter_25g_SEEDS    = 1 2
psfp_meter_25g_COST     = 140
