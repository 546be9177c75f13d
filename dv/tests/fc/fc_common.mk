# Files and options of the flow-control top-level tests: the one bench of tb_vg_top
# (top_common.mk), whose test package includes this folder's tests (vg_fc_tests.svh, on the
# link partner of dv/tests/rxpath). Recursive assignments: the fragments of dv/tests/top, which
# define VG_TOP_TB_FILES, are read after this folder.
FC_TB_FILES = $(VG_TOP_TB_FILES)
FC_TB_ARGS  = $(VG_TOP_TB_ARGS)
