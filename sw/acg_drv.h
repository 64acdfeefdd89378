/*
 * acg_drv.h: small C driver of the Acadia-GNSS block over caller-supplied register and
 * memory hooks (no operating system, no allocation, no waiting of its own: every call
 * returns at once, and functions that poll for a state say so and are called again).
 *
 * Register hooks return 0 for an OKAY response and non-zero for SLVERR (the block answers
 * SLVERR for unmapped offsets, for refused operations such as a CLAIM of a channel that is
 * not FREE, and while a clock domain is held in reset). The memory hook reads system memory
 * that the results DMA writes (ring contents). Addresses of registers are the block's
 * 20-bit byte addresses (the caller adds the block's place in its own address map).
 */
#ifndef ACG_DRV_H
#define ACG_DRV_H

#include <stdint.h>

#include "acg_regs.h"

/* Return codes */
#define ACG_OK         0
#define ACG_E_BUS      (-1) /* a register access answered SLVERR */
#define ACG_E_ID       (-2) /* identification or version not this block's */
#define ACG_E_RESET    (-3) /* a clock domain is held in reset */
#define ACG_E_STATE    (-4) /* the unit is not in a state that allows the operation */
#define ACG_E_ARG      (-5) /* an argument is out of its range */
#define ACG_E_EMPTY    (-6) /* no complete record in the ring */
#define ACG_E_FORMAT   (-7) /* a record has an unexpected TYPE or length */
#define ACG_E_REFUSED  (-8) /* the block refused the operation (SLVERR on a command) */
#define ACG_E_AGAIN    (-9) /* not finished yet: call again */

typedef struct {
  int (*rd32)(void *ctx, uint32_t addr, uint32_t *val);
  int (*wr32)(void *ctx, uint32_t addr, uint32_t val);
  void (*mem_rd)(void *ctx, uint64_t addr, void *buf, uint32_t len);
  void *ctx;
} acg_hooks_t;

/* Software side of one ring: its memory placement and the read index software owns */
typedef struct {
  uint64_t base;      /* 4 KiB aligned system address */
  uint32_t size_log2; /* 12 .. 24 */
  uint32_t rd_idx;    /* next byte software reads, a multiple of 16 */
} acg_ring_t;

typedef struct {
  acg_hooks_t hooks;
  uint32_t config_id;
  uint32_t ports, smp4, chans, fingers, lanes, lane8, sections, bins;
  acg_ring_t ring[ACG_RINGS];
} acg_dev_t;

/* Initialization: identification, version, configuration, reset check of the sample and
 * core domains; interrupts disabled and cleared. */
int acg_init(acg_dev_t *d, const acg_hooks_t *hooks);

/* Ring index arithmetic (pure; indices are byte offsets, multiples of 16, below SIZE) */
uint32_t acg_ring_idx_add(uint32_t idx, uint32_t bytes, uint32_t size_log2);
uint32_t acg_ring_used(uint32_t wr_idx, uint32_t rd_idx, uint32_t size_log2);
uint32_t acg_ring_free(uint32_t wr_idx, uint32_t rd_idx, uint32_t size_log2);

/* Ring setup in state OFF (base, size, both indices 0) and start; burst and threshold */
typedef struct {
  uint32_t burst_len; /* 1 .. 16 beats */
  uint32_t burst_tmo; /* coalescing timeout, bus cycles (0: none) */
  uint32_t irq_count; /* records per threshold event (0: off) */
  uint32_t irq_tmo;   /* threshold timeout, bus cycles (0: off) */
} acg_ring_cfg_t;
int acg_ring_setup(acg_dev_t *d, uint32_t r, uint64_t base, uint32_t size_log2,
                   const acg_ring_cfg_t *cfg);
/* Clear CTRL.EN (DRAIN); returns ACG_E_AGAIN until the ring is OFF */
int acg_ring_disable(acg_dev_t *d, uint32_t r);
/* Bytes committed and not yet consumed (reads WR_IDX) */
int acg_ring_avail(acg_dev_t *d, uint32_t r, uint32_t *bytes);
/* Copy the next record (at the software read index, wrapping at the ring's end) into buf
 * (ACG_REC_MAX_BYTES), give its length; the read index moves past it in software only. */
