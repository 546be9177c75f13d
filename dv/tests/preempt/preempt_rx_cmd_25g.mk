# RX classifier command FIFOs under stress, gateway at 25G: minimum express frames and minimum
# preemptable fragments interleaved, reassembly discards, runts, bad FCS, host RX stalled with
# tail drops; the command FIFO checkers on every cycle (dv/tests/preempt/vg_pre_test_rx_cmd.svh).
TESTS += preempt_rx_cmd_25g
preempt_rx_cmd_25g_TOP      = tb_vg_top
preempt_rx_cmd_25g_FILES    = $(PRE_TB_FILES)
preempt_rx_cmd_25g_ARGS     = $(PRE_TB_ARGS) -GCFG=0
preempt_rx_cmd_25g_PLUSARGS = +TEST=preempt_rx_cmd_25g
preempt_rx_cmd_25g_SEEDS    = 1 2
