/*
 * acg_drv.c: driver of the Acadia-GNSS block (see acg_drv.h). Register semantics are those
 * of the register map chapter and the unit chapters; record layouts those of the numeric
 * formats chapter.
 */
#include "acg_drv.h"

#define RING_REG(r, reg) (ACG_RING_BASE(r) + (reg))
#define CHAN_REG(c, reg) (ACG_CHAN_BASE(c) + (reg))

static int rd(acg_dev_t *d, uint32_t addr, uint32_t *val)
{
  return d->hooks.rd32(d->hooks.ctx, addr, val) ? ACG_E_BUS : ACG_OK;
}

static int wr(acg_dev_t *d, uint32_t addr, uint32_t val)
{
  return d->hooks.wr32(d->hooks.ctx, addr, val) ? ACG_E_BUS : ACG_OK;
}

/* ---------------------------------------------------------------------------------------
 * Initialization
 * --------------------------------------------------------------------------------------- */
int acg_init(acg_dev_t *d, const acg_hooks_t *hooks)
{
  uint32_t v;
  uint32_t r;

  d->hooks = *hooks;
  if (rd(d, ACG_GLB_BASE + ACG_GLB_ID, &v) || v != ACG_GLB_ID_VALUE) {
    return ACG_E_ID;
  }
  if (rd(d, ACG_GLB_BASE + ACG_GLB_VERSION, &v) ||
      ACG_FIELD_GET(ACG_GLB_VERSION_MAJOR, v) != 1u) {
    return ACG_E_ID;
  }
  if (rd(d, ACG_GLB_BASE + ACG_GLB_CONFIG_ID, &v)) {
    return ACG_E_BUS;
  }
  d->config_id = v;
  d->ports = ACG_FIELD_GET(ACG_GLB_CONFIG_ID_PORTS, v);
  d->smp4 = ACG_FIELD_GET(ACG_GLB_CONFIG_ID_SMP4, v);
  d->chans = ACG_FIELD_GET(ACG_GLB_CONFIG_ID_CHAN_M1, v) + 1u;
  d->fingers = ACG_FIELD_GET(ACG_GLB_CONFIG_ID_FING_M1, v) + 1u;
  d->lanes = ACG_FIELD_GET(ACG_GLB_CONFIG_ID_LANES_M1, v) + 1u;
  d->lane8 = ACG_FIELD_GET(ACG_GLB_CONFIG_ID_LANE8, v);
  d->sections = ACG_FIELD_GET(ACG_GLB_CONFIG_ID_SECT_M1, v) + 1u;
  d->bins = ACG_FIELD_GET(ACG_GLB_CONFIG_ID_BINS_M1, v) + 1u;
  if (d->ports == 0u || d->ports > ACG_PORTS_MAX || d->fingers > ACG_FINGERS_MAX) {
    return ACG_E_ID;
  }
  /* A sample- or core-domain register answers SLVERR while its domain is held in reset. */
  if (rd(d, ACG_TB_BASE + ACG_TB_CAP_CNT, &v) || rd(d, ACG_SBUF_BASE + ACG_SBUF_CONFIG, &v)) {
    return ACG_E_RESET;
  }
  if (wr(d, ACG_IRQ_BASE + ACG_IRQ_ENABLE, 0u) ||
      wr(d, ACG_IRQ_BASE + ACG_IRQ_STATUS, ACG_IRQ_DEFINED_MASK)) {
    return ACG_E_BUS;
  }
  for (r = 0u; r < ACG_RINGS; r++) {
    d->ring[r].base = 0u;
    d->ring[r].size_log2 = ACG_RING_SIZE_LOG2_MIN;
    d->ring[r].rd_idx = 0u;
  }
  return ACG_OK;
}

/* ---------------------------------------------------------------------------------------
 * Ring index arithmetic: byte offsets modulo the power-of-two size, by masking
 * --------------------------------------------------------------------------------------- */
uint32_t acg_ring_idx_add(uint32_t idx, uint32_t bytes, uint32_t size_log2)
{
  return (idx + bytes) & ((1u << size_log2) - 1u);
}

uint32_t acg_ring_used(uint32_t wr_idx, uint32_t rd_idx, uint32_t size_log2)
{
  return (wr_idx - rd_idx) & ((1u << size_log2) - 1u);
}

/* Bytes the hardware may still write: it keeps one beat unwritten before RD_IDX. */
uint32_t acg_ring_free(uint32_t wr_idx, uint32_t rd_idx, uint32_t size_log2)
{
  return (1u << size_log2) - ACG_BEAT_BYTES - acg_ring_used(wr_idx, rd_idx, size_log2);
}

/* ---------------------------------------------------------------------------------------
 * Rings
 * --------------------------------------------------------------------------------------- */
static int ring_state(acg_dev_t *d, uint32_t r, uint32_t *state, uint32_t *busy)
{
  uint32_t v;

  if (rd(d, RING_REG(r, ACG_RING_STATUS), &v)) {
    return ACG_E_BUS;
  }
  *state = ACG_FIELD_GET(ACG_RING_STATUS_STATE, v);
  *busy = ACG_FIELD_GET(ACG_RING_STATUS_BUSY, v);
  return ACG_OK;
}

