/* Volga-MAC small driver; see vg_drv.h. */
#include "vg_drv.h"
#include "vg_regs.h"

#define REG(win, off) (VG_WIN_BASE(win) + (off))

static uint32_t rd(const struct vg_dev *d, uint32_t a) { return d->rd(d->ctx, a); }
static void wr(const struct vg_dev *d, uint32_t a, uint32_t v) { d->wr(d->ctx, a, v); }

int vg_init(const struct vg_dev *d, enum vg_speed speed, uint32_t max_frame_len)
{
  uint32_t cfg;
  uint32_t ctrl;

  if (rd(d, REG(VG_WIN_GLB, VG_GLB_ID)) != VG_GLB_ID_VALUE) {
    return -1;
  }
  cfg = rd(d, REG(VG_WIN_GLB, VG_GLB_CONFIG));
  if (speed == VG_SPEED_25G && ((cfg >> 16) & 1u) == 0u) {
    return -1;
  }
  /* The speed takes effect through the datapath soft reset. */
  ctrl = (1u << VG_MACCTL_SOFT_RST) | ((uint32_t)speed << VG_MACCTL_SPEED_25G);
  wr(d, REG(VG_WIN_GLB, VG_GLB_MAC_CTRL), ctrl);
  wr(d, REG(VG_WIN_GLB, VG_GLB_MAX_FRAME_LEN), max_frame_len);
  ctrl &= ~(1u << VG_MACCTL_SOFT_RST);
  wr(d, REG(VG_WIN_GLB, VG_GLB_MAC_CTRL), ctrl);
  /* The statistics unit clears its counters itself after the datapath reset; a snapshot or
   * clear command is taken only once that sweep is done. */
  while ((rd(d, REG(VG_WIN_STATS, VG_STATS_STATUS)) & (1u << VG_STATS_STATUS_INIT_DONE)) == 0u) {
  }
  ctrl |= (1u << VG_MACCTL_TX_EN) | (1u << VG_MACCTL_RX_EN);
  wr(d, REG(VG_WIN_GLB, VG_GLB_MAC_CTRL), ctrl);
  /* Clock gating is off at reset (a block without software runs ungated): enable it. */
  vg_pwr_gating_enable(d, VG_PWR_CG_ALL, VG_PWR_CG_HOLD_DEF);
  return 0;
}

void vg_set_unicast(const struct vg_dev *d, unsigned idx, const uint8_t *mac)
{
  uint32_t lo = 0;
  uint32_t hi = 0;

  if (idx >= VG_RXC_UC_ENTRIES) {
    return;
  }
  if (mac != 0) {
    lo = (uint32_t)mac[0] | ((uint32_t)mac[1] << 8) | ((uint32_t)mac[2] << 16) |
         ((uint32_t)mac[3] << 24);
    hi = (uint32_t)mac[4] | ((uint32_t)mac[5] << 8) | 0x80000000u;
  }
  wr(d, REG(VG_WIN_RXCLS, VG_RXC_UC_LO0 + 8u * idx), lo);
  wr(d, REG(VG_WIN_RXCLS, VG_RXC_UC_HI0 + 8u * idx), hi);
}

unsigned vg_mcast_bin(const uint8_t *mac)
{
  uint32_t crc = 0xFFFFFFFFu;
  unsigned i;
  unsigned b;

  for (i = 0; i < 6u; i++) {
    crc ^= mac[i];
    for (b = 0; b < 8u; b++) {
      crc = (crc >> 1) ^ ((crc & 1u) ? 0xEDB88320u : 0u);
    }
  }
  return (unsigned)(~crc & 0xFFu);
}

void vg_add_multicast(const struct vg_dev *d, const uint8_t *mac)
{
  unsigned bin = vg_mcast_bin(mac);
  uint32_t a = REG(VG_WIN_RXCLS, VG_RXC_MC_HASH0 + 4u * (bin >> 5));

  wr(d, a, rd(d, a) | (1u << (bin & 31u)));
}

uint32_t vg_irq_service(const struct vg_dev *d)
{
  uint32_t pending = rd(d, REG(VG_WIN_GLB, VG_GLB_IRQ_PENDING));

  wr(d, REG(VG_WIN_GLB, VG_GLB_IRQ_CAUSE), pending);
  return pending;
}

