/* Volga-MAC small driver: bring-up, address filter, interrupt service and counter reads.
 * The driver reaches the registers through two callbacks, so it runs on a CPU with the block
 * memory-mapped or on a host talking to a test harness. */
#ifndef VG_DRV_H
#define VG_DRV_H

#include <stdint.h>

struct vg_dev {
  uint32_t (*rd)(void *ctx, uint32_t addr);
  void (*wr)(void *ctx, uint32_t addr, uint32_t data);
  void *ctx;
};

enum vg_speed { VG_SPEED_10G = 0, VG_SPEED_25G = 1 };

/* Check the ID, set the speed under soft reset, set the frame lengths and enable TX and RX.
 * Returns 0, or -1 if the ID does not match or 25G was asked of a 10G-only configuration. */
int vg_init(const struct vg_dev *d, enum vg_speed speed, uint32_t max_frame_len);
/* Write unicast table entry idx (0..15) with the six octets of mac, or clear it (mac NULL). */
void vg_set_unicast(const struct vg_dev *d, unsigned idx, const uint8_t *mac);
/* Hash bin of a multicast address: low eight bits of the FCS-style CRC-32 of its six octets. */
unsigned vg_mcast_bin(const uint8_t *mac);
/* Set the hash bin of mac. */
void vg_add_multicast(const struct vg_dev *d, const uint8_t *mac);
/* Read and clear the pending interrupt causes; returns the causes that were pending. */
uint32_t vg_irq_service(const struct vg_dev *d);
/* Read 64-bit counter n of the statistics pipe at base (VG_STATS_TXA_BASE, ...): low word
 * first, which latches the high word. Reads the snapshot bank while STATS_CTRL.SNAP_SEL is set. */
uint64_t vg_stats_read(const struct vg_dev *d, uint32_t base, unsigned n);
/* Freeze all counters into the snapshot bank and wait until the snapshot is complete. */
void vg_stats_snapshot(const struct vg_dev *d);
/* Lock the static configuration until the next reset. */
void vg_lock(const struct vg_dev *d);

/* Flow-control settings: one lossless class with PFC thresholds, the other classes limited in
 * the RX buffer (integration guide, "Flow control"). */
struct vg_fc_cfg {
  unsigned lossless_class; /* class with the XOFF/XON thresholds */
  uint32_t max_frame_len;  /* MAX_FRAME_LEN, octets with FCS, every class */
  uint32_t xoff;           /* RXC_XOFF of the lossless class, pages */
  uint32_t xon;            /* RXC_XON of the lossless class, pages */
  uint32_t other_limit;    /* RXC_LIMIT of every other class, pages */
  uint32_t xoff_quanta;    /* TXFR_FC_XOFF_QUANTA, pause_quanta */
  uint32_t refresh;        /* TXFR_FC_REFRESH, pause_quanta */
};
/* Apply cfg, or with cfg NULL the integration guide's worked example for the configuration
 * (gateway or sensor port, from CONFIG): MAX_FRAME_LEN, the RX thresholds and limits, the TX
 * queue limits of the paused-class rule (the TX pages shared out equally between the
 * classes), automatic PFC and PFC reception. Call after vg_init, before vg_lock and before
 * traffic. Returns 0, or -1 if cfg is NULL and the class count is neither 8 nor 2. */
int vg_fc_setup(const struct vg_dev *d, const struct vg_fc_cfg *cfg);
/* Pages class cls may still take in the TX buffer: TXQ_LIMIT[cls] - TXQ_FILL[cls] (0 at or
 * above the limit). The paused-class rule: present a frame of cls only when its pages
 * (ceil(octets / page octets), TXQ_PAGE_INFO) plus those of the frames of cls presented since
 * this call fit in the value returned. */
unsigned vg_fc_tx_room(const struct vg_dev *d, unsigned cls);

/* Power management (power page of the microarchitecture, "Clock gating" and "Quiesce"). */
#define VG_PWR_CG_ALL ((1u << VG_PWR_NGATES) - 1u) /* every gate, PWR_CG_EN bits */
/* Set PWR_CG_HOLD to hold (0..255 cycles) and enable clock gating for the gates in mask (bit =
 * gate number, VG_GATE_*); a gate whose bit is clear keeps its clock running, except while
 * the quiesce sequencer drains or is quiesced. vg_init enables every gate with the reset hold. */
void vg_pwr_gating_enable(const struct vg_dev *d, uint32_t mask, uint32_t hold);
/* Gates whose clock runs now (PWR_CG_STATUS [8:0]). */
uint32_t vg_pwr_clocks_running(const struct vg_dev *d);
/* Sequencer state (VG_PWR_Q_RUN, _DRAIN, _QUIESCED, _DENIED); with deny_reason not NULL, the
 * reasons of the last deny: bit 0 WAKE_PENDING, bit 1 BOUND, bit 2 FC_ACTIVE. */
unsigned vg_pwr_quiesce_state(const struct vg_dev *d, unsigned *deny_reason);
/* A wake event by software (PWR_WAKE): raises wake while quiesced, denies a drain. */
void vg_pwr_wake(const struct vg_dev *d);

/* Per-stream filtering and policing (psfp unit page, "Register map"). Each table entry is
 * written whole: staging registers, then the write command. Functions return 0, or -1 for an
 * index outside the configuration (PSFP_INFO) or a field out of range. */