int acg_ring_setup(acg_dev_t *d, uint32_t r, uint64_t base, uint32_t size_log2,
                   const acg_ring_cfg_t *cfg)
{
  uint32_t state;
  uint32_t busy;
  uint32_t burst;
  int rc;

  if (r >= ACG_RINGS || (base & 0xFFFu) != 0u || (base >> 40) != 0u ||
      size_log2 < ACG_RING_SIZE_LOG2_MIN || size_log2 > ACG_RING_SIZE_LOG2_MAX ||
      cfg->burst_len == 0u || cfg->burst_len > ACG_RING_BURST_LEN_MAX) {
    return ACG_E_ARG;
  }
  rc = ring_state(d, r, &state, &busy);
  if (rc) {
    return rc;
  }
  /* BASE, SIZE and WR_IDX are writable only in OFF (writes are ignored otherwise). */
  if (state != ACG_RING_STATUS_STATE_OFF) {
    return ACG_E_STATE;
  }
  burst = ACG_FIELD_PREP(ACG_RING_BURST_LEN, cfg->burst_len) |
          ACG_FIELD_PREP(ACG_RING_BURST_TMO, cfg->burst_tmo);
  if (wr(d, RING_REG(r, ACG_RING_BASE_LO), (uint32_t)base & ACG_RING_BASE_LO_BASE_MASK) ||
      wr(d, RING_REG(r, ACG_RING_BASE_HI), (uint32_t)(base >> 32)) ||
      wr(d, RING_REG(r, ACG_RING_SIZE), size_log2) ||
      wr(d, RING_REG(r, ACG_RING_WR_IDX), 0u) || wr(d, RING_REG(r, ACG_RING_RD_IDX), 0u) ||
      wr(d, RING_REG(r, ACG_RING_BURST), burst) ||
      wr(d, RING_REG(r, ACG_RING_IRQ_COUNT), cfg->irq_count) ||
      wr(d, RING_REG(r, ACG_RING_IRQ_TMO), cfg->irq_tmo) ||
      wr(d, RING_REG(r, ACG_RING_CTRL), ACG_RING_CTRL_EN_MASK)) {
    return ACG_E_BUS;
  }
  d->ring[r].base = base;
  d->ring[r].size_log2 = size_log2;
  d->ring[r].rd_idx = 0u;
  return ACG_OK;
}

int acg_ring_disable(acg_dev_t *d, uint32_t r)
{
  uint32_t state;
  uint32_t busy;
  int rc;

  if (r >= ACG_RINGS) {
    return ACG_E_ARG;
  }
  if (wr(d, RING_REG(r, ACG_RING_CTRL), 0u)) {
    return ACG_E_BUS;
  }
  rc = ring_state(d, r, &state, &busy);
  if (rc) {
    return rc;
  }
  return state == ACG_RING_STATUS_STATE_OFF ? ACG_OK : ACG_E_AGAIN;
}

int acg_ring_avail(acg_dev_t *d, uint32_t r, uint32_t *bytes)
{
  uint32_t wr_idx;

  if (r >= ACG_RINGS) {
    return ACG_E_ARG;
  }
  if (rd(d, RING_REG(r, ACG_RING_WR_IDX), &wr_idx)) {
    return ACG_E_BUS;
  }
  *bytes = acg_ring_used(wr_idx & ACG_RING_WR_IDX_IDX_MASK, d->ring[r].rd_idx,
                         d->ring[r].size_log2);
  return ACG_OK;
}

/* Copy len bytes from ring offset idx, in two pieces when they wrap at the ring's end. */
static void ring_copy(acg_dev_t *d, const acg_ring_t *rg, uint32_t idx, uint8_t *buf,
                      uint32_t len)
{
  uint32_t size = 1u << rg->size_log2;
  uint32_t first = (size - idx < len) ? size - idx : len;

  d->hooks.mem_rd(d->hooks.ctx, rg->base + idx, buf, first);
  if (first < len) {
    d->hooks.mem_rd(d->hooks.ctx, rg->base, buf + first, len - first);
  }
}

int acg_ring_next(acg_dev_t *d, uint32_t r, uint8_t *buf, uint32_t *len)
{
  acg_ring_t *rg;
  uint32_t avail;
  uint32_t bytes;
  int rc;

  if (r >= ACG_RINGS) {
    return ACG_E_ARG;
  }
  rc = acg_ring_avail(d, r, &avail);
  if (rc) {
    return rc;
  }
  rg = &d->ring[r];
  if (avail < ACG_BEAT_BYTES) {
    return ACG_E_EMPTY;
  }
  ring_copy(d, rg, rg->rd_idx, buf, ACG_BEAT_BYTES);
  bytes = ((uint32_t)acg_rec_bits(buf, ACG_REC_LEN_M1_LSB, ACG_REC_LEN_M1_W) + 1u) *
          ACG_BEAT_BYTES;
  /* Only whole records are committed, so a record longer than what is available is not
   * one the DMA wrote. */
  if (bytes > avail) {
    return ACG_E_FORMAT;
  }
  ring_copy(d, rg, rg->rd_idx, buf, bytes);
  rg->rd_idx = acg_ring_idx_add(rg->rd_idx, bytes, rg->size_log2);
  *len = bytes;
  return ACG_OK;
}

int acg_ring_release(acg_dev_t *d, uint32_t r)
{
  if (r >= ACG_RINGS) {
    return ACG_E_ARG;
  }
  return wr(d, RING_REG(r, ACG_RING_RD_IDX), d->ring[r].rd_idx);
}

