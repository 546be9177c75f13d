# Files and options of the power tests of the amended rules of the power page (classes
# vg_pwr_test_rev_*.svh): the power test bench with the review test package
# (vg_pwr_rev_tests_pkg.sv) in place of the power test package, the quiesce wake-sweep probe
# bound into vg_pwr and the list-write probe bound into vg_tsel_gcl_mem. Recursive assignments,
# as in pwr_common.mk. All these fragments share one bench per configuration.
PWR_REV_TB_FILES = $(subst dv/tests/pwr/vg_pwr_tests_pkg.sv,dv/tests/pwr/vg_pwr_rev_tests_pkg.sv,$(PWR_TB_FILES)) \
  dv/tests/pwr/vg_pwr_test_rev_q_if.sv dv/tests/pwr/vg_pwr_test_rev_q_bind.sv \
  dv/tests/pwr/vg_pwr_test_rev_q_gcl_if.sv dv/tests/pwr/vg_pwr_test_rev_q_gcl_bind.sv
PWR_REV_TB_ARGS  = $(PWR_TB_ARGS)