int acg_ring_next(acg_dev_t *d, uint32_t r, uint8_t *buf, uint32_t *len);
/* Hand the consumed bytes back to the hardware (writes RD_IDX) */
int acg_ring_release(acg_dev_t *d, uint32_t r);

typedef struct {
  uint32_t state;  /* ACG_RING_STATUS_STATE_* */
  uint32_t busy;
  uint64_t err_addr;
  uint32_t err_resp; /* ACG_RING_ERR_HI_RESP_*, 0 when no error was logged */
  uint32_t drop_stage, drop_ring, commit;
} acg_ring_err_t;
int acg_ring_error(acg_dev_t *d, uint32_t r, acg_ring_err_t *e);
/* Restart a stopped ring once it is not busy (ACG_E_AGAIN while busy); the write index
 * resumes after the last committed record. */
int acg_ring_restart(acg_dev_t *d, uint32_t r);

/* Channels: claim, configure (shadow bank and state in IDLE), start, update with commit at
 * the next epoch boundary, stop, release */
typedef struct {
  uint32_t code_cfg, code_len, epoch_chips, epoch_samples;
  uint32_t l1_taps, l1_init, l2_taps, l2_init;
  uint32_t sec_code[ACG_CHAN_SEC_CODE_WORDS];
  uint32_t finger[ACG_FINGERS_MAX];
  uint32_t loop_ctrl, code_step_nom, car_aid, if_fw, aid_fw, aid_dfw;
  uint32_t carr_fw_host, code_step_host;
} acg_chan_cfg_t;

typedef struct {
  uint64_t next_sidx;
  uint32_t cp_frac, cp_idx, sec_idx, ep_chip, car_phase, car_fw, code_step;
} acg_chan_state_t;

int acg_chan_status(acg_dev_t *d, uint32_t c, uint32_t *status);
int acg_chan_claim(acg_dev_t *d, uint32_t c);
int acg_chan_configure(acg_dev_t *d, uint32_t c, const acg_chan_cfg_t *cfg,
                       const acg_chan_state_t *st);
int acg_chan_start(acg_dev_t *d, uint32_t c);
/* Write the shadow bank and request its commit (CMD.UPDATE); ACG_E_STATE while an earlier
 * update is still pending */
int acg_chan_update(acg_dev_t *d, uint32_t c, const acg_chan_cfg_t *cfg);
/* ACG_OK once the update has been applied, ACG_E_AGAIN while pending, ACG_E_REFUSED when
 * the commit was rejected (CFG_ERR; the sticky bit is cleared) */
int acg_chan_update_done(acg_dev_t *d, uint32_t c);
int acg_chan_stop(acg_dev_t *d, uint32_t c);
int acg_chan_release(acg_dev_t *d, uint32_t c);

/* Acquisition jobs: descriptor words 0 .. 14 (word 0 without VALID; VALID is set by the
 * submit, written last) */
typedef struct {
  uint32_t word[15];
} acg_job_t;
int acg_job_submit(acg_dev_t *d, uint32_t entry, const acg_job_t *job);
int acg_job_cancel(acg_dev_t *d, uint32_t entry);
int acg_job_abort(acg_dev_t *d, uint32_t entry);

/* Record parsing (records as copied from a ring) */
uint64_t acg_rec_bits(const uint8_t *rec, uint32_t lsb, uint32_t width);

typedef struct {
  uint32_t gen, chan, band, epoch_cnt;
  uint64_t tag_sidx;
  uint32_t tag_cp_idx, tag_cp_frac, tag_sec_idx, bit_pos;
  int32_t sym_soft;
  uint32_t tag_car_phase, car_fw, code_step, car_fw_next, code_step_next;
  int32_t e_p, e_f, d_dll;
  uint32_t resume;
  int32_t code_corr, car_loop;
  uint32_t cn0;
  uint32_t flags; /* record bits [511:496]: OVERRUN at bit 0 .. CFG_ERR at bit 15 */
  int32_t acc_i[ACG_FINGERS_MAX], acc_q[ACG_FINGERS_MAX];
} acg_epoch_rec_t;
#define ACG_EREC_FLAG(name) (1u << (ACG_EREC_##name##_LSB - ACG_EREC_OVERRUN_LSB))
int acg_parse_epoch(const uint8_t *rec, uint32_t len, acg_epoch_rec_t *out);

