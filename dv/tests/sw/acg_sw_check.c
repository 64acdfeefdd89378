/*
 * acg_sw_check.c: host-side check of the driver's ring handling and record parsing.
 *
 * Runs the driver (sw/acg_drv.c) over a register stub that plays the DMA's ring registers
 * and over a memory image of one ring, and prints what the driver reads; dv/tests/test_sw.py
 * writes the ring images from the reference model's records and compares the printout with
 * the model's field values. Input: a command file, one command per line:
 *   ring <size_log2> <base>           set the ring up through acg_ring_setup (ring 0)
 *   phase <image file> <wr_idx>       load the ring memory image, present WR_IDX, read every
 *                                     available record, release, print
 *   add <idx> <bytes> | used <wr> <rd> | free <wr> <rd>   index arithmetic
 * Output: one line per result (formats in the printf calls below).
 */
#include <inttypes.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "acg_drv.h"

#define RING_MAX_BYTES (1u << 16)

typedef struct {
  uint32_t ring_reg[16]; /* ring 0 block, by word offset */
  uint32_t irq_enable;
  uint32_t irq_status_w1c;
  uint64_t mem_base;
  uint32_t mem_size;
  uint8_t mem[RING_MAX_BYTES];
  int mem_out_of_range;
} stub_t;

static int stub_rd(void *ctx, uint32_t addr, uint32_t *val)
{
  stub_t *s = (stub_t *)ctx;
  uint32_t ring0 = ACG_RING_BASE(0);

  *val = 0u;
  if (addr == ACG_GLB_BASE + ACG_GLB_ID) {
    *val = ACG_GLB_ID_RESET;
  } else if (addr == ACG_GLB_BASE + ACG_GLB_VERSION) {
    *val = ACG_GLB_VERSION_RESET;
  } else if (addr == ACG_GLB_BASE + ACG_GLB_CONFIG_ID) {
    *val = ACG_GLB_CONFIG_ID_RESET_MAIN;
  } else if (addr == ACG_TB_BASE + ACG_TB_CAP_CNT) {
    *val = 0u;
  } else if (addr == ACG_SBUF_BASE + ACG_SBUF_CONFIG) {
    *val = ACG_SBUF_CONFIG_RESET_MAIN;
  } else if (addr >= ring0 && addr < ring0 + 0x40u) {
    *val = s->ring_reg[(addr - ring0) / 4u];
  } else {
    return 1;
  }
  return 0;
}

static int stub_wr(void *ctx, uint32_t addr, uint32_t val)
{
  stub_t *s = (stub_t *)ctx;
  uint32_t ring0 = ACG_RING_BASE(0);

  if (addr == ACG_IRQ_BASE + ACG_IRQ_ENABLE) {
    s->irq_enable = val;
  } else if (addr == ACG_IRQ_BASE + ACG_IRQ_STATUS) {
    s->irq_status_w1c = val;
  } else if (addr >= ring0 && addr < ring0 + 0x40u) {
    s->ring_reg[(addr - ring0) / 4u] = val;
    /* CTRL.EN in OFF starts the ring */
    if (addr - ring0 == ACG_RING_CTRL && (val & ACG_RING_CTRL_EN_MASK)) {
      s->ring_reg[ACG_RING_STATUS / 4u] = ACG_RING_STATUS_STATE_RUN;
    }
  } else {
    return 1;
  }
  return 0;
}

static void stub_mem_rd(void *ctx, uint64_t addr, void *buf, uint32_t len)
{
  stub_t *s = (stub_t *)ctx;

  if (addr < s->mem_base || addr + len > s->mem_base + s->mem_size) {
    s->mem_out_of_range = 1;
    memset(buf, 0, len);
    return;
  }
  memcpy(buf, s->mem + (addr - s->mem_base), len);
}