struct vg_psfp_sid {
  uint8_t addr[6];   /* destination address (use_sa 0) or source address (use_sa 1) */
  int use_sa;        /* 0 null stream identification, 1 source MAC and VLAN identification */
  unsigned tag;      /* 1 tagged, 2 priority (untagged or VID 0), 3 all; 0 no frame */
  unsigned vid;      /* VID for tag 1 */
  unsigned handle;   /* stream handle, 16 bits */
  int valid;
};
struct vg_psfp_filter {
  unsigned handle;   /* stream handle matched, unless any_handle */
  int any_handle;
  unsigned prio;     /* priority matched, unless any_prio */
  int any_prio;
  unsigned max_sdu;  /* maximum SDU size in octets, 0: no limit */
  int block_en;      /* StreamBlockedDueToOversizeFrameEnable */
  int gate_en;
  unsigned gate;
  int meter_en;
  unsigned meter;
  int valid;
};
struct vg_psfp_meter {
  uint64_t cir_bps;  /* committed information rate, bit/s */
  uint64_t eir_bps;  /* excess information rate, bit/s */
  uint32_t cbs;      /* committed burst size, octets (below 2^23) */
  uint32_t ebs;      /* excess burst size, octets (below 2^23) */
  int coupling;      /* CF */
  int color_aware;   /* colour from DEI */
  int drop_yellow;   /* DropOnYellow */
  int mark_red_en;   /* MarkAllFramesRedEnable */
};
/* Rate register value (mantissa [15:0], shift [20:16]) nearest to bps: mantissa * 2^-shift
 * octets per ns, the mantissa normalized to 2^15 or more where the shift allows. */
uint32_t vg_psfp_rate(uint64_t bps);
int vg_psfp_sid_write(const struct vg_dev *d, unsigned idx, const struct vg_psfp_sid *e);
int vg_psfp_filter_write(const struct vg_dev *d, unsigned idx, const struct vg_psfp_filter *f);
/* Write meter idx; its buckets start full. */
int vg_psfp_meter_write(const struct vg_dev *d, unsigned idx, const struct vg_psfp_meter *m);
/* PSFP_CTRL: enable identification (en) and the priority of untagged frames. */
void vg_psfp_enable(const struct vg_dev *d, int en, unsigned def_prio);
/* Blocked filters (bit per filter); vg_psfp_unblock clears the filters in mask. */
uint32_t vg_psfp_blocked(const struct vg_dev *d);
void vg_psfp_unblock(const struct vg_dev *d, uint32_t mask);
/* Meters in the MarkAllFramesRed state; vg_psfp_unmark_red clears the meters in mask. */
uint32_t vg_psfp_marked_red(const struct vg_dev *d);
void vg_psfp_unmark_red(const struct vg_dev *d, uint32_t mask);

/* Stream gates of per-stream filtering and policing (psfp window 0xC800; psfp page, "Stream
 * gates"). A list entry: gate state (1 open), IPV (ipv < 0: null), TimeInterval in ns (256 to
 * 999999999) and IntervalOctetMax (octet_max < 0: none; at most 2^28 - 1). */
struct vg_gate_entry {
  unsigned open;
  int ipv;
  uint32_t interval_ns;
  int32_t octet_max;
};
/* A gate's administrative schedule: list, base time, cycle time and extension. */
struct vg_gate_sched {
  const struct vg_gate_entry *list;
  unsigned len;       /* 1 to PSFP_GCL_ENTRIES */
  uint64_t base_sec;  /* 48 bits */
  uint32_t base_ns;   /* below 10^9 */
  uint32_t cycle_ns;  /* 256 to 999999999 */
  uint32_t ext_ns;    /* below 10^9 */
};
/* Write gate g's administrative list and parameters and request a config change with the gate
 * enabled; admin_open and admin_ipv (< 0: null) are the states before the list runs, inv_rx_en
 * and oct_en GateClosedDueToInvalidRxEnable and GateClosedDueToOctetsExceededEnable. Returns 0,
 * or -1 if the gate is out of range, a change is pending or a write was refused. */
int vg_gate_config(const struct vg_dev *d, unsigned g, const struct vg_gate_sched *s,
                   unsigned admin_open, int admin_ipv, unsigned inv_rx_en, unsigned oct_en);
/* Stop gate g's list (it then shows its administrative state). */
void vg_gate_disable(const struct vg_dev *d, unsigned g);
/* PSG_STATUS of gate g (VG_PSG_ST_* bits). */
uint32_t vg_gate_status(const struct vg_dev *d, unsigned g);
/* Clear gate g's closed-due-to-invalid-RX and closed-due-to-octets-exceeded states. */
void vg_gate_reopen(const struct vg_dev *d, unsigned g);
/* Read entry e of gate g's administrative (oper = 0) or operational (oper = 1) list. */
void vg_gate_read_entry(const struct vg_dev *d, unsigned g, unsigned e, unsigned oper,
                        struct vg_gate_entry *out);

/* Per stream filter counters (statistics window 0xD000): counter k (VG_SC_PSF_*) of stream
 * filter f, low word first (latches the high word); the snapshot bank while SNAP_SEL is set. */
uint64_t vg_psf_stats_read(const struct vg_dev *d, unsigned f, unsigned k);

#endif /* VG_DRV_H */
