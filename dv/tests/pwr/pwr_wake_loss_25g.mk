# Power, gateway at 25G: register accesses and host TVALID aimed at a gate's close; nothing
# lost or duplicated (vg_pwr_test_wake_loss.svh).
TESTS += pwr_wake_loss_25g
pwr_wake_loss_25g_TOP          = tb_vg_top
pwr_wake_loss_25g_FILES        = $(PWR_TB_FILES)
pwr_wake_loss_25g_ARGS         = $(PWR_TB_ARGS) -GCFG=0
pwr_wake_loss_25g_PLUSARGS     = +TEST=pwr_wake_loss_25g
pwr_wake_loss_25g_SEEDS        = 1
