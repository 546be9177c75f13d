# Self-test of the top-level testbench agents against each other (no design).
TESTS += dv_agents_selftest
dv_agents_selftest_TOP   := tb_vg_agents
dv_agents_selftest_FILES := dv/env/vg_dv_pkg.sv dv/agents/vg_clk_if.sv dv/agents/vg_axis_if.sv \
  dv/agents/vg_apb_if.sv dv/agents/vg_pma_if.sv dv/agents/vg_misc_if.sv \
  dv/tests/top/tb_vg_agents.sv dv/model/vg_crc_dpi.c
dv_agents_selftest_ARGS  := --timescale 1ps/1fs -Idv/coverage -LDFLAGS -lz
dv_agents_selftest_SEEDS := 1 2 3
dv_agents_selftest_COST  := 1
