# RX path, sensor-port wrapper at 10G, link partner: both classes (PCP map and default class
# clamped to class 1), 64-bit host bus, class limit, buffer capacity of one frame, tail drop
# under back-pressure (dv/tests/rxpath/vg_rxp_test_sensor.svh).
TESTS += rx_sensor_10g
rx_sensor_10g_TOP      = tb_vg_top
rx_sensor_10g_FILES    = $(RXP_TB_FILES)
rx_sensor_10g_ARGS     = $(RXP_TB_ARGS) -GCFG=1
rx_sensor_10g_PLUSARGS = +TEST=rx_sensor_10g
rx_sensor_10g_SEEDS    = 1 2
rx_sensor_10g_COST     = 30
