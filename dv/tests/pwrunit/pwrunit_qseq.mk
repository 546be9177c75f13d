# Unit bench of the quiesce sequencer vg_pwr_qseq with its bound checker vg_pwr_qseq_sva, the
# concurrent twins of the formal proof (dv/formal/README.rst); see dv/tests/README.rst.
TESTS += pwrunit_qseq
pwrunit_qseq_TOP   := tb_pwrunit_qseq
pwrunit_qseq_FILES := rtl/pwr/vg_pwr_cg.v rtl/pwr/vg_pwr_qseq.v dv/sva/vg_pwr_cg_sva.sv \
  dv/sva/vg_pwr_qseq_sva.sv dv/sva/pwr_ctl_bind.sv dv/tests/pwrunit/tb_pwrunit_qseq.sv
pwrunit_qseq_ARGS  := --timescale 1ps/1fs
pwrunit_qseq_SEEDS := 1 2
