# Files and options of the RX start-of-frame wake tests (vg_pwr_test_wake*.svh): the power test
# bench with the wake probe bound into vg_tsn_mac; VG_PWR_WAKE_PROBE brings the wake tests into
# the power test package. Recursive assignments, as in pwr_common.mk.
PWR_WAKE_TB_FILES = $(PWR_TB_FILES) dv/tests/pwr/vg_pwr_test_wake_if.sv \
  dv/tests/pwr/vg_pwr_test_wake_bind.sv
PWR_WAKE_TB_ARGS  = $(PWR_TB_ARGS) +define+VG_PWR_WAKE_PROBE