int acg_ring_error(acg_dev_t *d, uint32_t r, acg_ring_err_t *e)
{
  uint32_t lo;
  uint32_t hi;
  uint32_t drop;
  int rc;

  if (r >= ACG_RINGS) {
    return ACG_E_ARG;
  }
  rc = ring_state(d, r, &e->state, &e->busy);
  if (rc) {
    return rc;
  }
  if (rd(d, RING_REG(r, ACG_RING_ERR_LO), &lo) || rd(d, RING_REG(r, ACG_RING_ERR_HI), &hi) ||
      rd(d, RING_REG(r, ACG_RING_DROP), &drop) ||
      rd(d, RING_REG(r, ACG_RING_COMMIT), &e->commit)) {
    return ACG_E_BUS;
  }
  e->err_addr = ((uint64_t)ACG_FIELD_GET(ACG_RING_ERR_HI_ADDR, hi) << 32) | lo;
  e->err_resp = ACG_FIELD_GET(ACG_RING_ERR_HI_VALID, hi) ? ACG_FIELD_GET(ACG_RING_ERR_HI_RESP, hi)
                                                         : 0u;
  e->drop_stage = ACG_FIELD_GET(ACG_RING_DROP_STAGE, drop);
  e->drop_ring = ACG_FIELD_GET(ACG_RING_DROP_RING, drop);
  return ACG_OK;
}

int acg_ring_restart(acg_dev_t *d, uint32_t r)
{
  uint32_t state;
  uint32_t busy;
  int rc;

  if (r >= ACG_RINGS) {
    return ACG_E_ARG;
  }
  rc = ring_state(d, r, &state, &busy);
  if (rc) {
    return rc;
  }
  if (state != ACG_RING_STATUS_STATE_STOP) {
    return ACG_E_STATE;
  }
  /* A RESTART written while busy is ignored by the hardware. */
  if (busy) {
    return ACG_E_AGAIN;
  }
  /* The write index resumes after the last committed record; the software read index is
   * not moved, since the records before WR_IDX stay valid until consumed. */
  return wr(d, RING_REG(r, ACG_RING_CTRL), ACG_RING_CTRL_EN_MASK | ACG_RING_CTRL_RESTART_MASK);
}

/* ---------------------------------------------------------------------------------------
 * Channels
 * --------------------------------------------------------------------------------------- */
static int chan_cmd(acg_dev_t *d, uint32_t c, uint32_t cmd)
{
  if (c >= d->chans) {
    return ACG_E_ARG;
  }
  return wr(d, CHAN_REG(c, ACG_CHAN_CMD), cmd) ? ACG_E_REFUSED : ACG_OK;
}

int acg_chan_status(acg_dev_t *d, uint32_t c, uint32_t *status)
{
  if (c >= d->chans) {
    return ACG_E_ARG;
  }
  return rd(d, CHAN_REG(c, ACG_CHAN_STATUS), status);
}

int acg_chan_claim(acg_dev_t *d, uint32_t c)
{
  return chan_cmd(d, c, ACG_CHAN_CMD_CLAIM_MASK);
}

static int chan_write_shadow(acg_dev_t *d, uint32_t c, const acg_chan_cfg_t *cfg)
{
  uint32_t k;
  int bad = 0;

  bad |= wr(d, CHAN_REG(c, ACG_CHAN_CODE_CFG), cfg->code_cfg);
  bad |= wr(d, CHAN_REG(c, ACG_CHAN_CODE_LEN), cfg->code_len);
  bad |= wr(d, CHAN_REG(c, ACG_CHAN_EPOCH_CHIPS), cfg->epoch_chips);
  bad |= wr(d, CHAN_REG(c, ACG_CHAN_EPOCH_SAMPLES), cfg->epoch_samples);
  bad |= wr(d, CHAN_REG(c, ACG_CHAN_L1_TAPS), cfg->l1_taps);
  bad |= wr(d, CHAN_REG(c, ACG_CHAN_L1_INIT), cfg->l1_init);
  bad |= wr(d, CHAN_REG(c, ACG_CHAN_L2_TAPS), cfg->l2_taps);
  bad |= wr(d, CHAN_REG(c, ACG_CHAN_L2_INIT), cfg->l2_init);
  for (k = 0u; k < ACG_CHAN_SEC_CODE_WORDS; k++) {
    bad |= wr(d, CHAN_REG(c, ACG_CHAN_SEC_CODE(k)), cfg->sec_code[k]);
  }
  for (k = 0u; k < d->fingers; k++) {
    bad |= wr(d, CHAN_REG(c, ACG_CHAN_FINGER(k)), cfg->finger[k]);
  }
  bad |= wr(d, CHAN_REG(c, ACG_CHAN_LOOP_CTRL), cfg->loop_ctrl);
  bad |= wr(d, CHAN_REG(c, ACG_CHAN_CODE_STEP_NOM), cfg->code_step_nom);
  bad |= wr(d, CHAN_REG(c, ACG_CHAN_CAR_AID), cfg->car_aid);
  bad |= wr(d, CHAN_REG(c, ACG_CHAN_IF_FW), cfg->if_fw);
  bad |= wr(d, CHAN_REG(c, ACG_CHAN_AID_FW), cfg->aid_fw);
  bad |= wr(d, CHAN_REG(c, ACG_CHAN_AID_DFW), cfg->aid_dfw);
  bad |= wr(d, CHAN_REG(c, ACG_CHAN_CARR_FW_HOST), cfg->carr_fw_host);
  bad |= wr(d, CHAN_REG(c, ACG_CHAN_CODE_STEP_HOST), cfg->code_step_host);
  /* A shadow write is refused while an update is pending (or for a channel not owned). */
  return bad ? ACG_E_REFUSED : ACG_OK;
}

