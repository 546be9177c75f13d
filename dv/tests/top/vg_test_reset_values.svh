// reset_values / sensor_reset_values: the value of every readable register with a reset value
// in the register map (doc/registers.rst, and the psfp unit page's register map for 0xC000 ..
// 0xC7FF), read after power-on from random initial state (+verilator+rand+reset+2, every
// variable the design does not reset starts random; several seeds). The table below is typed
// from the reset columns of those pages, one line per register: address, reset value and the
// bits compared. The SerDes is silent (no signal, no block lock), so nothing that the line
// drives changes after reset; the reads start 2000 core cycles after the resets are released
// (after the statistics unit's init sweep, whose end the STATS_STATUS reset column gives).
// Values the pages give per configuration are derived from CONFIG (classes NC, shapers NS,
// GCL entries GE, buffer sizes) and from the psfp unit page's parameter table (gateway: 32
// identification entries, 32 filters, 16 meters, 8 gates of 16 entries; sensor port: 8, 8, 4,
// 2 gates of 8 entries); page counts ("pages" in the reset column) from TXQ_PAGE_INFO and
// RXC_PAGE_INFO, whose page octets times pages must be the buffer size of CONFIG.
// Not compared: registers whose reset column is "-" (status that follows the line or the
// clock: LINK_STATUS, PWR_CG_STATUS, PTX_STATUS, PRX_STATUS, PRX_FEC_STATUS, RA_STATUS,
// TXQ_TX_SPACE, TSEL_STATUS, TXMM_STATUS, TSU_TIME_NS, the write commands SID_WR,
// FLT_WR, MTR_WR, FLT_RD, MTR_RD that the psfp page gives no read value, and the statistics
// counters, whose RAMs have no reset); the counters of line events that a silent line may
// give (PRX_ERR_BLOCKS, PRX_INVALID_SH, PTX_IDLE_INSERTS, RA_IDLE_DEL, RA_IDLE_INS,
// RA_SEQ_DEL); and in IRQ_CAUSE the four link-change causes [3:0], which the link state after
// reset may set. PSG_STATUS resets to 0x00000003: STATE and OPEN
// are the administrative state of PSG_CTRL's reset value (open).
class vg_test_reset_values extends vg_test_base;
  typedef struct {
    string     name;
    bit [15:0] addr;
    bit [31:0] val;
    bit [31:0] mask;
  } rv_t;

  rv_t tab[$];
  int  n_checked = 0;

  function new(string name, vg_env env);
    super.new(name, env);
    watchdog_cycles = 3_000_000;
  endfunction

  function void r(string name, bit [15:0] addr, bit [31:0] val, bit [31:0] mask = 32'hffff_ffff);
    rv_t e;
    e.name = name;
    e.addr = addr;
    e.val = val;
    e.mask = mask;
    tab.push_back(e);
  endfunction

  // The table of the register map's reset column; txq_pages and rxc_pages from the page
  // information registers.
  function void build(int txq_pages, int rxc_pages);
    bit [31:0] cfg = env.regs.config_val;
    int        nc = int'(cfg[11:8]);
    int        ns = int'(cfg[15:12]);
    int        ge = 1 << cfg[31:28];
    int        tx_kb = 1 << cfg[23:20];
    bit [31:0] ncmask = (32'h1 << nc) - 1;
    bit        gw = (nc == 8);
    int        p_sid = gw ? 32 : 8;
    int        p_flt = gw ? 32 : 8;
    int        p_mtr = gw ? 16 : 4;
    int        p_gt = gw ? 8 : 2;
    int        p_ge = gw ? 16 : 8;
    // pwr (0x0000)
    r("ID", 16'h0000, 32'h5647_4d43);
    r("VERSION", 16'h0004, 32'h0001_0000);
    r("CONFIG", 16'h0008, cfg);
    r("MAC_CTRL", 16'h0010, 32'h0);
    r("MAX_FRAME_LEN", 16'h0014, 32'd1518);
    r("JABBER_LEN", 16'h0018, 32'd9728);
    r("CFG_LOCK", 16'h001c, 32'h0);
    r("IRQ_CAUSE", 16'h0020, 32'h0, 32'hffff_fff0);
    r("IRQ_MASK", 16'h0024, 32'h0);
    r("IRQ_PENDING", 16'h002c, 32'h0);
    r("SCRATCH", 16'h0030, 32'h0);
    r("PWR_CG_EN", 16'h0040, 32'h0);
    r("PWR_CG_HOLD", 16'h0044, 32'd16);
    r("PWR_Q_STATUS", 16'h004c, 32'h0);
    r("PWR_WAKE", 16'h0050, 32'h0);
    // The maximum frame time at 10G for MAX_FRAME_LEN 1518 plus 100 core cycles: 1538
    // octets with preamble and IPG at 3.2 octets per cycle, ceil(1538 x 5 / 16) + 100.
    r("PWR_Q_BOUND", 16'h0054, 32'd581);
    r("PWR_Q_TIME", 16'h0058, 32'h0);
    // pcs_tx (0x1000)
    r("PTX_CTRL", 16'h1000, 32'h0);
    r("PTX_ERR_BLOCKS", 16'h1010, 32'h0);
    r("PTX_UNDERFLOWS", 16'h1018, 32'h0);
    r("PTX_TS_DROPS", 16'h101c, 32'h0);
    // pcs_rx (0x2000)
    r("PRX_BER_THRESH", 16'h2004, 32'd16);
    r("PRX_BER_TIMER_10G", 16'h2008, 32'd20142);
    r("PRX_BER_TIMER_25G", 16'h200c, 32'd50354);
    r("PRX_BER_COUNT", 16'h2024, 32'h0);
    r("PRX_LOCK_LOSSES", 16'h2028, 32'h0);
    r("PRX_HI_BER_EVENTS", 16'h2030, 32'h0);
    r("PRX_FEC_CTRL", 16'h2040, 32'h0);
    r("PRX_FEC_LOCK", 16'h2044, 32'h0000_0804);
    r("PRX_FEC_ABILITY", 16'h2048, 32'h3);  // both configurations have FEC
    r("PRX_FEC_CORRECTED", 16'h2050, 32'h0);
    r("PRX_FEC_UNCORRECTED", 16'h2054, 32'h0);
    r("PRX_FEC_LOCK_LOSSES", 16'h2058, 32'h0);
    // rxra (0x3000)
    r("RA_CTRL", 16'h3000, 32'h1);
    r("RA_OVERFLOW", 16'h301c, 32'h0);
    r("RA_UNDERFLOW", 16'h3020, 32'h0);
    // txq (0x4000)
    r("TXQ_CT_EN", 16'h4000, 32'h0);
    r("TXQ_CT_THRESH", 16'h4004, (tx_kb >= 64) ? 32'd32 : 32'd16);
    r("TXQ_FREE", 16'h4008, 32'(txq_pages));
    for (int c = 0; c < nc; c++) begin
      r($sformatf("TXQ_LIMIT%0d", c), 16'h4010 + 16'(4 * c), 32'(txq_pages));
      r($sformatf("TXQ_FILL%0d", c), 16'h4030 + 16'(4 * c), 32'h0);
    end
    // tsel (0x5000)
    r("TSEL_PMAC_MAP", 16'h5000, 32'h0);
    r("GCL_CTRL", 16'h5010, 32'h0);
    r("GCL_STATUS", 16'h5014, 32'h0);
    r("GCL_ADMIN_GATES", 16'h5018, ncmask);
    r("GCL_ADMIN_LIST_LEN", 16'h501c, 32'h1);
    r("GCL_ADMIN_BASE_NS", 16'h5020, 32'h0);
    r("GCL_ADMIN_BASE_SEC_LO", 16'h5024, 32'h0);
    r("GCL_ADMIN_BASE_SEC_HI", 16'h5028, 32'h0);
    r("GCL_ADMIN_CYCLE", 16'h502c, 32'd1_000_000);
    r("GCL_ADMIN_CYCLE_EXT", 16'h5030, 32'h0);
    r("GCL_HOLD_ADV", 16'h5034, 32'h0);
    r("GCL_REL_ADV", 16'h5038, 32'h0);
    r("GCL_GB_MARGIN", 16'h503c, 32'd256);
    r("GCL_OPER_LIST_LEN", 16'h5040, 32'h0);
    r("GCL_OPER_BASE_NS", 16'h5044, 32'h0);
    r("GCL_OPER_BASE_SEC_LO", 16'h5048, 32'h0);
    r("GCL_OPER_BASE_SEC_HI", 16'h504c, 32'h0);
    r("GCL_OPER_CYCLE", 16'h5050, 32'h0);
    r("GCL_OPER_CYCLE_EXT", 16'h5054, 32'h0);
    r("GCL_CCT_NS", 16'h5058, 32'h0);
    r("GCL_CCT_SEC_LO", 16'h505c, 32'h0);
    r("GCL_CCT_SEC_HI", 16'h5060, 32'h0);
    r("GCL_CFG_CHANGE_ERR", 16'h5064, 32'h0);
    r("GCL_LATE", 16'h5068, 32'h0);
    r("GCL_ACC_ADDR", 16'h5070, 32'h0);
    r("GCL_ACC_GATES", 16'h5074, 32'h0);
    r("GCL_ACC_INTERVAL", 16'h5078, 32'h0);
    r("GCL_ACC_CMD", 16'h507c, 32'h0);
    r("GCL_RD_GATES", 16'h5080, 32'h0);
    r("GCL_RD_INTERVAL", 16'h5084, 32'h0);
    r("GCL_RD_END", 16'h5088, 32'h0);
    for (int s = 0; s < ns; s++) begin
      bit [15:0] b = 16'h5100 + 16'(32 * s);
      r($sformatf("CBS_CTRL%0d", s), b, 32'h0);
      r($sformatf("CBS_IDLE_SLOPE%0d", s), b + 16'h4, 32'h0);
      r($sformatf("CBS_SEND_SLOPE%0d", s), b + 16'h8, 32'h0);
      r($sformatf("CBS_HI_CREDIT%0d", s), b + 16'hc, 32'h0);
      r($sformatf("CBS_LO_CREDIT%0d", s), b + 16'h10, 32'h0);
      r($sformatf("CBS_CREDIT%0d", s), b + 16'h14, 32'h0);
    end
    if (ns > 0) r("CBS_LINE_OVH", 16'h5180, 32'd24);
    // txmm (0x6000)
    r("TXMM_CTRL", 16'h6000, 32'h0);
    r("TXMM_VERIFY_TIME", 16'h6008, 32'd10);
    r("TXMM_VERIFY_LIMIT", 16'h600c, 32'd3);
    r("TXMM_MS_CYCLES", 16'h6010, 32'd390625);
    // txfr (0x7000)
    r("TXFR_CTRL", 16'h7000, 32'h0000_0c01);
    r("TXFR_FC_CTRL", 16'h7004, 32'h0);
    r("TXFR_FC_STATUS", 16'h7008, 32'h0);
    r("TXFR_FC_SEND", 16'h700c, 32'h0);
    r("TXFR_FC_SA_LO", 16'h7030, 32'h0);
    r("TXFR_FC_SA_HI", 16'h7034, 32'h0);
    r("TXFR_FC_XOFF_QUANTA", 16'h7038, 32'h0000_ffff);
    r("TXFR_FC_REFRESH", 16'h703c, 32'h0000_7fff);
    // rxmac (0x8000)
    r("RXM_CTRL", 16'h8000, 32'h1);
    r("RXM_STATION_LO", 16'h8004, 32'h0);
    r("RXM_STATION_HI", 16'h8008, 32'h0);
    r("RXM_FC_STATUS", 16'h800c, 32'h0);
    // rxcls (0x9000)
    r("RXC_CTRL", 16'h9000, 32'h4);
    r("RXC_PCP_MAP", 16'h9004, 32'h00fa_c688);
    for (int c = 0; c < nc; c++) begin
      r($sformatf("RXC_LIMIT%0d", c), 16'h9010 + 16'(4 * c), 32'(rxc_pages));
      r($sformatf("RXC_FILL%0d", c), 16'h9030 + 16'(4 * c), 32'h0);
      r($sformatf("RXC_XOFF%0d", c), 16'h9080 + 16'(4 * c), 32'h0000_ffff);
      r($sformatf("RXC_XON%0d", c), 16'h90a0 + 16'(4 * c), 32'h0);
    end
    r("RXC_FREE", 16'h9074, 32'(rxc_pages - 2));
    r("RXC_FC_STATUS", 16'h90c0, 32'h0);
    for (int i = 0; i < 16; i++) begin
      r($sformatf("RXC_UC_LO%0d", i), 16'h9100 + 16'(8 * i), 32'h0);
      r($sformatf("RXC_UC_HI%0d", i), 16'h9104 + 16'(8 * i), 32'h0);
    end
    for (int j = 0; j < 8; j++) r($sformatf("RXC_MC_HASH%0d", j), 16'h9200 + 16'(4 * j), 32'h0);
    // tsu (0xA000)
    r("TSU_CTRL", 16'ha000, 32'h0);
    r("TSU_STATUS", 16'ha004, 32'h0);
    r("TSU_CMD", 16'ha008, 32'h0);
    // The latched time registers before any TSU_TIME_NS read (this table does not read it).
    r("TSU_TIME_SEC_LO", 16'ha014, 32'h0);
    r("TSU_TIME_SEC_HI", 16'ha018, 32'h0);
    r("TSU_TIME_FRAC", 16'ha01c, 32'h0);
    r("TSU_INCR", 16'ha020, 32'h028f_5c29);
    r("TSU_SET_NS", 16'ha030, 32'h0);
    r("TSU_SET_SEC_LO", 16'ha034, 32'h0);
    r("TSU_SET_SEC_HI", 16'ha038, 32'h0);
    r("TSU_OFS_NS", 16'ha040, 32'h0);
    r("TSU_OFS_SEC_LO", 16'ha044, 32'h0);
    r("TSU_OFS_SEC_HI", 16'ha048, 32'h0);
    r("TSU_PPS_WIDTH", 16'ha050, 32'd39_062_500);
    r("TSU_CAP_NS", 16'ha060, 32'h0);
    r("TSU_CAP_SEC_LO", 16'ha064, 32'h0);
    r("TSU_CAP_SEC_HI", 16'ha068, 32'h0);
    r("TSU_EGRESS_LAT", 16'ha070, 32'h0);
    r("TSU_INGRESS_LAT", 16'ha074, 32'h0);
    r("TSU_NO_RECORD", 16'ha084, 32'h0);
    // stats (0xB000): STATS_STATUS after the init sweep
    r("STATS_CTRL", 16'hb000, 32'h0);
    r("STATS_CMD", 16'hb004, 32'h0);
    r("STATS_STATUS", 16'hb008, 32'h10);
    r("STATS_OVF_COUNT", 16'hb00c, 32'h0);
    r("STATS_WR_HI", 16'hb010, 32'h0);
    // psfp (0xC000 .. 0xC7FF, psfp unit page)
    r("PSFP_CTRL", 16'hc000, 32'h0);
    r("PSFP_INFO", 16'hc004, 32'(p_sid) | (32'(p_flt) << 8) | (32'(p_mtr) << 16) |
      (32'(p_gt) << 24));
    r("PSFP_FLT_BLOCK", 16'hc008, 32'h0);
    r("PSFP_MTR_RED", 16'hc00c, 32'h0);
    for (int i = 0; i < 3; i++) begin
      r($sformatf("SID_STG%0d", i), 16'hc100 + 16'(4 * i), 32'h0);
      r($sformatf("SID_RB%0d", i), 16'hc114 + 16'(4 * i), 32'h0);
      r($sformatf("FLT_STG%0d", i), 16'hc200 + 16'(4 * i), 32'h0);
      r($sformatf("FLT_RB%0d", i), 16'hc214 + 16'(4 * i), 32'h0);
    end
    r("SID_WR", 16'hc10c, 32'h0);  // "reads 0"
    r("SID_RD", 16'hc110, 32'h0);
    for (int i = 0; i < 5; i++) begin
      r($sformatf("MTR_STG%0d", i), 16'hc300 + 16'(4 * i), 32'h0);
      r($sformatf("MTR_RB%0d", i), 16'hc31c + 16'(4 * i), 32'h0);
    end
    r("MTR_RB5", 16'hc330, 32'h0);
    r("MTR_RB6", 16'hc334, 32'h0);
    // psfp stream gates (0xC800 ..): every gate's block, then the shared registers
    for (int g = 0; g < p_gt; g++) begin
      bit [15:0] b = 16'hc800 + 16'(16'h80 * g);
      r($sformatf("PSG_CTRL%0d", g), b + 16'h00, 32'h10);
      r($sformatf("PSG_STATUS%0d", g), b + 16'h04, 32'h0000_0003);
      r($sformatf("PSG_ADMIN_LEN%0d", g), b + 16'h08, 32'h1);
      r($sformatf("PSG_ADMIN_BASE_NS%0d", g), b + 16'h0c, 32'h0);
      r($sformatf("PSG_ADMIN_BASE_S_LO%0d", g), b + 16'h10, 32'h0);
      r($sformatf("PSG_ADMIN_BASE_S_HI%0d", g), b + 16'h14, 32'h0);
      r($sformatf("PSG_ADMIN_CYCLE%0d", g), b + 16'h18, 32'd1000);
      r($sformatf("PSG_ADMIN_CYC_EXT%0d", g), b + 16'h1c, 32'h0);
      r($sformatf("PSG_OPER_LEN%0d", g), b + 16'h20, 32'h0);
      r($sformatf("PSG_OPER_BASE_NS%0d", g), b + 16'h24, 32'h0);
      r($sformatf("PSG_OPER_BASE_S_LO%0d", g), b + 16'h28, 32'h0);
      r($sformatf("PSG_OPER_BASE_S_HI%0d", g), b + 16'h2c, 32'h0);
      r($sformatf("PSG_OPER_CYCLE%0d", g), b + 16'h30, 32'h0);
      r($sformatf("PSG_OPER_CYC_EXT%0d", g), b + 16'h34, 32'h0);
      r($sformatf("PSG_CCT_NS%0d", g), b + 16'h38, 32'h0);
      r($sformatf("PSG_CCT_S_LO%0d", g), b + 16'h3c, 32'h0);
      r($sformatf("PSG_CCT_S_HI%0d", g), b + 16'h40, 32'h0);
    end
    r("PSG_INFO", 16'hcc00, 32'(p_gt) | (32'(p_ge) << 8), 32'h0000_1f0f);
    r("PSG_ENT_CTRL", 16'hcc04, 32'h0);
    r("PSG_ENT_INTERVAL", 16'hcc08, 32'd256);
    r("PSG_ENT_OCTMAX", 16'hcc0c, 32'h0);
    r("PSG_ENT_WR", 16'hcc10, 32'h0);
    r("PSG_ENT_RD", 16'hcc14, 32'h0);
    r("PSG_RD_CTRL", 16'hcc18, 32'h0);
    r("PSG_RD_INTERVAL", 16'hcc1c, 32'h0);
    r("PSG_RD_OCTMAX", 16'hcc20, 32'h0);
  endfunction

  virtual task run();
    bit [31:0] cfg = env.regs.config_val;
    bit [31:0] tpi;
    bit [31:0] rpi;
    int        bad = 0;
    power_on(1'b0, 0.0, vg_serdes::SILENT);
    env.g_core.wait_cycles(2000);
    // Page counts: page octets x pages is the buffer of CONFIG.
    env.reg_read(16'h400c, tpi);
    env.reg_read(16'h907c, rpi);
    if (longint'(tpi[15:0]) * longint'(tpi[31:16]) != (longint'(1) << cfg[23:20]) * 1024)
      fail($sformatf("TXQ_PAGE_INFO 0x%08x: %0d x %0d octets, CONFIG gives %0d KB", tpi,
                     tpi[15:0], tpi[31:16], 1 << cfg[23:20]));
    if (longint'(rpi[15:0]) * longint'(rpi[31:16]) != (longint'(1) << cfg[27:24]) * 1024)
      fail($sformatf("RXC_PAGE_INFO 0x%08x: %0d x %0d octets, CONFIG gives %0d KB", rpi,
                     rpi[15:0], rpi[31:16], 1 << cfg[27:24]));
    build(int'(tpi[31:16]), int'(rpi[31:16]));
    foreach (tab[i]) begin
      bit [31:0] v;
      env.reg_read(tab[i].addr, v);
      n_checked++;
      if ((v & tab[i].mask) != (tab[i].val & tab[i].mask)) begin
        bad++;
        fail($sformatf("%s (0x%04x) = 0x%08x after power-on, reset value 0x%08x (bits 0x%08x)",
                       tab[i].name, tab[i].addr, v, tab[i].val, tab[i].mask));
      end
    end
    $display("INFO  %s: %0d registers read, %0d differ from the reset column", name, n_checked,
             bad);
    vg_report::metric("reset_values_checked", n_checked, "registers");
  endtask
endclass
