# Files and options of the RX-path top-level tests: the one bench of tb_vg_top (top_common.mk),
# whose test package includes this folder's tests (vg_rxpath_tests.svh). Recursive assignments:
# the fragments of dv/tests/top, which define VG_TOP_TB_FILES, are read after this folder.
RXP_TB_FILES = $(VG_TOP_TB_FILES)
RXP_TB_ARGS  = $(VG_TOP_TB_ARGS)
