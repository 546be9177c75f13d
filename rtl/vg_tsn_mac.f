-f rtl/common/common.f
-f rtl/fec/fec.f
-f rtl/pwr/pwr.f
-f rtl/pcs_tx/pcs_tx.f
-f rtl/pcs_rx/pcs_rx.f
-f rtl/rxra/rxra.f
-f rtl/rxmac/rxmac.f
-f rtl/rxcls/rxcls.f
-f rtl/psfp/psfp.f
-f rtl/txq/txq.f
-f rtl/tsel/tsel.f
-f rtl/txmm/txmm.f
-f rtl/txfr/txfr.f
-f rtl/stats/stats.f
-f rtl/tsu/tsu.f
-f rtl/top/top.f