static void print_epoch(const acg_epoch_rec_t *e)
{
  uint32_t f;

  printf("rec epoch gen=%" PRIu32 " chan=%" PRIu32 " band=%" PRIu32 " epoch_cnt=%" PRIu32
         " tag_sidx=%" PRIu64 " tag_cp_idx=%" PRIu32 " tag_cp_frac=%" PRIu32
         " tag_sec_idx=%" PRIu32 " bit_pos=%" PRIu32 " sym_soft=%" PRId32
         " tag_car_phase=%" PRIu32 " car_fw=%" PRIu32 " code_step=%" PRIu32
         " car_fw_next=%" PRIu32 " code_step_next=%" PRIu32,
         e->gen, e->chan, e->band, e->epoch_cnt, e->tag_sidx, e->tag_cp_idx, e->tag_cp_frac,
         e->tag_sec_idx, e->bit_pos, e->sym_soft, e->tag_car_phase, e->car_fw, e->code_step,
         e->car_fw_next, e->code_step_next);
  printf(" e_p=%" PRId32 " e_f=%" PRId32 " d_dll=%" PRId32 " resume=%" PRIu32
         " code_corr=%" PRId32 " car_loop=%" PRId32 " cn0=%" PRIu32 " flags=%" PRIu32,
         e->e_p, e->e_f, e->d_dll, e->resume, e->code_corr, e->car_loop, e->cn0, e->flags);
  printf(" first=%u sat=%u cfg_err=%u", (e->flags & ACG_EREC_FLAG(FIRST)) ? 1u : 0u,
         (e->flags & ACG_EREC_FLAG(SAT)) ? 1u : 0u, (e->flags & ACG_EREC_FLAG(CFG_ERR)) ? 1u : 0u);
  for (f = 0u; f < ACG_FINGERS_MAX; f++) {
    printf(" acc%" PRIu32 "=%" PRId32 ",%" PRId32, f, e->acc_i[f], e->acc_q[f]);
  }
  printf("\n");
}

static void print_peak(const char *name, const acg_peak_t *p)
{
  printf(" %s=%" PRIu32 ",%" PRId32 ",%" PRIu32 ",%" PRIu32 ",%" PRIu32, name, p->phase, p->bin,
         p->section, p->pass, p->mag);
}

static void print_acq(const acg_acq_rec_t *a)
{
  uint32_t q;
  char name[16];

  printf("rec acq job_id=%" PRIu32 " status=%" PRIu32 " sat=%" PRIu32 " nc_sat=%" PRIu32
         " ho_chan=%" PRIu32 " ho_gen=%" PRIu32 " start_sidx=%" PRIu64 " noise=%" PRIu32,
         a->job_id, a->status, a->sat, a->nc_sat, a->ho_chan, a->ho_gen, a->start_sidx,
         a->noise);
  print_peak("best", &a->best);
  printf(" car_fw=%" PRIu32 " ratio=%" PRIu32 " peaks=%" PRIu32, a->car_fw, a->ratio,
         a->peaks);
  for (q = 0u; q < ACG_AREC_TOP_COUNT; q++) {
    snprintf(name, sizeof name, "top%" PRIu32, q);
    print_peak(name, &a->top[q]);
  }
  printf(" ho_sidx=%" PRIu64 " ho_step=%" PRIu32 " ho_fw=%" PRIu32 " ho_valid=%" PRIu32
         " srch_stall=%" PRIu32 " cyc_busy=%" PRIu32 " cyc_job=%" PRIu32 " blocks=%" PRIu32
         " ho_cp_frac=%" PRIu32 " groups=%" PRIu32,
         a->ho_sidx, a->ho_step, a->ho_fw, a->ho_valid, a->srch_stall, a->cyc_busy, a->cyc_job,
         a->blocks, a->ho_cp_frac, a->groups);
  for (q = 0u; q < a->groups; q++) {
    snprintf(name, sizeof name, "bg%" PRIu32, q);
    print_peak(name, &a->best_g[q]);
  }
  printf("\n");
}

static void print_map(const uint8_t *rec, const acg_map_rec_t *m)
{
  uint32_t q;
  uint32_t b;

  printf("rec map job_id=%" PRIu32 " pass=%" PRIu32 " section=%" PRIu32 " j0=%" PRIu32
         " phase=%" PRIu32 " bins=%" PRIu32 " mag=",
         m->job_id, m->pass, m->section, m->j0, m->phase, m->bins);
  for (q = 0u; q < ACG_MREC_CELLS; q++) {
    for (b = 0u; b < m->bins; b++) {
      printf("%s%" PRIu32, (q || b) ? "," : "", acg_map_mag(rec, m->bins, q, b));
    }
  }
  printf("\n");
}