int acg_chan_configure(acg_dev_t *d, uint32_t c, const acg_chan_cfg_t *cfg,
                       const acg_chan_state_t *st)
{
  uint32_t status;
  uint32_t state;
  int bad = 0;
  int rc;

  rc = acg_chan_status(d, c, &status);
  if (rc) {
    return rc;
  }
  state = ACG_FIELD_GET(ACG_CHAN_STATUS_STATE, status);
  /* The state registers are writable in IDLE and OVERRUN only. */
  if (state != ACG_CHAN_STATUS_STATE_IDLE && state != ACG_CHAN_STATUS_STATE_OVERRUN) {
    return ACG_E_STATE;
  }
  rc = chan_write_shadow(d, c, cfg);
  if (rc) {
    return rc;
  }
  bad |= wr(d, CHAN_REG(c, ACG_CHAN_NEXT_SIDX_LO), (uint32_t)st->next_sidx);
  bad |= wr(d, CHAN_REG(c, ACG_CHAN_NEXT_SIDX_HI), (uint32_t)(st->next_sidx >> 32));
  bad |= wr(d, CHAN_REG(c, ACG_CHAN_CP_FRAC), st->cp_frac);
  bad |= wr(d, CHAN_REG(c, ACG_CHAN_CP_POS),
            ACG_FIELD_PREP(ACG_CHAN_CP_POS_CP_IDX, st->cp_idx) |
                ACG_FIELD_PREP(ACG_CHAN_CP_POS_SEC_IDX, st->sec_idx));
  bad |= wr(d, CHAN_REG(c, ACG_CHAN_EP_CHIP), st->ep_chip);
  bad |= wr(d, CHAN_REG(c, ACG_CHAN_CAR_PHASE), st->car_phase);
  bad |= wr(d, CHAN_REG(c, ACG_CHAN_CAR_FW), st->car_fw);
  bad |= wr(d, CHAN_REG(c, ACG_CHAN_CODE_STEP), st->code_step);
  return bad ? ACG_E_REFUSED : ACG_OK;
}

int acg_chan_start(acg_dev_t *d, uint32_t c)
{
  return chan_cmd(d, c, ACG_CHAN_CMD_START_MASK);
}

int acg_chan_update(acg_dev_t *d, uint32_t c, const acg_chan_cfg_t *cfg)
{
  uint32_t status;
  int rc;

  rc = acg_chan_status(d, c, &status);
  if (rc) {
    return rc;
  }
  if (status & ACG_CHAN_STATUS_UPD_PENDING_MASK) {
    return ACG_E_STATE;
  }
  /* Clear a stale CFG_ERR so that acg_chan_update_done reports this commit's outcome. */
  if (wr(d, CHAN_REG(c, ACG_CHAN_STATUS), ACG_CHAN_STATUS_CFG_ERR_MASK)) {
    return ACG_E_BUS;
  }
  rc = chan_write_shadow(d, c, cfg);
  if (rc) {
    return rc;
  }
  /* The whole shadow bank is copied at the channel's next epoch boundary (in RUN) or at
   * once (IDLE, OVERRUN). */
  return chan_cmd(d, c, ACG_CHAN_CMD_UPDATE_MASK);
}

int acg_chan_update_done(acg_dev_t *d, uint32_t c)
{
  uint32_t status;
  int rc;

  rc = acg_chan_status(d, c, &status);
  if (rc) {
    return rc;
  }
  if (status & ACG_CHAN_STATUS_UPD_PENDING_MASK) {
    return ACG_E_AGAIN;
  }
  if (status & ACG_CHAN_STATUS_CFG_ERR_MASK) {
    (void)wr(d, CHAN_REG(c, ACG_CHAN_STATUS), ACG_CHAN_STATUS_CFG_ERR_MASK);
    return ACG_E_REFUSED;
  }
  return ACG_OK;
}

int acg_chan_stop(acg_dev_t *d, uint32_t c)
{
  return chan_cmd(d, c, ACG_CHAN_CMD_STOP_MASK);
}

int acg_chan_release(acg_dev_t *d, uint32_t c)
{
  return chan_cmd(d, c, ACG_CHAN_CMD_RELEASE_MASK);
}

/* ---------------------------------------------------------------------------------------
 * Acquisition jobs
 * --------------------------------------------------------------------------------------- */
