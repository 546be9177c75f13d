// The register map of doc/registers.rst for one configuration: every defined register with
// its access, lock, reset value and writable bits, and the windows that are not built. Values
// tied to the page size (free pages, limits) are marked reset_known = 0; the test checks them
// against the page information registers instead. defined() tells an address of the map from
// an undefined one. The per-frame counters are in the stats window only (registers page,
// "Rules"): their former offsets in the txq, txmm, txfr, rxmac, rxcls and tsu windows are
// undefined here, so the register tests expect PSLVERR there.
class vg_reg_model;
  vg_reg_def regs[$];
  vg_reg_def by_addr[bit [15:0]];
  int        num_classes;
  bit        has_25g;
  bit [31:0] config_val;

  function void add(string name, bit [15:0] addr, vg_reg_def::acc_e acc, bit lockable,
                    bit [31:0] reset_val, bit [31:0] wmask, bit reset_known = 1'b1,
                    bit is_volatile = 1'b0, bit [31:0] wr_min = 32'h0,
                    bit [31:0] wr_max = 32'hffff_ffff);
    vg_reg_def r = new(name, addr, acc, lockable, reset_val, wmask, reset_known, is_volatile,
                       wr_min, wr_max);
    regs.push_back(r);
    by_addr[addr] = r;
  endfunction

  function new(int host_octets, int num_classes, int num_cbs, bit has_25g, int tx_kb, int rx_kb,
               int gcl_entries);
    bit [31:0] ncmask = (32'h1 << num_classes) - 1;
    this.num_classes = num_classes;
    this.has_25g = has_25g;
    config_val = 32'(host_octets) | (32'(num_classes) << 8) | (32'(num_cbs) << 12) |
        (32'(has_25g) << 16) | (32'($clog2(tx_kb)) << 20) | (32'($clog2(rx_kb)) << 24) |
        (32'($clog2(gcl_entries)) << 28);
    // pwr
    add("ID", 16'h0000, vg_reg_def::RO, 0, 32'h5647_4d43, 0);
    add("VERSION", 16'h0004, vg_reg_def::RO, 0, 32'h0001_0000, 0);
    add("CONFIG", 16'h0008, vg_reg_def::RO, 0, config_val, 0);
    add("MAC_CTRL", 16'h0010, vg_reg_def::RW, 0, 0, has_25g ? 32'h113 : 32'h103);
    // A length write below 64 or above 16383 gives PSLVERR and changes nothing.
    add("MAX_FRAME_LEN", 16'h0014, vg_reg_def::RW, 1, 1518, 32'h3fff, 1, 0, 64, 16383);
    add("JABBER_LEN", 16'h0018, vg_reg_def::RW, 1, 9728, 32'h3fff, 1, 0, 64, 16383);
    add("CFG_LOCK", 16'h001c, vg_reg_def::W1S, 0, 0, 32'h1);
    add("IRQ_CAUSE", 16'h0020, vg_reg_def::W1C, 0, 0, 32'h1ff_ffff, 0);  // link causes may be set
    add("IRQ_MASK", 16'h0024, vg_reg_def::RW, 0, 0, 32'h1ff_ffff);
    add("LINK_STATUS", 16'h0028, vg_reg_def::RO, 0, 0, 0, 0);
    add("IRQ_PENDING", 16'h002c, vg_reg_def::RO, 0, 0, 0);
    add("SCRATCH", 16'h0030, vg_reg_def::RW, 0, 0, 32'hffff_ffff);
    // Power: PWR_CG_STATUS follows the gates and idle flags. PWR_Q_BOUND is the maximum frame
    // time plus 100 core cycles at the active speed (power page, "Quiesce"): at the reset
    // values (MAX_FRAME_LEN 1518, 10G) ceil(1538 * 5 / 16) + 100 = 581. PWR_WAKE reads 0.
    add("PWR_CG_EN", 16'h0040, vg_reg_def::RW, 0, 0, 32'h1ff);
    add("PWR_CG_HOLD", 16'h0044, vg_reg_def::RW, 0, 16, 32'hff);
    add("PWR_CG_STATUS", 16'h0048, vg_reg_def::RO, 0, 0, 0, 0);
    add("PWR_Q_STATUS", 16'h004c, vg_reg_def::RO, 0, 0, 0);
    add("PWR_WAKE", 16'h0050, vg_reg_def::W1S, 0, 0, 32'h0);
    add("PWR_Q_BOUND", 16'h0054, vg_reg_def::RO, 0, 581, 0);
    add("PWR_Q_TIME", 16'h0058, vg_reg_def::RO, 0, 0, 0);
    // pcs_tx
    add("PTX_CTRL", 16'h1000, vg_reg_def::RW, 0, 0, 32'h3);  // [1] FEC_EN: both configurations
    by_addr[16'h1000].quasi_static = 1'b1;
    add("PTX_STATUS", 16'h1004, vg_reg_def::RO, 0, 0, 0, 0);
    add("PTX_ERR_BLOCKS", 16'h1010, vg_reg_def::RC, 0, 0, 0);
    add("PTX_IDLE_INSERTS", 16'h1014, vg_reg_def::RC, 0, 0, 0, 1, 1);
    add("PTX_UNDERFLOWS", 16'h1018, vg_reg_def::RC, 0, 0, 0);
    add("PTX_TS_DROPS", 16'h101c, vg_reg_def::RC, 0, 0, 0);
    // pcs_rx
    add("PRX_BER_THRESH", 16'h2004, vg_reg_def::RW, 1, 16, 32'hffff);
    add("PRX_BER_TIMER_10G", 16'h2008, vg_reg_def::RW, 1, 20142, 32'hff_ffff);
    add("PRX_BER_TIMER_25G", 16'h200c, vg_reg_def::RW, 1, 50354, 32'hff_ffff);
    add("PRX_STATUS", 16'h2010, vg_reg_def::RO, 0, 0, 0, 0);
    add("PRX_ERR_BLOCKS", 16'h2020, vg_reg_def::RC, 0, 0, 0, 1, 1);
    add("PRX_BER_COUNT", 16'h2024, vg_reg_def::RC, 0, 0, 0, 1, 1);
    add("PRX_LOCK_LOSSES", 16'h2028, vg_reg_def::RC, 0, 0, 0, 1, 1);
    add("PRX_INVALID_SH", 16'h202c, vg_reg_def::RC, 0, 0, 0, 1, 1);
    add("PRX_HI_BER_EVENTS", 16'h2030, vg_reg_def::RC, 0, 0, 0, 1, 1);
    // BASE-R FEC (both shipped configurations have it); PRX_FEC_LOCK refuses a zero field
    add("PRX_FEC_CTRL", 16'h2040, vg_reg_def::RW, 0, 0, 32'h7);
    add("PRX_FEC_LOCK", 16'h2044, vg_reg_def::RW, 0, 32'h804, 32'hffff);
    by_addr[16'h2044].nz_fields = '{32'h00ff, 32'hff00};
    by_addr[16'h2040].quasi_static = 1'b1;
    by_addr[16'h2044].quasi_static = 1'b1;
    add("PRX_FEC_ABILITY", 16'h2048, vg_reg_def::RO, 0, 32'h3, 0);
    add("PRX_FEC_STATUS", 16'h204c, vg_reg_def::RO, 0, 0, 0, 0);
    add("PRX_FEC_CORRECTED", 16'h2050, vg_reg_def::RC, 0, 0, 0);
    add("PRX_FEC_UNCORRECTED", 16'h2054, vg_reg_def::RC, 0, 0, 0);
    add("PRX_FEC_LOCK_LOSSES", 16'h2058, vg_reg_def::RC, 0, 0, 0);
    // rxra
    add("RA_CTRL", 16'h3000, vg_reg_def::RW, 0, 1, 32'h1);
    add("RA_STATUS", 16'h3004, vg_reg_def::RO, 0, 0, 0, 0);
    add("RA_IDLE_DEL", 16'h3010, vg_reg_def::RC, 0, 0, 0, 1, 1);
    add("RA_IDLE_INS", 16'h3014, vg_reg_def::RC, 0, 0, 0, 1, 1);
    add("RA_SEQ_DEL", 16'h3018, vg_reg_def::RC, 0, 0, 0, 1, 1);
    add("RA_OVERFLOW", 16'h301c, vg_reg_def::RC, 0, 0, 0, 1, 1);
    add("RA_UNDERFLOW", 16'h3020, vg_reg_def::RC, 0, 0, 0, 1, 1);
    // txq
    add("TXQ_CT_EN", 16'h4000, vg_reg_def::RW, 1, 0, ncmask);
    // TXQ_CT_THRESH resets to one buffer line: 32 octets with the 64 KB buffer, 16 with 4 KB.
    add("TXQ_CT_THRESH", 16'h4004, vg_reg_def::RW, 1, (tx_kb >= 64) ? 32 : 16, 32'h3fff);
    add("TXQ_FREE", 16'h4008, vg_reg_def::RO, 0, 0, 0, 0);
    add("TXQ_PAGE_INFO", 16'h400c, vg_reg_def::RO, 0, 0, 0, 0);
    for (int c = 0; c < num_classes; c++) begin
      add($sformatf("TXQ_LIMIT%0d", c), 16'h4010 + 16'(4 * c), vg_reg_def::RW, 1, 0, 32'hffff, 0);
      add($sformatf("TXQ_FILL%0d", c), 16'h4030 + 16'(4 * c), vg_reg_def::RO, 0, 0, 0);
    end
    // TXQ_TX_SPACE follows the queue fill, limits and free pages (registers page): its value
    // is not checked here.
    add("TXQ_TX_SPACE", 16'h4070, vg_reg_def::RO, 0, 0, 0, 0);
    // tsel
    add("TSEL_PMAC_MAP", 16'h5000, vg_reg_def::RW, 1, 0, ncmask);
    add("TSEL_STATUS", 16'h5004, vg_reg_def::RO, 0, 0, 0, 0);
    add("GCL_STATUS", 16'h5014, vg_reg_def::RO, 0, 0, 0, 0);
    add("GCL_ADMIN_GATES", 16'h5018, vg_reg_def::RW, 0, ncmask, ncmask);
    add("GCL_ADMIN_LIST_LEN", 16'h501c, vg_reg_def::RW, 0, 1, 32'h1ff, 1, 0, 1, gcl_entries);
    add("GCL_ADMIN_BASE_NS", 16'h5020, vg_reg_def::RW, 0, 0, 32'h3fff_ffff, 1, 0, 0, 999_999_999);
    add("GCL_ADMIN_BASE_SEC_LO", 16'h5024, vg_reg_def::RW, 0, 0, 32'hffff_ffff);
    add("GCL_ADMIN_BASE_SEC_HI", 16'h5028, vg_reg_def::RW, 0, 0, 32'hffff);
    add("GCL_ADMIN_CYCLE", 16'h502c, vg_reg_def::RW, 0, 1_000_000, 32'h3fff_ffff, 1, 0, 128,
        999_999_999);
    add("GCL_ADMIN_CYCLE_EXT", 16'h5030, vg_reg_def::RW, 0, 0, 32'h3fff_ffff, 1, 0, 0,
        999_999_999);
    add("GCL_HOLD_ADV", 16'h5034, vg_reg_def::RW, 0, 0, 32'hffff);
    add("GCL_REL_ADV", 16'h5038, vg_reg_def::RW, 0, 0, 32'hffff);
    add("GCL_GB_MARGIN", 16'h503c, vg_reg_def::RW, 0, 256, 32'hffff);
    add("GCL_OPER_LIST_LEN", 16'h5040, vg_reg_def::RO, 0, 0, 0);
    add("GCL_OPER_BASE_NS", 16'h5044, vg_reg_def::RO, 0, 0, 0);
    add("GCL_OPER_BASE_SEC_LO", 16'h5048, vg_reg_def::RO, 0, 0, 0);
    add("GCL_OPER_BASE_SEC_HI", 16'h504c, vg_reg_def::RO, 0, 0, 0);
    add("GCL_OPER_CYCLE", 16'h5050, vg_reg_def::RO, 0, 0, 0);
    add("GCL_OPER_CYCLE_EXT", 16'h5054, vg_reg_def::RO, 0, 0, 0);
    // ConfigChangeTime: reset 0, changed by any config change request (the GCL_CTRL write
    // check makes one), so its value is not checked here.
    add("GCL_CCT_NS", 16'h5058, vg_reg_def::RO, 0, 0, 0, 0);
    add("GCL_CCT_SEC_LO", 16'h505c, vg_reg_def::RO, 0, 0, 0, 0);
    add("GCL_CCT_SEC_HI", 16'h5060, vg_reg_def::RO, 0, 0, 0, 0);
    add("GCL_CFG_CHANGE_ERR", 16'h5064, vg_reg_def::RC, 0, 0, 0);
    add("GCL_LATE", 16'h5068, vg_reg_def::RC, 0, 0, 0);
    add("GCL_ACC_ADDR", 16'h5070, vg_reg_def::RW, 0, 0, 32'h1_0000 | 32'(gcl_entries - 1));
    add("GCL_ACC_GATES", 16'h5074, vg_reg_def::RW, 0, 0, 32'h300 | ncmask);
    add("GCL_ACC_INTERVAL", 16'h5078, vg_reg_def::RW, 0, 0, 32'h3fff_ffff, 1, 0, 0, 999_999_999);
    // GCL_ACC_CMD is a write-only command (reads 0): a write of [0] writes the staged entry to
    // the administrative list, which the RO check of this model cannot see.
    add("GCL_ACC_CMD", 16'h507c, vg_reg_def::RO, 0, 0, 0);
    add("GCL_RD_GATES", 16'h5080, vg_reg_def::RO, 0, 0, 0, 0);
    add("GCL_RD_INTERVAL", 16'h5084, vg_reg_def::RO, 0, 0, 0, 0);
    add("GCL_RD_END", 16'h5088, vg_reg_def::RO, 0, 0, 0, 0);
    for (int s = 0; s < num_cbs; s++) begin
      bit [15:0] b = 16'h5100 + 16'(32 * s);
      add($sformatf("CBS_CTRL%0d", s), b, vg_reg_def::RW, 0, 0,
          32'h100 | ((32'h1 << $clog2(num_classes)) - 1));
      add($sformatf("CBS_IDLE_SLOPE%0d", s), b + 16'h4, vg_reg_def::RW, 0, 0, 32'h7f_ffff);
      add($sformatf("CBS_SEND_SLOPE%0d", s), b + 16'h8, vg_reg_def::RW, 0, 0, 32'h7f_ffff);
      add($sformatf("CBS_HI_CREDIT%0d", s), b + 16'hc, vg_reg_def::RW, 0, 0, 32'h7f_ffff);
      add($sformatf("CBS_LO_CREDIT%0d", s), b + 16'h10, vg_reg_def::RW, 0, 0, 32'h7f_ffff);
      add($sformatf("CBS_CREDIT%0d", s), b + 16'h14, vg_reg_def::RO, 0, 0, 0);
    end
    if (num_cbs > 0) add("CBS_LINE_OVH", 16'h5180, vg_reg_def::RW, 0, 24, 32'hff);
    // GCL_CTRL last: its write check requests a config change, which is cancelled when the
    // register is written back to 0.
    add("GCL_CTRL", 16'h5010, vg_reg_def::RW, 0, 0, 32'h1);
    // txmm
    add("TXMM_CTRL", 16'h6000, vg_reg_def::RW, 0, 0, 32'h37);
    add("TXMM_STATUS", 16'h6004, vg_reg_def::RO, 0, 0, 0, 0);
    // Range registers: a write outside the range gives PSLVERR and changes nothing.
    add("TXMM_VERIFY_TIME", 16'h6008, vg_reg_def::RW, 0, 10, 32'hff, 1, 0, 1, 128);
    add("TXMM_VERIFY_LIMIT", 16'h600c, vg_reg_def::RW, 0, 3, 32'h7, 1, 0, 1, 7);
    add("TXMM_MS_CYCLES", 16'h6010, vg_reg_def::RW, 0, 390625, 32'hf_ffff, 1, 0, 1, 32'hf_ffff);
    // txfr
    add("TXFR_CTRL", 16'h7000, vg_reg_def::RW, 0, 32'h0c01, 32'hff01);
    add("TXFR_FC_CTRL", 16'h7004, vg_reg_def::RW, 0, 0, 32'h3);
    add("TXFR_FC_STATUS", 16'h7008, vg_reg_def::RO, 0, 0, 0, 0);  // follows the flow control
    add("TXFR_FC_SEND", 16'h700c, vg_reg_def::RW, 0, 0, 32'hffff_ff00);  // [0] reads 0
    add("TXFR_FC_SA_LO", 16'h7030, vg_reg_def::RW, 0, 0, 32'hffff_ffff);
    add("TXFR_FC_SA_HI", 16'h7034, vg_reg_def::RW, 0, 0, 32'h0000_ffff);
    add("TXFR_FC_XOFF_QUANTA", 16'h7038, vg_reg_def::RW, 0, 32'h0000_ffff, 32'h0000_ffff);
    add("TXFR_FC_REFRESH", 16'h703c, vg_reg_def::RW, 0, 32'h0000_7fff, 32'h0000_ffff);
    // rxmac
    add("RXM_CTRL", 16'h8000, vg_reg_def::RW, 0, 32'h1, 32'h3);
    add("RXM_STATION_LO", 16'h8004, vg_reg_def::RW, 0, 0, 32'hffff_ffff);
    add("RXM_STATION_HI", 16'h8008, vg_reg_def::RW, 0, 0, 32'hffff);
    add("RXM_FC_STATUS", 16'h800c, vg_reg_def::RO, 0, 0, 0);
    // rxcls
    add("RXC_CTRL", 16'h9000, vg_reg_def::RW, 0, 32'h4, 32'h71f);
    add("RXC_PCP_MAP", 16'h9004, vg_reg_def::RW, 1, 32'h00fa_c688, 32'hff_ffff);
    for (int c = 0; c < num_classes; c++) begin
      add($sformatf("RXC_LIMIT%0d", c), 16'h9010 + 16'(4 * c), vg_reg_def::RW, 1, 0, 32'hffff, 0);
      add($sformatf("RXC_FILL%0d", c), 16'h9030 + 16'(4 * c), vg_reg_def::RO, 0, 0, 0);
    end
    add("RXC_FREE", 16'h9074, vg_reg_def::RO, 0, 0, 0, 0);
    add("RXC_PAGE_INFO", 16'h907c, vg_reg_def::RO, 0, 0, 0, 0);
    for (int c = 0; c < num_classes; c++) begin
      add($sformatf("RXC_XOFF%0d", c), 16'h9080 + 16'(4 * c), vg_reg_def::RW, 1, 32'hffff, 32'hffff);
      add($sformatf("RXC_XON%0d", c), 16'h90a0 + 16'(4 * c), vg_reg_def::RW, 1, 0, 32'hffff);
    end
    add("RXC_FC_STATUS", 16'h90c0, vg_reg_def::RO, 0, 0, 0);
    for (int i = 0; i < 16; i++) begin
      add($sformatf("RXC_UC_LO%0d", i), 16'h9100 + 16'(8 * i), vg_reg_def::RW, 0, 0, 32'hffff_ffff);
      add($sformatf("RXC_UC_HI%0d", i), 16'h9104 + 16'(8 * i), vg_reg_def::RW, 0, 0, 32'h8000_ffff);
    end
    for (int j = 0; j < 8; j++)
      add($sformatf("RXC_MC_HASH%0d", j), 16'h9200 + 16'(4 * j), vg_reg_def::RW, 0, 0, 32'hffff_ffff);
    // tsu (the time registers follow the running clock; TSU_CMD reads 0)
    add("TSU_CTRL", 16'ha000, vg_reg_def::RW, 0, 0, 32'h33);
    add("TSU_STATUS", 16'ha004, vg_reg_def::W1C, 0, 0, 32'h7);
    add("TSU_CMD", 16'ha008, vg_reg_def::W1S, 0, 0, 32'h0);
    add("TSU_TIME_NS", 16'ha010, vg_reg_def::RO, 0, 0, 0, 0, 1);
    add("TSU_TIME_SEC_LO", 16'ha014, vg_reg_def::RO, 0, 0, 0, 0, 1);
    add("TSU_TIME_SEC_HI", 16'ha018, vg_reg_def::RO, 0, 0, 0, 0, 1);
    add("TSU_TIME_FRAC", 16'ha01c, vg_reg_def::RO, 0, 0, 0, 0, 1);
    add("TSU_INCR", 16'ha020, vg_reg_def::RW, 0, 32'h028f_5c29, 32'hffff_ffff);
    add("TSU_SET_NS", 16'ha030, vg_reg_def::RW, 0, 0, 32'h3fff_ffff, 1, 0, 0, 999_999_999);
    add("TSU_SET_SEC_LO", 16'ha034, vg_reg_def::RW, 0, 0, 32'hffff_ffff);
    add("TSU_SET_SEC_HI", 16'ha038, vg_reg_def::RW, 0, 0, 32'hffff);
    add("TSU_OFS_NS", 16'ha040, vg_reg_def::RW, 0, 0, 32'h3fff_ffff, 1, 0, 0, 999_999_999);
    add("TSU_OFS_SEC_LO", 16'ha044, vg_reg_def::RW, 0, 0, 32'hffff_ffff);
    add("TSU_OFS_SEC_HI", 16'ha048, vg_reg_def::RW, 0, 0, 32'h8000_ffff);
    add("TSU_PPS_WIDTH", 16'ha050, vg_reg_def::RW, 0, 32'd39_062_500, 32'hffff_ffff);
    add("TSU_CAP_NS", 16'ha060, vg_reg_def::RO, 0, 0, 0);
    add("TSU_CAP_SEC_LO", 16'ha064, vg_reg_def::RO, 0, 0, 0);
    add("TSU_CAP_SEC_HI", 16'ha068, vg_reg_def::RO, 0, 0, 0);
    add("TSU_EGRESS_LAT", 16'ha070, vg_reg_def::RW, 1, 0, 32'hff_ffff);
    add("TSU_INGRESS_LAT", 16'ha074, vg_reg_def::RW, 1, 0, 32'hff_ffff);
    add("TSU_NO_RECORD", 16'ha084, vg_reg_def::RC, 0, 0, 0);
    add_stats(num_classes);
  endfunction

  // stats window (doc/registers.rst "stats window", counter map of the statistics unit page).
  // STATS_STATUS comes before STATS_CMD: the RO check writes ones to STATS_CMD, which starts a
  // snapshot (SNAP_DONE then reads 1). STATS_CMD reads 0. The counter RAMs have no reset, so
  // no counter has a known reset value; a low word is RW (a write stores {STATS_WR_HI, data},
  // a read returns the low word), a high word is RO (a write is ignored).
  function void add_stats(int ncls);
    int txb_n[$];
    int rxb_n[$];
    add("STATS_CTRL", 16'hb000, vg_reg_def::RW, 0, 0, 32'h3);
    add("STATS_STATUS", 16'hb008, vg_reg_def::RO, 0, 32'h10, 0);
    add("STATS_CMD", 16'hb004, vg_reg_def::RO, 0, 0, 0);
    add("STATS_OVF_COUNT", 16'hb00c, vg_reg_def::RC, 0, 0, 0);
    add("STATS_WR_HI", 16'hb010, vg_reg_def::RW, 0, 0, 32'hffff_ffff);
    for (int n = 0; n < 7; n++) begin
      txb_n.push_back(n);
      rxb_n.push_back(n);
    end
    for (int c = 0; c < ncls; c++) begin
      txb_n.push_back(16 + c);
      txb_n.push_back(32 + c);
      rxb_n.push_back(16 + c);
      rxb_n.push_back(24 + c);
      rxb_n.push_back(32 + c);
      rxb_n.push_back(40 + c);
    end
    for (int n = 0; n <= 23; n++) add_stats_counter("STATS_TXA", 16'hb400, n);
    foreach (txb_n[i]) add_stats_counter("STATS_TXB", 16'hb500, txb_n[i]);
    for (int n = 0; n <= 27; n++) add_stats_counter("STATS_RXA", 16'hb800, n);
    foreach (rxb_n[i]) add_stats_counter("STATS_RXB", 16'hb900, rxb_n[i]);
  endfunction

  function void add_stats_counter(string pipe, bit [15:0] base, int n);
    bit [15:0] a = base + 16'(8 * n);
    add($sformatf("%s%0d_LO", pipe, n), a, vg_reg_def::RW, 0, 0, 32'hffff_ffff, 0);
    add($sformatf("%s%0d_HI", pipe, n), a + 16'h4, vg_reg_def::RO, 0, 0, 0, 0);
  endfunction

  function bit defined(bit [15:0] addr);
    return by_addr.exists(addr);
  endfunction

  function vg_reg_def get(bit [15:0] addr);
    return by_addr.exists(addr) ? by_addr[addr] : null;
  endfunction
endclass
