"""Top-level acquisition environment (dv/tb/acg_tb_top.sv): the top-level tracking environment
(clocks, resets, RF agent, AXI4-Lite agent, AXI4 memory) plus the pieces of the acquisition
path: descriptor words of an engine job (job queue chapter, Descriptor), ring-1 setup and
read-out (results DMA chapter, per-ring registers), the expected result record from the
engine model (acg_model.acq) and the record layout of the job queue model (acg_model.jobq),
and the expected cell phase of a satellite for a job on the front end's band samples."""

import math

import numpy as np

from acg_env.top_trk_env import DMA_BASE, R_DROP, R_WR_IDX, TopTrkTestBase
from acg_model import acq as am
from acg_model import jobq as jm
from acg_model import top as tm
from acg_model.smp import level_from_code

MASK32 = (1 << 32) - 1
RING1 = DMA_BASE + 0x140
BEAT_BYTES = 16


def rec_bytes(hw):
    """Bytes of one acquisition result record: 8 + ceil(S / 2) beats."""
    return am.res_beats(hw["acq_sections"]) * BEAT_BYTES


def split_records(data, wr):
    """Records in ring bytes [0, wr) (contiguous, no padding), each as its beat list, split by
    beat 0's LEN_M1; returns (records, bytes left over: a partial record)."""
    recs = []
    k = 0
    while k + BEAT_BYTES <= wr:
        b0 = int.from_bytes(data[k:k + BEAT_BYTES], "little")
        n = ((b0 >> 8) & 0xF) + 1
        if k + n * BEAT_BYTES > wr:
            break
        recs.append([int.from_bytes(data[k + BEAT_BYTES * b:k + BEAT_BYTES * (b + 1)], "little")
                     for b in range(n)])
        k += n * BEAT_BYTES
    return recs, wr - k


def ring_writes(r, blk):
    """Register writes that start one ring (block address blk) with the settings of r."""
    return [(blk + 0x08, r.base & 0xFFFF_F000), (blk + 0x0C, (r.base >> 32) & 0xFF),
            (blk + 0x10, r.size_log2), (blk + 0x14, 0), (blk + 0x18, 0),
            (blk + 0x1C, (r.burst_len & 0x1F) | (r.burst_tmo & 0xFFFF) << 16),
            (blk + 0x20, r.irq_count), (blk + 0x24, r.irq_tmo), (blk + 0x00, 1)]


def desc_words(job, prio=0, ho_en=0, tpl=0):
    """Descriptor words 0 .. 14 of an engine job (CTRL without VALID)."""
    start = jm.MASK48 if job.start_now else job.start_sidx
    w = [0] * 15
    w[0] = jm.ctrl_word(0, prio, ho_en, job.map_dump, job.verify_en, job.band, job.log2_spc,
                        job.group, tpl, job.job_id)
    w[1] = job.code_src | job.boc_en << 1 | job.mem_slot << 2 | job.code_len << 8
    w[2] = job.l1_fb | job.l1_out << 16
    w[3] = job.l1_init | job.l1_short << 16
    w[4] = job.l2_fb | job.l2_out << 16
    w[5] = job.l2_init | job.l2_short << 16
    w[6] = job.phase_start | job.phase_count << 16
    w[7] = job.dop_centre & MASK32
    w[8] = job.dop_step & MASK32
    w[9] = job.coh | job.noncoh << 8 | job.dop_passes << 24
    w[10] = start & MASK32
    w[11] = start >> 32
    w[12] = job.det_thr | job.conf_thr << 16
    w[13] = job.code_step & MASK32
    w[14] = job.rq_shift | job.sec_en << 4 | job.sec_len << 5 | job.sec_start << 12
    # the descriptor decodes back into the job (a wrong packing here fails the test)
    dec = jm.decode_job(w)
    for k, v in dec.items():
        want = int(job.start_now) if k == "start_now" else getattr(job, k)
        if k == "start_sidx" and job.start_now:
            continue
        assert v == want, f"descriptor field {k}: {v}, job {want}"
    return w


def peak_dict(p):
    """A model Peak (or None: an empty entry) as the job queue model's entry dictionary."""
    if p is None:
        return dict(phase=0, bin=0, section=0, mag=0, **{"pass": 0})
    f = p.fields()
    return dict(phase=f["phase"], bin=f["bin"], section=f["section"], mag=f["mag"],
                **{"pass": f["pass_"]})


