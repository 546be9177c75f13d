# Unbounded proof (k-induction, depth 3, with the harness's lemmas on the context FIFOs) of the
# grant decision of the transmission selector: vg_tsel with its two context FIFOs
# (vg_tsel_ctxq); the register window, the gate control list, the guard band and the shapers
# are cut (their outputs free in every cycle). NUM_CLASSES 8 (the gateway's), the page's
# context FIFO depth (8). Run from dv/formal: sby -f vg_tsel_grant.sby
[tasks]
nc8

[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
nc8: read_slang -G NUM_CLASSES=8 --blackboxed-module vg_tsel_gcl --blackboxed-module vg_tsel_gb --blackboxed-module vg_tsel_cbs --blackboxed-module vg_tsel_regs --top vg_tsel_grant_fv vg_ram_sp.v vg_tsel_regs.v vg_tsel_gcl_mem.v vg_gcl_resolve.v vg_gcl_next.v vg_tsel_gcl_cfg.v vg_tsel_gcl_cyc.v vg_tsel_gcl_exec.v vg_tsel_gcl.v vg_tsel_gb.v vg_tsel_ctxq.v vg_tsel_cbs.v vg_tsel.v vg_tsel_grant_fv.sv
cutpoint -blackbox
prep -top vg_tsel_grant_fv

[files]
../../rtl/include/vg_tsel_impl.vh
../../rtl/include/vg_gcl_time.vh
../../rtl/include/vg_mac.vh
../../rtl/include/vg_regmap.vh
../../rtl/common/vg_ram_sp.v
../../rtl/tsel/vg_tsel_regs.v
../../rtl/tsel/vg_tsel_gcl_mem.v
../../rtl/common/vg_gcl_resolve.v
../../rtl/common/vg_gcl_next.v
../../rtl/tsel/vg_tsel_gcl_cfg.v
../../rtl/tsel/vg_tsel_gcl_cyc.v
../../rtl/tsel/vg_tsel_gcl_exec.v
../../rtl/tsel/vg_tsel_gcl.v
../../rtl/tsel/vg_tsel_gb.v
../../rtl/tsel/vg_tsel_ctxq.v
../../rtl/tsel/vg_tsel_cbs.v
../../rtl/tsel/vg_tsel.v
vg_tsel_grant_fv.sv
