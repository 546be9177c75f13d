# Files and options shared by the TX-path tests (tb_vg_txpath, +TEST=<name>): the top-level
# testbench files without its top module, test package and power-test probes, plus the TX-path
# ones.
VG_TXP_TB_FILES = $(filter-out dv/tests/top/vg_top_tests_pkg.sv dv/tests/top/tb_vg_top.sv \
  $(VG_TOP_PROBE_FILES),$(VG_TOP_TB_FILES)) dv/tests/txpath/vg_txpath_tests_pkg.sv \
  dv/tests/txpath/tb_vg_txpath.sv dv/tests/txpath/vg_txp_headlen_check.sv
VG_TXP_TB_ARGS = $(VG_TOP_TB_ARGS) -Idv/tests/txpath
