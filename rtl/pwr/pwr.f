rtl/pwr/vg_pwr_apb_slave.v
rtl/pwr/vg_pwr_rb_bridge.v
rtl/pwr/vg_pwr_glb_regs.v
rtl/pwr/vg_pwr_cg.v
rtl/pwr/vg_pwr_stretch.v
rtl/pwr/vg_pwr_cgctl.v
rtl/pwr/vg_pwr_qseq.v
rtl/pwr/vg_pwr.v