void vg_lock(const struct vg_dev *d)
{
  wr(d, REG(VG_WIN_GLB, VG_GLB_CFG_LOCK), 1u);
}

uint64_t vg_stats_read(const struct vg_dev *d, uint32_t base, unsigned n)
{
  uint32_t lo;
  uint32_t hi;

  /* The low-word read latches the high word, so the pair is one instant. */
  lo = rd(d, REG(VG_WIN_STATS, base + 8u * n));
  hi = rd(d, REG(VG_WIN_STATS, base + 8u * n + 4u));
  return ((uint64_t)hi << 32) | lo;
}

void vg_stats_snapshot(const struct vg_dev *d)
{
  wr(d, REG(VG_WIN_STATS, VG_STATS_CMD), 1u << VG_STATS_CMD_SNAPSHOT);
  while ((rd(d, REG(VG_WIN_STATS, VG_STATS_STATUS)) & (1u << VG_STATS_STATUS_SNAP_DONE)) == 0u) {
  }
}

int vg_fc_setup(const struct vg_dev *d, const struct vg_fc_cfg *cfg)
{
  /* Worked examples of the integration guide: gateway (8 classes) and sensor port (2). */
  static const struct vg_fc_cfg gateway = {6u, 1518u, 44u, 22u, 10u, 1000u, 600u};
  static const struct vg_fc_cfg sensor = {0u, 112u, 4u, 2u, 4u, 1000u, 600u};
  unsigned ncls = (rd(d, REG(VG_WIN_GLB, VG_GLB_CONFIG)) >> 8) & 0xFu;
  uint32_t tx_pages = rd(d, REG(VG_WIN_TXQ, VG_TXQ_PAGE_INFO)) >> 16;
  unsigned c;

  if (cfg == 0) {
    if (ncls == 8u) {
      cfg = &gateway;
    } else if (ncls == 2u) {
      cfg = &sensor;
    } else {
      return -1;
    }
  }
  wr(d, REG(VG_WIN_GLB, VG_GLB_MAX_FRAME_LEN), cfg->max_frame_len);
  for (c = 0; c < ncls; c++) {
    if (c == cfg->lossless_class) {
      wr(d, REG(VG_WIN_RXCLS, VG_RXC_XOFF0 + 4u * c), cfg->xoff);
      wr(d, REG(VG_WIN_RXCLS, VG_RXC_XON0 + 4u * c), cfg->xon);
    } else {
      wr(d, REG(VG_WIN_RXCLS, VG_RXC_LIMIT0 + 4u * c), cfg->other_limit);
    }
    /* A paused class holds at most its share of the TX buffer. */
    wr(d, REG(VG_WIN_TXQ, VG_TXQ_LIMIT0 + 4u * c), tx_pages / ncls);
  }
  wr(d, REG(VG_WIN_TXFR, VG_TXFR_FC_XOFF_QUANTA), cfg->xoff_quanta);
  wr(d, REG(VG_WIN_TXFR, VG_TXFR_FC_REFRESH), cfg->refresh);
  /* PFC mode and automatic flow control from the RX levels. */
  wr(d, REG(VG_WIN_TXFR, VG_TXFR_FC_CTRL), 0x3u);
  wr(d, REG(VG_WIN_RXMAC, VG_RXM_CTRL),
     (1u << VG_RXM_CTRL_FC_EN) | (1u << VG_RXM_CTRL_PFC_MODE));
  return 0;
}

unsigned vg_fc_tx_room(const struct vg_dev *d, unsigned cls)
{
  uint32_t limit = rd(d, REG(VG_WIN_TXQ, VG_TXQ_LIMIT0 + 4u * cls)) & 0xFFFFu;
  uint32_t fill = rd(d, REG(VG_WIN_TXQ, VG_TXQ_FILL0 + 4u * cls)) & 0xFFFFu;

  return (fill >= limit) ? 0u : (unsigned)(limit - fill);
}

void vg_pwr_gating_enable(const struct vg_dev *d, uint32_t mask, uint32_t hold)
{
  /* The hold first, so that no gate closes on the old hold after it is enabled. */
  wr(d, REG(VG_WIN_GLB, VG_GLB_PWR_CG_HOLD), hold & 0xFFu);
  wr(d, REG(VG_WIN_GLB, VG_GLB_PWR_CG_EN), mask & VG_PWR_CG_ALL);
}

