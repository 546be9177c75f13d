# Unit test of the statistics unit: read-modify-write pipes, snapshot, clear, clear-on-read,
# worst-case event rates (dv/tests/stats/tb_stats_rmw.sv).
VG_STATS_UNIT_FILES := -f rtl/common/common.f -f rtl/common/tech/sim/sim_models.f \
  -f rtl/stats/stats.f \
  dv/sva/vg_async_fifo_sva.sv dv/sva/vg_sync_fifo_sva.sv dv/sva/vg_skid_buf_sva.sv \
  dv/sva/vg_cdc_handshake_sva.sv dv/sva/vg_cdc_pulse_sva.sv dv/sva/common_bind.sv \
  dv/tests/stats/tb_stats_rmw.sv
VG_STATS_SVA_FILES := dv/sva/vg_stats_sva.sv dv/sva/stats_bind.sv
TESTS += stats_rmw
stats_rmw_TOP   := tb_stats_rmw
stats_rmw_FILES := $(VG_STATS_UNIT_FILES) $(VG_STATS_SVA_FILES)
stats_rmw_ARGS  := --timescale 1ps/1fs -Idv/model -GNUM_CLASSES=8
stats_rmw_SEEDS := 1 2 3
stats_rmw_COST  := 1
# The same with two classes (the sensor-port configuration).
TESTS += stats_rmw_2cls
stats_rmw_2cls_TOP   := tb_stats_rmw
stats_rmw_2cls_FILES := $(VG_STATS_UNIT_FILES) $(VG_STATS_SVA_FILES)
stats_rmw_2cls_ARGS  := --timescale 1ps/1fs -Idv/model -GNUM_CLASSES=2
stats_rmw_2cls_SEEDS := 1
stats_rmw_2cls_COST  := 1
# Beyond the page's event rates on purpose (+OVERRATE): every source bursts records in
# consecutive cycles; lost events must be reported by STATUS.OVERFLOW and STATS_OVF_COUNT.
# Built without the statistics checkers, whose source-FIFO overflow assertion fires there.
TESTS += stats_overrate
stats_overrate_TOP      := tb_stats_rmw
stats_overrate_FILES    := $(VG_STATS_UNIT_FILES)
stats_overrate_ARGS     := --timescale 1ps/1fs -Idv/model -GNUM_CLASSES=8
stats_overrate_PLUSARGS := +OVERRATE
stats_overrate_SEEDS    := 1
stats_overrate_COST     := 1
# The overrate phase with the sensor port's two classes (NUM_CLASSES of the sensor
# configuration): lost events reported by OVERFLOW and STATS_OVF_COUNT, and their clearing.
TESTS += stats_overrate_2cls
stats_overrate_2cls_TOP      := tb_stats_rmw
stats_overrate_2cls_FILES    := $(VG_STATS_UNIT_FILES)
stats_overrate_2cls_ARGS     := --timescale 1ps/1fs -Idv/model -GNUM_CLASSES=2
stats_overrate_2cls_PLUSARGS := +OVERRATE
stats_overrate_2cls_SEEDS    := 1
stats_overrate_2cls_COST     := 1