static void print_snap(const uint8_t *rec, const acg_snap_rec_t *p)
{
  uint32_t k;
  uint32_t i;
  uint32_t q;

  if (p->type == ACG_REC_TYPE_SNAP_HDR) {
    printf("rec snap_hdr snap_id=%" PRIu32 " mode=%" PRIu32 " band=%" PRIu32
           " ttag_valid=%" PRIu32 " blocks=%" PRIu32 " start_sidx=%" PRIu64 " decim=%" PRIu32
           " ttag=%" PRIu64 " trig_time=%" PRIu64 "\n",
           p->snap_id, p->mode, p->band, p->ttag_valid, p->blocks, p->start_sidx, p->decim,
           p->ttag, p->trig_time);
  } else if (p->type == ACG_REC_TYPE_SNAP_DATA) {
    printf("rec snap_data snap_id=%" PRIu32 " seq=%" PRIu32 " first_sidx=%" PRIu64
           " beats=%" PRIu32 " iq=",
           p->snap_id, p->seq, p->first_sidx, p->nbeats);
    for (k = 0u; k < 16u * p->nbeats; k++) {
      acg_snap_sample(rec, k, &i, &q);
      printf("%s%" PRIu32 ":%" PRIu32, k ? "," : "", i, q);
    }
    printf("\n");
  } else {
    printf("rec snap_end snap_id=%" PRIu32 " end=%" PRIu32 " samples=%" PRIu32
           " drops=%" PRIu32 " records=%" PRIu32 "\n",
           p->snap_id, p->end, p->samples, p->drops, p->records);
  }
}

static int drain(acg_dev_t *d, stub_t *s)
{
  uint8_t rec[ACG_REC_MAX_BYTES];
  uint32_t len;
  uint32_t avail;
  int rc;

  if (acg_ring_avail(d, 0u, &avail)) {
    return 1;
  }
  printf("avail %" PRIu32 "\n", avail);
  for (;;) {
    rc = acg_ring_next(d, 0u, rec, &len);
    if (rc == ACG_E_EMPTY) {
      break;
    }
    if (rc) {
      printf("next rc=%d\n", rc);
      return 1;
    }
    switch (acg_rec_bits(rec, ACG_REC_TYPE_LSB, ACG_REC_TYPE_W)) {
    case ACG_REC_TYPE_EPOCH: {
      acg_epoch_rec_t e;
      rc = acg_parse_epoch(rec, len, &e);
      if (!rc) {
        print_epoch(&e);
      }
      break;
    }
    case ACG_REC_TYPE_ACQ: {
      acg_acq_rec_t a;
      rc = acg_parse_acq(rec, len, &a);
      if (!rc) {
        print_acq(&a);
      }
      break;
    }
    case ACG_REC_TYPE_MAP: {
      acg_map_rec_t m;
      rc = acg_parse_map(rec, len, &m);
      if (!rc) {
        print_map(rec, &m);
      }
      break;
    }
    case ACG_REC_TYPE_SNAP_HDR:
    case ACG_REC_TYPE_SNAP_DATA:
    case ACG_REC_TYPE_SNAP_END: {
      acg_snap_rec_t p;
      rc = acg_parse_snap(rec, len, &p);
      if (!rc) {
        print_snap(rec, &p);
      }
      break;
    }
    default:
      rc = ACG_E_FORMAT;
      break;
    }
    if (rc) {
      printf("parse rc=%d len=%" PRIu32 "\n", rc, len);
      return 1;
    }
  }
  if (acg_ring_release(d, 0u)) {
    return 1;
  }
  printf("release rd_idx=%" PRIu32 " mem_ok=%d\n", s->ring_reg[ACG_RING_RD_IDX / 4u],
         !s->mem_out_of_range);
  return 0;
}