int acg_job_submit(acg_dev_t *d, uint32_t entry, const acg_job_t *job)
{
  uint32_t depth;
  uint32_t st;
  uint32_t base;
  uint32_t w;

  if (rd(d, ACG_JQ_BASE + ACG_JQ_INFO, &depth)) {
    return ACG_E_BUS;
  }
  if (entry >= ACG_FIELD_GET(ACG_JQ_INFO_DEPTH, depth)) {
    return ACG_E_ARG;
  }
  base = ACG_JQ_DESC_BASE(entry);
  if (rd(d, base + ACG_JQ_DESC_STATUS, &st)) {
    return ACG_E_BUS;
  }
  st = ACG_FIELD_GET(ACG_JQ_DESC_STATUS_STATE, st);
  /* PENDING and RUNNING entries are locked (every write answers SLVERR). */
  if (st == ACG_JQ_DESC_STATUS_STATE_PENDING || st == ACG_JQ_DESC_STATUS_STATE_RUNNING) {
    return ACG_E_STATE;
  }
  for (w = 1u; w < 15u; w++) {
    if (wr(d, base + 4u * w, job->word[w])) {
      return ACG_E_REFUSED;
    }
  }
  /* The CTRL write with VALID = 1 submits the entry with its PRIO. */
  if (wr(d, base + ACG_JQ_DESC_CTRL, job->word[0] | ACG_JQ_DESC_CTRL_VALID_MASK)) {
    return ACG_E_REFUSED;
  }
  return ACG_OK;
}

int acg_job_cancel(acg_dev_t *d, uint32_t entry)
{
  return wr(d, ACG_JQ_BASE + ACG_JQ_CANCEL,
            ACG_JQ_CMD_REQ_MASK | ACG_FIELD_PREP(ACG_JQ_CMD_ENTRY, entry));
}

int acg_job_abort(acg_dev_t *d, uint32_t entry)
{
  return wr(d, ACG_JQ_BASE + ACG_JQ_ABORT,
            ACG_JQ_CMD_REQ_MASK | ACG_FIELD_PREP(ACG_JQ_CMD_ENTRY, entry));
}

/* ---------------------------------------------------------------------------------------
 * Records
 * --------------------------------------------------------------------------------------- */
uint64_t acg_rec_bits(const uint8_t *rec, uint32_t lsb, uint32_t width)
{
  uint64_t v = 0u;
  uint32_t i;

  for (i = 0u; i < width; i++) {
    uint32_t b = lsb + i;
    v |= (uint64_t)((rec[b >> 3] >> (b & 7u)) & 1u) << i;
  }
  return v;
}

static uint32_t bits32(const uint8_t *rec, uint32_t lsb, uint32_t width)
{
  return (uint32_t)acg_rec_bits(rec, lsb, width);
}

/* Sign extension of a width-bit two's complement field */
static int32_t sbits(const uint8_t *rec, uint32_t lsb, uint32_t width)
{
  uint32_t v = bits32(rec, lsb, width);

  if (width < 32u && (v >> (width - 1u)) & 1u) {
    v |= ~((1u << width) - 1u);
  }
  return (int32_t)v;
}

static int rec_check(const uint8_t *rec, uint32_t len, uint32_t type, uint32_t beats)
{
  if (len != beats * ACG_BEAT_BYTES || bits32(rec, ACG_REC_TYPE_LSB, ACG_REC_TYPE_W) != type ||
      bits32(rec, ACG_REC_LEN_M1_LSB, ACG_REC_LEN_M1_W) != beats - 1u) {
    return ACG_E_FORMAT;
  }
  return ACG_OK;
}

int acg_parse_epoch(const uint8_t *rec, uint32_t len, acg_epoch_rec_t *o)
{
  uint32_t f;

  if (rec_check(rec, len, ACG_REC_TYPE_EPOCH, ACG_EREC_BEATS)) {
    return ACG_E_FORMAT;
  }
  o->gen = bits32(rec, ACG_EREC_GEN_LSB, ACG_EREC_GEN_W);
  o->chan = bits32(rec, ACG_EREC_CHAN_LSB, ACG_EREC_CHAN_W);
  o->band = bits32(rec, ACG_EREC_BAND_LSB, ACG_EREC_BAND_W);
  o->epoch_cnt = bits32(rec, ACG_EREC_EPOCH_CNT_LSB, ACG_EREC_EPOCH_CNT_W);
  o->tag_sidx = acg_rec_bits(rec, ACG_EREC_TAG_SIDX_LSB, ACG_EREC_TAG_SIDX_W);
  o->tag_cp_idx = bits32(rec, ACG_EREC_TAG_CP_IDX_LSB, ACG_EREC_TAG_CP_IDX_W);
  o->tag_cp_frac = bits32(rec, ACG_EREC_TAG_CP_FRAC_LSB, ACG_EREC_TAG_CP_FRAC_W);
  o->tag_sec_idx = bits32(rec, ACG_EREC_TAG_SEC_IDX_LSB, ACG_EREC_TAG_SEC_IDX_W);
  o->bit_pos = bits32(rec, ACG_EREC_BIT_POS_LSB, ACG_EREC_BIT_POS_W);
  o->sym_soft = sbits(rec, ACG_EREC_SYM_SOFT_LSB, ACG_EREC_SYM_SOFT_W);
  o->tag_car_phase = bits32(rec, ACG_EREC_TAG_CAR_PHASE_LSB, ACG_EREC_TAG_CAR_PHASE_W);
  o->car_fw = bits32(rec, ACG_EREC_CAR_FW_LSB, ACG_EREC_CAR_FW_W);
  o->code_step = bits32(rec, ACG_EREC_CODE_STEP_LSB, ACG_EREC_CODE_STEP_W);
  o->car_fw_next = bits32(rec, ACG_EREC_CAR_FW_NEXT_LSB, ACG_EREC_CAR_FW_NEXT_W);
  o->code_step_next = bits32(rec, ACG_EREC_CODE_STEP_NEXT_LSB, ACG_EREC_CODE_STEP_NEXT_W);
  o->e_p = sbits(rec, ACG_EREC_E_P_LSB, ACG_EREC_E_P_W);
  o->e_f = sbits(rec, ACG_EREC_E_F_LSB, ACG_EREC_E_F_W);
  o->d_dll = sbits(rec, ACG_EREC_D_DLL_LSB, ACG_EREC_D_DLL_W);
  o->resume = bits32(rec, ACG_EREC_RESUME_LSB, 1u);
  o->code_corr = sbits(rec, ACG_EREC_CODE_CORR_LSB, ACG_EREC_CODE_CORR_W);
  o->car_loop = sbits(rec, ACG_EREC_CAR_LOOP_LSB, ACG_EREC_CAR_LOOP_W);
  o->cn0 = bits32(rec, ACG_EREC_CN0_LSB, ACG_EREC_CN0_W);
  o->flags = bits32(rec, ACG_EREC_OVERRUN_LSB, 16u);
  for (f = 0u; f < ACG_FINGERS_MAX; f++) {
    o->acc_i[f] = sbits(rec, ACG_EREC_ACC_I_LSB(f), ACG_EREC_ACC_W);
    o->acc_q[f] = sbits(rec, ACG_EREC_ACC_Q_LSB(f), ACG_EREC_ACC_W);
  }
  return ACG_OK;
}

