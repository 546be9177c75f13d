# Top level, gateway at 10G: the Scapy VLAN and PTP frame sets of dv/tests/cases through the loopback (vg_test_frame_sets.svh).
TESTS += frame_sets_10g
frame_sets_10g_TOP      = tb_vg_top
frame_sets_10g_FILES    = $(VG_TOP_TB_FILES)
frame_sets_10g_ARGS     = $(VG_TOP_TB_ARGS) -GCFG=0
frame_sets_10g_PLUSARGS = +TEST=frame_sets_10g
frame_sets_10g_SEEDS    = 1
frame_sets_10g_COST     = 2
