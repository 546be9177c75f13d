rtl/psfp/vg_psfp_sid.v
rtl/psfp/vg_psfp_flt.v
rtl/psfp/vg_psfp_mtr.v
rtl/psfp/vg_psfp_regs.v
-f rtl/psfp/psfp_gates.f
rtl/psfp/vg_psfp.v