static void parse_peak(const uint8_t *rec, uint32_t b, acg_peak_t *p)
{
  p->phase = bits32(rec, b + ACG_AREC_TOP_PHASE_OFS, ACG_AREC_TOP_PHASE_W);
  p->bin = sbits(rec, b + ACG_AREC_TOP_BIN_OFS, ACG_AREC_TOP_BIN_W);
  p->section = bits32(rec, b + ACG_AREC_TOP_SECTION_OFS, ACG_AREC_TOP_SECTION_W);
  p->pass = bits32(rec, b + ACG_AREC_TOP_PASS_OFS, ACG_AREC_TOP_PASS_W);
  p->mag = bits32(rec, b + ACG_AREC_TOP_MAG_OFS, ACG_AREC_TOP_MAG_W);
}

int acg_parse_acq(const uint8_t *rec, uint32_t len, acg_acq_rec_t *o)
{
  uint32_t q;
  uint32_t beats;

  /* 8 + ceil(S / 2) beats: LEN_M1 from 8 (S = 2) to 15 (S = 16), two group bests a beat */
  if (len < ACG_BEAT_BYTES) {
    return ACG_E_FORMAT;
  }
  beats = bits32(rec, ACG_REC_LEN_M1_LSB, ACG_REC_LEN_M1_W) + 1u;
  if (beats <= ACG_AREC_BEATS_MIN || beats > ACG_AREC_BEATS(ACG_AREC_BEST_COUNT_MAX) ||
      rec_check(rec, len, ACG_REC_TYPE_ACQ, beats)) {
    return ACG_E_FORMAT;
  }
  o->job_id = bits32(rec, ACG_AREC_JOB_ID_LSB, ACG_AREC_JOB_ID_W);
  o->status = bits32(rec, ACG_AREC_STATUS_LSB, ACG_AREC_STATUS_W);
  o->sat = bits32(rec, ACG_AREC_SAT_LSB, 1u);
  o->nc_sat = bits32(rec, ACG_AREC_NC_SAT_LSB, 1u);
  o->ho_chan = bits32(rec, ACG_AREC_HO_CHAN_LSB, ACG_AREC_HO_CHAN_W);
  o->ho_gen = bits32(rec, ACG_AREC_HO_GEN_LSB, ACG_AREC_HO_GEN_W);
  o->start_sidx = acg_rec_bits(rec, ACG_AREC_START_SIDX_LSB, ACG_AREC_START_SIDX_W);
  o->noise = bits32(rec, ACG_AREC_NOISE_LSB, ACG_AREC_NOISE_W);
  o->best.phase = bits32(rec, ACG_AREC_PHASE_LSB, ACG_AREC_PHASE_W);
  o->best.bin = sbits(rec, ACG_AREC_BIN_LSB, ACG_AREC_BIN_W);
  o->best.pass = bits32(rec, ACG_AREC_PASS_LSB, ACG_AREC_PASS_W);
  o->best.section = 0u;
  o->best.mag = bits32(rec, ACG_AREC_MAG_LSB, ACG_AREC_MAG_W);
  o->car_fw = bits32(rec, ACG_AREC_CAR_FW_LSB, ACG_AREC_CAR_FW_W);
  o->ratio = bits32(rec, ACG_AREC_RATIO_LSB, ACG_AREC_RATIO_W);
  o->peaks = bits32(rec, ACG_AREC_PEAKS_LSB, ACG_AREC_PEAKS_W);
  for (q = 0u; q < ACG_AREC_TOP_COUNT; q++) {
    parse_peak(rec, ACG_AREC_TOP_LSB(q), &o->top[q]);
  }
  o->ho_sidx = acg_rec_bits(rec, ACG_AREC_HO_SIDX_LSB, ACG_AREC_HO_SIDX_W);
  o->ho_step = bits32(rec, ACG_AREC_HO_STEP_LSB, ACG_AREC_HO_STEP_W);
  o->ho_fw = bits32(rec, ACG_AREC_HO_FW_LSB, ACG_AREC_HO_FW_W);
  o->ho_valid = bits32(rec, ACG_AREC_HO_VALID_LSB, 1u);
  o->srch_stall = bits32(rec, ACG_AREC_SRCH_STALL_LSB, ACG_AREC_SRCH_STALL_W);
  o->cyc_busy = bits32(rec, ACG_AREC_CYC_BUSY_LSB, ACG_AREC_CYC_BUSY_W);
  o->cyc_job = bits32(rec, ACG_AREC_CYC_JOB_LSB, ACG_AREC_CYC_JOB_W);
  o->blocks = bits32(rec, ACG_AREC_BLOCKS_LSB, ACG_AREC_BLOCKS_W);
  o->ho_cp_frac = bits32(rec, ACG_AREC_HO_CP_FRAC_LSB, ACG_AREC_HO_CP_FRAC_W);
  o->groups = 2u * (beats - ACG_AREC_BEATS_MIN);
  for (q = 0u; q < ACG_AREC_BEST_COUNT_MAX; q++) {
    if (q < o->groups) {
      parse_peak(rec, ACG_AREC_BEST_LSB(q), &o->best_g[q]);
    } else {
      o->best_g[q].phase = 0u;
      o->best_g[q].bin = 0;
      o->best_g[q].section = 0u;
      o->best_g[q].pass = 0u;
      o->best_g[q].mag = 0u;
    }
  }
  return ACG_OK;
}

