rtl/psfp/vg_psfp_gates_regs.v
rtl/psfp/vg_psfp_gates_rsv.v
rtl/psfp/vg_psfp_gates_job.v
rtl/psfp/vg_psfp_gates_eng.v
rtl/psfp/vg_psfp_gates.v
