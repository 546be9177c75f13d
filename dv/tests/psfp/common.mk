# Files and options of the stream filtering and policing top-level tests: the top-level
# testbench files with the psfp test package in place of the top-level one, the RX MAC probe
# bound into vg_tsn_mac, the bound checkers of vg_psfp and vg_psfp_gates, and the RX-path test
# base (link partner). Recursive assignments: the fragments of dv/tests/top, which define
# VG_TOP_TB_FILES, are read after this folder.
PSFP_TB_FILES = $(subst dv/tests/top/vg_top_tests_pkg.sv,dv/tests/psfp/vg_psfp_tests_pkg.sv,$(VG_TOP_TB_FILES)) \
  dv/agents/vg_psfp_probe_if.sv dv/tests/psfp/psfp_probe_bind.sv \
  dv/sva/vg_psfp_sva.sv dv/sva/vg_psfp_gates_sva.sv dv/sva/psfp_bind.sv
PSFP_TB_ARGS  = $(VG_TOP_TB_ARGS) -Idv/tests/rxpath -Idv/tests/psfp
