rtl/common/vg_cdc_rst_sync.v
rtl/common/vg_cdc_rst_sync_sa.v
rtl/common/vg_cdc_sync2.v
rtl/common/vg_cdc_pulse.v
rtl/common/vg_cdc_handshake.v
rtl/common/vg_async_fifo.v
rtl/common/vg_sync_fifo.v
rtl/common/vg_skid_buf.v
rtl/common/vg_ram_sp.v
rtl/common/vg_ram_1r1w.v
rtl/common/vg_clk_gate.v
rtl/common/vg_gcl_resolve.v
rtl/common/vg_gcl_next.v