int acg_parse_map(const uint8_t *rec, uint32_t len, acg_map_rec_t *o)
{
  uint32_t bins = bits32(rec, ACG_REC_LEN_M1_LSB, ACG_REC_LEN_M1_W);

  /* LEN_M1 = B: one header beat and B beats of four cells' MAG values per bin group */
  if (bins < 4u || rec_check(rec, len, ACG_REC_TYPE_MAP, bins + 1u)) {
    return ACG_E_FORMAT;
  }
  o->bins = bins;
  o->job_id = bits32(rec, ACG_MREC_JOB_ID_LSB, ACG_MREC_JOB_ID_W);
  o->pass = bits32(rec, ACG_MREC_PASS_LSB, ACG_MREC_PASS_W);
  o->section = bits32(rec, ACG_MREC_SECTION_LSB, ACG_MREC_SECTION_W);
  o->j0 = bits32(rec, ACG_MREC_J0_LSB, ACG_MREC_J0_W);
  o->phase = bits32(rec, ACG_MREC_PHASE_LSB, ACG_MREC_PHASE_W);
  return ACG_OK;
}

uint32_t acg_map_mag(const uint8_t *rec, uint32_t bins, uint32_t q, uint32_t b)
{
  return bits32(rec, ACG_MREC_MAG_LSB(q, b, bins), ACG_MREC_MAG_W);
}

int acg_parse_snap(const uint8_t *rec, uint32_t len, acg_snap_rec_t *o)
{
  uint32_t type = bits32(rec, ACG_REC_TYPE_LSB, ACG_REC_TYPE_W);
  uint32_t len_m1 = bits32(rec, ACG_REC_LEN_M1_LSB, ACG_REC_LEN_M1_W);

  o->type = type;
  o->snap_id = bits32(rec, ACG_SREC_SNAP_ID_LSB, ACG_SREC_SNAP_ID_W);
  if (type == ACG_REC_TYPE_SNAP_HDR) {
    if (rec_check(rec, len, type, 2u)) {
      return ACG_E_FORMAT;
    }
    o->mode = bits32(rec, ACG_SREC_HDR_MODE_LSB, ACG_SREC_HDR_MODE_W);
    o->band = bits32(rec, ACG_SREC_HDR_BAND_LSB, ACG_SREC_HDR_BAND_W);
    o->ttag_valid = bits32(rec, ACG_SREC_HDR_TTAG_VALID_LSB, 1u);
    o->blocks = bits32(rec, ACG_SREC_HDR_BLOCKS_LSB, ACG_SREC_HDR_BLOCKS_W);
    o->start_sidx = acg_rec_bits(rec, ACG_SREC_HDR_START_SIDX_LSB, ACG_SREC_HDR_START_SIDX_W);
    o->decim = bits32(rec, ACG_SREC_HDR_DECIM_LSB, ACG_SREC_HDR_DECIM_W);
    o->ttag = acg_rec_bits(rec, ACG_SREC_HDR_TTAG_LSB, ACG_SREC_HDR_TTAG_W);
    o->trig_time = acg_rec_bits(rec, ACG_SREC_HDR_TRIG_TIME_LSB, ACG_SREC_HDR_TRIG_TIME_W);
  } else if (type == ACG_REC_TYPE_SNAP_DATA) {
    /* 1 + n beats, n = 1 .. 15 */
    if (len_m1 == 0u || rec_check(rec, len, type, len_m1 + 1u)) {
      return ACG_E_FORMAT;
    }
    o->nbeats = len_m1;
    o->seq = bits32(rec, ACG_SREC_DATA_SEQ_LSB, ACG_SREC_DATA_SEQ_W);
    o->first_sidx = acg_rec_bits(rec, ACG_SREC_DATA_FIRST_SIDX_LSB, ACG_SREC_DATA_FIRST_SIDX_W);
  } else if (type == ACG_REC_TYPE_SNAP_END) {
    if (rec_check(rec, len, type, 1u)) {
      return ACG_E_FORMAT;
    }
    o->end = bits32(rec, ACG_SREC_END_END_LSB, ACG_SREC_END_END_W);
    o->samples = bits32(rec, ACG_SREC_END_SAMPLES_LSB, ACG_SREC_END_SAMPLES_W);
    o->drops = bits32(rec, ACG_SREC_END_DROPS_LSB, ACG_SREC_END_DROPS_W);
    o->records = bits32(rec, ACG_SREC_END_RECORDS_LSB, ACG_SREC_END_RECORDS_W);
  } else {
    return ACG_E_FORMAT;
  }
  return ACG_OK;
}