typedef struct {
  uint32_t phase, pass, section, mag;
  int32_t bin;
} acg_peak_t;

typedef struct {
  uint32_t job_id, status, sat, nc_sat, ho_chan, ho_gen;
  uint64_t start_sidx;
  uint32_t noise;
  acg_peak_t best; /* section is not part of the best peak */
  uint32_t car_fw, ratio;
  uint32_t peaks;                      /* entries of the distinct peak list */
  acg_peak_t top[ACG_AREC_TOP_COUNT];  /* the list; entries at and above peaks are 0 */
  uint64_t ho_sidx;
  uint32_t ho_step, ho_fw, ho_valid, srch_stall, cyc_busy, cyc_job, blocks, ho_cp_frac;
  uint32_t groups;                     /* group bests in the record: 2 (LEN_M1 - 7) */
  acg_peak_t best_g[ACG_AREC_BEST_COUNT_MAX]; /* BEST[g]; 0 for code groups at or above NG */
} acg_acq_rec_t;
int acg_parse_acq(const uint8_t *rec, uint32_t len, acg_acq_rec_t *out);

typedef struct {
  uint32_t job_id, pass, section, j0, phase, bins;
} acg_map_rec_t;
int acg_parse_map(const uint8_t *rec, uint32_t len, acg_map_rec_t *out);
uint32_t acg_map_mag(const uint8_t *rec, uint32_t bins, uint32_t q, uint32_t b);

/* Snapshot records (ring 3): header, data and end; fields of the record's TYPE are set */
typedef struct {
  uint32_t type, snap_id;
  uint32_t mode, band, ttag_valid, blocks, decim; /* header */
  uint64_t start_sidx, ttag, trig_time;           /* header */
  uint32_t seq, nbeats;                           /* data: record number, data beats */
  uint64_t first_sidx;                            /* data */
  uint32_t end, samples, drops, records;          /* end */
} acg_snap_rec_t;
int acg_parse_snap(const uint8_t *rec, uint32_t len, acg_snap_rec_t *out);
/* Sample k (0 .. 16 nbeats - 1) of a data record: I and Q codes {sign, mag[2:0]} */
void acg_snap_sample(const uint8_t *rec, uint32_t k, uint32_t *i_code, uint32_t *q_code);

/* Interrupts */
int acg_irq_enable(acg_dev_t *d, uint32_t mask);
int acg_irq_pending(acg_dev_t *d, uint32_t *pending);
int acg_irq_clear(acg_dev_t *d, uint32_t mask);

/* Quiesce: the power controller's Q-Channel request is answered by the block (power
 * chapter). Software prepares it before the request: QCH_CTRL.ABORT chooses whether a
 * running acquisition job is aborted (status 5) or makes the block deny the request; with
 * abort_job = 0 no new job starts (JQ_CTRL.HOLD) and ACG_E_AGAIN is returned while a job
 * still runs. ACG_E_STATE: a running ring has no room for a whole record, so a staged record
 * would be dropped and the request denied (RING_FULL); software consumes records first. */
typedef struct {
  uint32_t state;      /* ACG_GLB_QCH_STATUS_STATE_* */
  uint32_t deny_cause; /* ACG_GLB_QCH_STATUS_DENY_CAUSE_* of the last denial */
  uint32_t deny_count; /* denials since reset */
  uint32_t acc_count;  /* accepted requests since reset */
  uint32_t dma_drained;
  uint32_t jobq_busy;
} acg_qch_t;
int acg_quiesce_prepare(acg_dev_t *d, int abort_job);
int acg_quiesce_status(acg_dev_t *d, acg_qch_t *q);
/* After the device is back in Q_RUN: let the job queue start jobs again */
int acg_quiesce_resume(acg_dev_t *d);

#endif /* ACG_DRV_H */