uint32_t vg_pwr_clocks_running(const struct vg_dev *d)
{
  return rd(d, REG(VG_WIN_GLB, VG_GLB_PWR_CG_STATUS)) & VG_PWR_CG_ALL;
}

unsigned vg_pwr_quiesce_state(const struct vg_dev *d, unsigned *deny_reason)
{
  uint32_t st = rd(d, REG(VG_WIN_GLB, VG_GLB_PWR_Q_STATUS));

  if (deny_reason != 0) {
    *deny_reason = (unsigned)((st >> VG_PWR_Q_REASON_LSB) & 0x7u);
  }
  return (unsigned)(st & 0x3u);
}

void vg_pwr_wake(const struct vg_dev *d)
{
  wr(d, REG(VG_WIN_GLB, VG_GLB_PWR_WAKE), 1u);
}

/* Table sizes from PSFP_INFO: [7:0] identification entries, [15:8] filters, [23:16] meters. */
static unsigned psfp_size(const struct vg_dev *d, unsigned field)
{
  return (rd(d, REG(VG_WIN_PSFP, VG_PSFP_INFO)) >> (8u * field)) & 0xffu;
}

uint32_t vg_psfp_rate(uint64_t bps)
{
  const uint64_t per_ns = 8000000000ull; /* bit/s of one octet per ns */
  uint64_t q = bps / per_ns;
  uint64_t r = bps % per_ns;
  uint64_t m = 0;
  unsigned s;

  /* Largest shift that keeps the rounded mantissa within 16 bits; r << 31 fits 64 bits. */
  for (s = 31u;; s--) {
    m = (q << s) + (((r << s) + per_ns / 2u) / per_ns);
    if (m < 0x10000u || s == 0u) {
      break;
    }
  }
  if (m > 0xffffu) {
    m = 0xffffu;
  }
  return (uint32_t)m | ((uint32_t)s << VG_PSFP_MTR_SHIFT_LSB);
}

int vg_psfp_sid_write(const struct vg_dev *d, unsigned idx, const struct vg_psfp_sid *e)
{
  uint32_t w0;
  uint32_t w1;
  uint32_t w2;

  if (idx >= psfp_size(d, 0u) || e->tag > 3u || e->vid > 0xfffu || e->handle > 0xffffu) {
    return -1;
  }
  w0 = (uint32_t)e->addr[0] | ((uint32_t)e->addr[1] << 8) | ((uint32_t)e->addr[2] << 16) |
       ((uint32_t)e->addr[3] << 24);
  w1 = (uint32_t)e->addr[4] | ((uint32_t)e->addr[5] << 8) |
       ((e->use_sa ? 1u : 0u) << VG_PSFP_SID_TYPE) | (e->tag << VG_PSFP_SID_TAG_LSB) |
       ((e->valid ? 1u : 0u) << VG_PSFP_SID_VALID);
  w2 = e->vid | (e->handle << VG_PSFP_SID_HANDLE_LSB);
  wr(d, REG(VG_WIN_PSFP, VG_PSFP_SID_STG0), w0);
  wr(d, REG(VG_WIN_PSFP, VG_PSFP_SID_STG1), w1);
  wr(d, REG(VG_WIN_PSFP, VG_PSFP_SID_STG2), w2);
  wr(d, REG(VG_WIN_PSFP, VG_PSFP_SID_WR), idx);
  return 0;
}

int vg_psfp_filter_write(const struct vg_dev *d, unsigned idx, const struct vg_psfp_filter *f)
{
  uint32_t w0;
  uint32_t w1;
  uint32_t w2;

  if (idx >= psfp_size(d, 1u) || f->handle > 0xffffu || f->prio > 7u || f->max_sdu > 0x3fffu ||
      f->gate > 7u || f->meter > 15u) {
    return -1;
  }
  w0 = f->handle | ((f->any_handle ? 1u : 0u) << VG_PSFP_FLT_ANY_HANDLE) |
       (f->prio << VG_PSFP_FLT_PRIO_LSB) | ((f->any_prio ? 1u : 0u) << VG_PSFP_FLT_ANY_PRIO) |
       ((f->valid ? 1u : 0u) << VG_PSFP_FLT_VALID);
  w1 = f->max_sdu | ((f->block_en ? 1u : 0u) << VG_PSFP_FLT_BLOCK_EN);
  w2 = f->gate | ((f->gate_en ? 1u : 0u) << VG_PSFP_FLT_GATE_EN) |
       (f->meter << VG_PSFP_FLT_METER_LSB) | ((f->meter_en ? 1u : 0u) << VG_PSFP_FLT_METER_EN);
  wr(d, REG(VG_WIN_PSFP, VG_PSFP_FLT_STG0), w0);
  wr(d, REG(VG_WIN_PSFP, VG_PSFP_FLT_STG1), w1);
  wr(d, REG(VG_WIN_PSFP, VG_PSFP_FLT_STG2), w2);
  wr(d, REG(VG_WIN_PSFP, VG_PSFP_FLT_WR), idx);
  return 0;
}

