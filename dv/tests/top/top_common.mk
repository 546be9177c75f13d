# Files and options of the one bench of the top-level tests of vg_tsn_mac (tb_vg_top,
# +TEST=<name>): the test package dv/tests/top/vg_top_tests_pkg.sv holds every test group that
# runs on tb_vg_top (top, rxpath, fc, preempt, pwr), so all their fragments share one build per
# configuration (-GCFG=0, -GCFG=1; dv/tests/README.rst, "Top-level benches").
VG_TOP_TB_FILES = -f rtl/vg_tsn_mac.f -f rtl/common/tech/sim/sim_models.f \
  dv/sva/vg_sva_meas_pkg.sv dv/env/vg_dv_pkg.sv dv/agents/vg_clk_if.sv dv/agents/vg_axis_if.sv dv/agents/vg_apb_if.sv \
  dv/agents/vg_pma_if.sv dv/agents/vg_misc_if.sv dv/agents/vg_ptp_if.sv \
  $(VG_TOP_PROBE_FILES) dv/tests/top/vg_top_tests_pkg.sv \
  dv/tests/top/tb_vg_top.sv dv/model/vg_crc_dpi.c \
  dv/sva/vg_async_fifo_sva.sv dv/sva/vg_sync_fifo_sva.sv dv/sva/vg_skid_buf_sva.sv \
  dv/sva/vg_cdc_handshake_sva.sv dv/sva/vg_cdc_pulse_sva.sv dv/sva/common_bind.sv \
  dv/sva/vg_rxcls_sva.sv dv/sva/rxcls_bind.sv dv/sva/vg_rxcls_cmd_sva.sv dv/sva/rxcls_cmd_bind.sv \
  dv/sva/vg_tsel_sva.sv dv/sva/vg_tsel_ctxq_sva.sv dv/sva/vg_tsel_cbs_sva.sv \
  dv/sva/vg_tsel_exec_sva.sv dv/sva/vg_tsel_grant_sva.sv dv/sva/tsel_bind.sv $(VG_IF_SVA_FILES) \
  dv/sva/vg_stats_sva.sv dv/sva/stats_bind.sv dv/sva/vg_txq_flist_sva.sv dv/sva/txq_bind.sv \
  dv/sva/fec/vg_fec_dec_sva.sv dv/sva/fec/vg_fec_dec_trap_sva.sv dv/sva/fec/fec_bind.sv \
  dv/sva/pcs/vg_pcs_tx_tsdly_sva.sv dv/sva/pcs/pcs_tx_tsdly_bind.sv \
  dv/sva/vg_clk_edge_sva.sv dv/sva/clk_edge_bind.sv
# Unit-to-unit interface checkers and their binds (dv/sva/if/README.rst); every build of
# vg_tsn_mac from VG_TOP_TB_FILES (top, TX-path and RX-path tests) compiles and binds them.
VG_IF_SVA_FILES = dv/sva/if/vg_if_txq_ctx_sva.sv dv/sva/if/vg_if_tsel_grant_sva.sv \
  dv/sva/if/vg_if_mpkt_sva.sv dv/sva/if/vg_if_xgmii_tx_sva.sv dv/sva/if/vg_if_prx_sva.sv \
  dv/sva/if/vg_if_ra_sva.sv dv/sva/if/vg_if_rxm_sva.sv dv/sva/if/vg_if_axis_tx_sva.sv \
  dv/sva/if/vg_if_axis_rx_sva.sv dv/sva/if/vg_if_rb_win_sva.sv \
  dv/sva/if/vg_if_rb_bridge_sva.sv dv/sva/if/if_bind.sv \
  dv/sva/if/vg_if_mmctl_sva.sv dv/sva/if/vg_if_fcsrc_sva.sv dv/sva/if/mm_bind.sv
# Corner-case cover properties of the requirements (dv/coverage, test plan "Cover points").
VG_TOP_TB_FILES += dv/coverage/vg_cov_corner.sv dv/coverage/cov_bind.sv
VG_TOP_TB_FILES += dv/agents/vg_pwr_if.sv dv/sva/vg_pwr_gate_sva.sv dv/sva/vg_pwr_q_sva.sv dv/sva/vg_pwr_xfer_sva.sv dv/sva/vg_pwr_hs_sva.sv dv/sva/pwr_bind.sv
# Probes of the power tests and of the frame preemption tests, bound in every build of
# tb_vg_top (before the test package, which imports their holder packages): they only read
# design signals (interfaces that count edges and pulses), so the design is the same with them.
VG_TOP_PROBE_FILES = dv/tests/pwr/vg_pwr_test_wake_if.sv dv/tests/pwr/vg_pwr_test_rev_q_if.sv \
  dv/tests/pwr/vg_pwr_test_rev_q_gcl_if.sv dv/tests/pwr/vg_pwr_probe_pkg.sv \
  dv/tests/pwr/vg_pwr_test_wake_bind.sv dv/tests/pwr/vg_pwr_test_rev_q_bind.sv \
  dv/tests/pwr/vg_pwr_test_rev_q_gcl_bind.sv dv/tests/preempt/vg_pre_disc_if.sv \
  dv/tests/preempt/vg_pre_probe_pkg.sv dv/tests/preempt/vg_pre_disc_bind.sv
VG_TOP_TB_ARGS = --timescale 1ps/1fs -Idv/coverage -Idv/tests/top -Idv/tests/rxpath \
  -Idv/tests/fc -Idv/tests/preempt -Idv/tests/pwr -LDFLAGS -lz