def res_dict(res, cyc_busy, cyc_job, srch_stall=0):
    """An AcqResult as the field dictionary of the job queue model's record() (a search-only
    job: no handover values). srch_stall: the engine's SRCH_STALL (not modelled: the test
    takes it from ACQ_SRCH_STALL or the record and checks it separately)."""
    top = [peak_dict(p) for p in res.top] + [peak_dict(None)] * (8 - len(res.top))
    S = res.sections
    bests = [peak_dict(p) for p in res.bests] if res.bests else [peak_dict(None)] * S
    return dict(status=res.status, sat=res.sat, nc_sat=res.nc_sat, start_sidx=res.start_sidx,
                noise=res.noise, best=peak_dict(res.best), best_fw=res.best_fw,
                best_ratio=res.best_ratio, top=top, peaks=len(res.top), bests=bests,
                srch_stall=srch_stall, ho_valid=0, ho_sidx=0, ho_cp_frac=0,
                ho_step=res.ho_step, ho_fw=res.ho_fw, cyc_busy=cyc_busy, cyc_job=cyc_job,
                blocks=res.blocks)


def rq_for_band(band_i, band_q, bits, job, start, count):
    """Requantization shift that puts the noise of a decimated sample near 2.5 (-7 .. +7):
    the measured RMS level of the job's band samples times 127 (sine/cosine table amplitude)
    times the root of the band samples per decimated sample."""
    li = level_from_code(band_i[start:start + count], bits)
    lq = level_from_code(band_q[start:start + count], bits)
    rms = math.sqrt(float(np.mean(li * li + lq * lq)) / 2)
    d = 2 ** 32 / job.ds()
    return max(0, int(round(math.log2(rms * 127 * math.sqrt(d) / 2.5))))


def cell_phase(sat, port, taps_per_phase, sidx, job):
    """Cell phase (1/SPC chip from PHASE_START, fractional) at which a satellite lines up with
    the replica for a job starting at band sample sidx: decimated sample m spans the replica
    samples PHASE_START + ph + m; its middle is (d - 1) / 2 band samples after its first, and
    band sample o carries the signal of tm.band_time(o) (the front end's group delay)."""
    d = 2 ** 32 / job.ds()
    t = tm.band_time(sidx, port, taps_per_phase) + (d - 1) / 2 / port.fs
    ph = sat.code_phase_at(t) * job.spc() - job.phase_start - 0.5
    return ph % job.lc()


class TopAcqTestBase(TopTrkTestBase):
    """Top level with the acquisition path: ring 1, descriptors, result records."""

    RING1 = tm.RingSetup(base=0x1_5670_0000, size_log2=16, burst_len=8, burst_tmo=0,
                         irq_count=1, irq_tmo=0)

    async def start_ring1(self):
        await self.wr_list(ring_writes(self.RING1, RING1))

    async def submit(self, entry, words):
        """Words 1 .. 14, then CTRL with VALID (the submit)."""
        for k in range(1, 15):
            await self.wr(jm.desc_addr(entry, k), words[k])
        await self.wr(jm.desc_addr(entry, 0), words[0] | 1)

    async def wait_finished(self, n, limit):
        """Poll JQ_FINISHED until it reaches n (limit in bus cycles)."""
        v = 0
        for _ in range(limit // 200):
            v = await self.rd(jm.GLB_BASE + jm.GLB_FINISHED)
            if v >= n:
                return v
            await self.cycles("clk_bus", 200)
        self.error(f"JQ_FINISHED {v} after {limit} bus cycles, {n} expected")
        return v

    async def read_ring1(self):
        """Records committed in ring 1 (offsets [0, WR_IDX)), as beat lists, ring order."""
        wr = await self.rd(RING1 + R_WR_IDX)
        data = self.mem.read(self.RING1.base, wr)
        recs, rest = split_records(data, wr)
        if rest:
            self.error(f"ring 1: {rest} bytes after the last whole record (WR_IDX {wr})")
        drop = await self.rd(RING1 + R_DROP)
        if drop:
            self.error(f"ring 1 DROP 0x{drop:08x}")
        return recs, wr

    def check_record(self, name, got, exp):
        """Beat-by-beat comparison; returns the number of differing beats."""
        bad = 0
        if len(got) != len(exp):
            bad += 1
            self.error(f"{name}: record of {len(got)} beats, expected {len(exp)}")
        for b in range(min(len(got), len(exp))):
            if got[b] != exp[b]:
                bad += 1
                self.error(f"{name}: record beat {b} 0x{got[b]:032x}, expected 0x{exp[b]:032x} "
                           f"(xor 0x{got[b] ^ exp[b]:032x})")
        return bad