int vg_psfp_meter_write(const struct vg_dev *d, unsigned idx, const struct vg_psfp_meter *m)
{
  uint32_t flags;

  if (idx >= psfp_size(d, 2u) || m->cbs > 0x7fffffu || m->ebs > 0x7fffffu) {
    return -1;
  }
  flags = ((m->coupling ? 1u : 0u) << VG_PSFP_MTR_CF) |
          ((m->color_aware ? 1u : 0u) << VG_PSFP_MTR_COLOR_AWARE) |
          ((m->drop_yellow ? 1u : 0u) << VG_PSFP_MTR_DROP_YELLOW) |
          ((m->mark_red_en ? 1u : 0u) << VG_PSFP_MTR_MARK_RED_EN);
  wr(d, REG(VG_WIN_PSFP, VG_PSFP_MTR_STG0), vg_psfp_rate(m->cir_bps));
  wr(d, REG(VG_WIN_PSFP, VG_PSFP_MTR_STG1), vg_psfp_rate(m->eir_bps));
  wr(d, REG(VG_WIN_PSFP, VG_PSFP_MTR_STG2), m->cbs);
  wr(d, REG(VG_WIN_PSFP, VG_PSFP_MTR_STG3), m->ebs);
  wr(d, REG(VG_WIN_PSFP, VG_PSFP_MTR_STG4), flags);
  wr(d, REG(VG_WIN_PSFP, VG_PSFP_MTR_WR), idx);
  return 0;
}

void vg_psfp_enable(const struct vg_dev *d, int en, unsigned def_prio)
{
  wr(d, REG(VG_WIN_PSFP, VG_PSFP_CTRL),
     ((en ? 1u : 0u) << VG_PSFP_CTRL_EN) | ((def_prio & 7u) << VG_PSFP_CTRL_PRIO_LSB));
}

uint32_t vg_psfp_blocked(const struct vg_dev *d)
{
  return rd(d, REG(VG_WIN_PSFP, VG_PSFP_FLT_BLOCK));
}

void vg_psfp_unblock(const struct vg_dev *d, uint32_t mask)
{
  wr(d, REG(VG_WIN_PSFP, VG_PSFP_FLT_BLOCK), mask);
}

uint32_t vg_psfp_marked_red(const struct vg_dev *d)
{
  return rd(d, REG(VG_WIN_PSFP, VG_PSFP_MTR_RED));
}

void vg_psfp_unmark_red(const struct vg_dev *d, uint32_t mask)
{
  wr(d, REG(VG_WIN_PSFP, VG_PSFP_MTR_RED), mask);
}

/* Stream gates. Gate g's block and the list registers are in the psfp window. */
#define PSG(g, off) REG(VG_WIN_PSFP, VG_PSG_BASE + VG_PSG_STRIDE * (g) + (off))
#define PSGL(off) REG(VG_WIN_PSFP, (off))

static int gate_count(const struct vg_dev *d)
{
  return (int)(rd(d, PSGL(VG_PSG_INFO)) & 0xFu);
}