int main(int argc, char **argv)
{
  static stub_t s;
  acg_dev_t d;
  acg_hooks_t h;
  acg_ring_cfg_t rcfg;
  char line[512];
  FILE *cmd;
  int rc;

  if (argc != 2) {
    fprintf(stderr, "usage: acg_sw_check <command file>\n");
    return 2;
  }
  cmd = fopen(argv[1], "r");
  if (!cmd) {
    perror(argv[1]);
    return 2;
  }
  memset(&s, 0, sizeof s);
  h.rd32 = stub_rd;
  h.wr32 = stub_wr;
  h.mem_rd = stub_mem_rd;
  h.ctx = &s;
  /* the call comes before the printf: argument evaluation order is unspecified */
  rc = acg_init(&d, &h);
  printf("init rc=%d chans=%" PRIu32 " fingers=%" PRIu32 " ports=%" PRIu32 " lanes=%" PRIu32
         " sections=%" PRIu32 " bins=%" PRIu32 " irq_enable=%" PRIu32 " irq_clear=%" PRIu32
         "\n",
         rc, d.chans, d.fingers, d.ports, d.lanes, d.sections, d.bins,
         s.irq_enable, s.irq_status_w1c);
  while (fgets(line, sizeof line, cmd)) {
    char path[400];
    unsigned long a;
    unsigned long b;
    unsigned long long base;

    if (sscanf(line, "ring %lu %llx", &a, &base) == 2) {
      rcfg.burst_len = 16u;
      rcfg.burst_tmo = 64u;
      rcfg.irq_count = 4u;
      rcfg.irq_tmo = 1000u;
      s.mem_base = base;
      s.mem_size = 1u << a;
      rc = acg_ring_setup(&d, 0u, base, (uint32_t)a, &rcfg);
      printf("setup rc=%d", rc);
      printf(" base_lo=%" PRIu32 " base_hi=%" PRIu32 " size=%" PRIu32 " wr_idx=%" PRIu32
             " rd_idx=%" PRIu32 " burst=%" PRIu32 " irq_count=%" PRIu32 " irq_tmo=%" PRIu32
             " ctrl=%" PRIu32 "\n",
             s.ring_reg[ACG_RING_BASE_LO / 4u], s.ring_reg[ACG_RING_BASE_HI / 4u],
             s.ring_reg[ACG_RING_SIZE / 4u], s.ring_reg[ACG_RING_WR_IDX / 4u],
             s.ring_reg[ACG_RING_RD_IDX / 4u], s.ring_reg[ACG_RING_BURST / 4u],
             s.ring_reg[ACG_RING_IRQ_COUNT / 4u], s.ring_reg[ACG_RING_IRQ_TMO / 4u],
             s.ring_reg[ACG_RING_CTRL / 4u]);
    } else if (sscanf(line, "phase %399s %lu", path, &a) == 2) {
      FILE *img = fopen(path, "rb");
      if (!img || fread(s.mem, 1u, s.mem_size, img) != s.mem_size) {
        fprintf(stderr, "cannot read %s\n", path);
        return 2;
      }
      fclose(img);
      s.ring_reg[ACG_RING_WR_IDX / 4u] = (uint32_t)a;
      if (drain(&d, &s)) {
        return 1;
      }
    } else if (sscanf(line, "add %lu %lu", &a, &b) == 2) {
      printf("add %" PRIu32 "\n", acg_ring_idx_add((uint32_t)a, (uint32_t)b, d.ring[0].size_log2));
    } else if (sscanf(line, "used %lu %lu", &a, &b) == 2) {
      printf("used %" PRIu32 "\n", acg_ring_used((uint32_t)a, (uint32_t)b, d.ring[0].size_log2));
    } else if (sscanf(line, "free %lu %lu", &a, &b) == 2) {
      printf("free %" PRIu32 "\n", acg_ring_free((uint32_t)a, (uint32_t)b, d.ring[0].size_log2));
    } else {
      fprintf(stderr, "bad command: %s", line);
      return 2;
    }
  }
  fclose(cmd);
  return 0;
}
