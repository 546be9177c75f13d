# Files and options of the frame preemption top-level tests: the one bench of tb_vg_top
# (top_common.mk), whose test package includes this folder's tests (vg_preempt_tests.svh).
# Recursive assignments: the fragments of dv/tests/top, which define VG_TOP_TB_FILES, are read
# after this folder.
PRE_TB_FILES = $(VG_TOP_TB_FILES)
PRE_TB_ARGS  = $(VG_TOP_TB_ARGS)
