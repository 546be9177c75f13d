# Unit bench of the gate enable register vg_pwr_cg with its bound checker vg_pwr_cg_sva, the
# concurrent twins of the formal proof (dv/formal/README.rst); see dv/tests/README.rst.
TESTS += pwrunit_cg
pwrunit_cg_TOP   := tb_pwrunit_cg
pwrunit_cg_FILES := rtl/pwr/vg_pwr_cg.v rtl/pwr/vg_pwr_qseq.v dv/sva/vg_pwr_cg_sva.sv \
  dv/sva/vg_pwr_qseq_sva.sv dv/sva/pwr_ctl_bind.sv dv/tests/pwrunit/tb_pwrunit_cg.sv
pwrunit_cg_ARGS  := --timescale 1ps/1fs
pwrunit_cg_SEEDS := 1 2