void acg_snap_sample(const uint8_t *rec, uint32_t k, uint32_t *i_code, uint32_t *q_code)
{
  uint8_t b = rec[ACG_BEAT_BYTES + k];

  *i_code = (uint32_t)(b >> 4) & 0xFu;
  *q_code = (uint32_t)b & 0xFu;
}

/* ---------------------------------------------------------------------------------------
 * Interrupts
 * --------------------------------------------------------------------------------------- */
int acg_irq_enable(acg_dev_t *d, uint32_t mask)
{
  return wr(d, ACG_IRQ_BASE + ACG_IRQ_ENABLE, mask & ACG_IRQ_DEFINED_MASK);
}

int acg_irq_pending(acg_dev_t *d, uint32_t *pending)
{
  return rd(d, ACG_IRQ_BASE + ACG_IRQ_PENDING, pending);
}

/* W1C: an event arriving in the cycle of the clear keeps its bit set, so a handler that
 * clears before it drains the ring never loses a later event. */
int acg_irq_clear(acg_dev_t *d, uint32_t mask)
{
  return wr(d, ACG_IRQ_BASE + ACG_IRQ_STATUS, mask & ACG_IRQ_DEFINED_MASK);
}

/* ---------------------------------------------------------------------------------------
 * Quiesce
 * --------------------------------------------------------------------------------------- */
int acg_quiesce_prepare(acg_dev_t *d, int abort_job)
{
  uint32_t jq = 0u;
  uint32_t r;

  /* QCH_CTRL is read by the core through a synchronizer: it is written before QREQn falls. */
  if (wr(d, ACG_GLB_BASE + ACG_GLB_QCH_CTRL, abort_job ? ACG_GLB_QCH_CTRL_ABORT_MASK : 0u)) {
    return ACG_E_BUS;
  }
  if (!abort_job && (wr(d, ACG_JQ_BASE + ACG_JQ_CTRL, ACG_JQ_CTRL_HOLD_MASK) ||
                     rd(d, ACG_JQ_BASE + ACG_JQ_STATUS, &jq))) {
    return ACG_E_BUS;
  }
  for (r = 0u; r < ACG_RINGS; r++) {
    uint32_t state;
    uint32_t busy;
    uint32_t wr_idx;
    uint32_t rd_idx;
    int rc = ring_state(d, r, &state, &busy);
    if (rc) {
      return rc;
    }
    if (state != ACG_RING_STATUS_STATE_RUN) {
      continue;
    }
    if (rd(d, RING_REG(r, ACG_RING_WR_IDX), &wr_idx) ||
        rd(d, RING_REG(r, ACG_RING_RD_IDX), &rd_idx)) {
      return ACG_E_BUS;
    }
    /* The DMA accepts a record only with MAX_REC + 1 beats free (results DMA, section 7). */
    if (acg_ring_free(wr_idx, rd_idx, d->ring[r].size_log2) <
        ACG_RING_REC_MAX_BEATS * ACG_BEAT_BYTES) {
      return ACG_E_STATE;
    }
  }
  if (!abort_job && (jq & ACG_JQ_STATUS_BUSY_MASK)) {
    return ACG_E_AGAIN;
  }
  return ACG_OK;
}

int acg_quiesce_status(acg_dev_t *d, acg_qch_t *q)
{
  uint32_t st;
  uint32_t deny;
  uint32_t acc;
  uint32_t dma;
  uint32_t jq;

  if (rd(d, ACG_GLB_BASE + ACG_GLB_QCH_STATUS, &st) ||
      rd(d, ACG_GLB_BASE + ACG_GLB_QCH_DENY_COUNT, &deny) ||
      rd(d, ACG_GLB_BASE + ACG_GLB_QCH_ACC_COUNT, &acc) ||
      rd(d, ACG_DMA_BASE + ACG_DMA_STATUS, &dma) || rd(d, ACG_JQ_BASE + ACG_JQ_STATUS, &jq)) {
    return ACG_E_BUS;
  }
  q->state = ACG_FIELD_GET(ACG_GLB_QCH_STATUS_STATE, st);
  q->deny_cause = ACG_FIELD_GET(ACG_GLB_QCH_STATUS_DENY_CAUSE, st);
  q->deny_count = ACG_FIELD_GET(ACG_GLB_QCH_DENY_COUNT_COUNT, deny);
  q->acc_count = ACG_FIELD_GET(ACG_GLB_QCH_ACC_COUNT_COUNT, acc);
  q->dma_drained = ACG_FIELD_GET(ACG_DMA_STATUS_DRAINED, dma);
  q->jobq_busy = ACG_FIELD_GET(ACG_JQ_STATUS_BUSY, jq);
  return ACG_OK;
}

int acg_quiesce_resume(acg_dev_t *d)
{
  return wr(d, ACG_JQ_BASE + ACG_JQ_CTRL, 0u);
}
