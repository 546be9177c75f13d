rtl/tsel/vg_tsel_regs.v
rtl/tsel/vg_tsel_gcl_mem.v
rtl/tsel/vg_tsel_gcl_cfg.v
rtl/tsel/vg_tsel_gcl_cyc.v
rtl/tsel/vg_tsel_gcl_exec.v
rtl/tsel/vg_tsel_gcl.v
rtl/tsel/vg_tsel_gb.v
rtl/tsel/vg_tsel_ctxq.v
rtl/tsel/vg_tsel_cbs.v
rtl/tsel/vg_tsel.v