int vg_gate_config(const struct vg_dev *d, unsigned g, const struct vg_gate_sched *s,
                   unsigned admin_open, int admin_ipv, unsigned inv_rx_en, unsigned oct_en)
{
  uint32_t ctrl;
  unsigned e;

  if ((int)g >= gate_count(d)) {
    return -1;
  }
  if ((vg_gate_status(d, g) >> VG_PSG_ST_PENDING) & 1u) {
    return -1;
  }
  /* Each entry through the staging registers, committed whole by PSG_ENT_WR. */
  for (e = 0; e < s->len; e++) {
    const struct vg_gate_entry *x = &s->list[e];
    uint32_t c = (x->open ? 1u : 0u);

    if (x->ipv >= 0) {
      c |= 2u | (((uint32_t)x->ipv & 7u) << 2);
    }
    if (x->octet_max >= 0) {
      c |= 0x20u;
    }
    wr(d, PSGL(VG_PSG_ENT_CTRL), c);
    wr(d, PSGL(VG_PSG_ENT_INTERVAL), x->interval_ns);
    wr(d, PSGL(VG_PSG_ENT_OCTMAX), (x->octet_max >= 0) ? (uint32_t)x->octet_max : 0u);
    wr(d, PSGL(VG_PSG_ENT_WR), (g << 8) | e);
  }
  wr(d, PSG(g, VG_PSG_ADMIN_LEN), s->len);
  wr(d, PSG(g, VG_PSG_ADMIN_BASE_NS), s->base_ns);
  wr(d, PSG(g, VG_PSG_ADMIN_BASE_S_LO), (uint32_t)s->base_sec);
  wr(d, PSG(g, VG_PSG_ADMIN_BASE_S_HI), (uint32_t)(s->base_sec >> 32) & 0xFFFFu);
  wr(d, PSG(g, VG_PSG_ADMIN_CYCLE), s->cycle_ns);
  wr(d, PSG(g, VG_PSG_ADMIN_CYC_EXT), s->ext_ns);
  ctrl = (1u << VG_PSG_CTRL_EN) | (1u << VG_PSG_CTRL_CHANGE) |
         ((admin_open ? 1u : 0u) << VG_PSG_CTRL_STATE) |
         ((inv_rx_en ? 1u : 0u) << VG_PSG_CTRL_INV_EN) | ((oct_en ? 1u : 0u) << VG_PSG_CTRL_OCT_EN);
  if (admin_ipv >= 0) {
    ctrl |= (1u << VG_PSG_CTRL_IPV_V) | (((uint32_t)admin_ipv & 7u) << VG_PSG_CTRL_IPV_LSB);
  }
  wr(d, PSG(g, VG_PSG_CTRL), ctrl);
  /* The list registers answer with PSLVERR on a refused write; the driver sees it only as the
   * change not becoming pending. */
  return ((vg_gate_status(d, g) >> VG_PSG_ST_PENDING) & 1u) ? 0 : -1;
}

void vg_gate_disable(const struct vg_dev *d, unsigned g)
{
  uint32_t ctrl = rd(d, PSG(g, VG_PSG_CTRL));

  wr(d, PSG(g, VG_PSG_CTRL), ctrl & ~((1u << VG_PSG_CTRL_EN) | (1u << VG_PSG_CTRL_CHANGE)));
}

uint32_t vg_gate_status(const struct vg_dev *d, unsigned g)
{
  return rd(d, PSG(g, VG_PSG_STATUS));
}

void vg_gate_reopen(const struct vg_dev *d, unsigned g)
{
  wr(d, PSG(g, VG_PSG_STATUS), (1u << VG_PSG_ST_CLOSED_INV) | (1u << VG_PSG_ST_CLOSED_OCT));
}

void vg_gate_read_entry(const struct vg_dev *d, unsigned g, unsigned e, unsigned oper,
                        struct vg_gate_entry *out)
{
  uint32_t c;

  wr(d, PSGL(VG_PSG_ENT_RD), (g << 8) | e | ((oper ? 1u : 0u) << VG_PSG_RD_BANK));
  c = rd(d, PSGL(VG_PSG_RD_CTRL));
  out->open = c & 1u;
  out->ipv = (c & 2u) ? (int)((c >> 2) & 7u) : -1;
  out->interval_ns = rd(d, PSGL(VG_PSG_RD_INTERVAL));
  out->octet_max = (c & 0x20u) ? (int32_t)rd(d, PSGL(VG_PSG_RD_OCTMAX)) : -1;
}

uint64_t vg_psf_stats_read(const struct vg_dev *d, unsigned f, unsigned k)
{
  uint32_t a = REG(VG_WIN_STATS_PSF, VG_STATS_PSF_STRIDE * f + 8u * k);
  uint32_t lo = rd(d, a);
  uint32_t hi = rd(d, a + 4u);

  return ((uint64_t)hi << 32) | lo;
}
