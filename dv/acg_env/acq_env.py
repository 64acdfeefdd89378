"""Acquisition-engine unit environment (dv/tb/acg_acq_tb.sv: acg_sbuf, acg_code_ram and acg_acq
with flat job and result fields).

AcqTestBase plays the engine's neighbours one core cycle at a time:
- front end: queues of sample words per band, written into the sample buffer at a programmable
  rate (words per cycle as a period), a word optionally with the discontinuity bit (a new
  segment starts at its first sample); every word written is kept with its cycle in a
  sample-buffer model (acg_model.sbuf.BandModel), which gives the writer's index W and the
  segment starts;
- job queue: offers one job (valid/ready, fields stable until accepted), pulses abort_i on
  request, takes the result (valid only);
- DMA ring 2: takes the correlation-map beats (valid only) and splits them into records; a
  record belongs to the job named by its header's JOB_ID: the last pass's dump of a job runs on
  after the job's result, into the next job;
- host: the engine's register port and the code RAM's host window (memory codes).
Every result is compared with the job model (acg_model.acq) run on the samples the test wrote:
status, SAT, NC_SAT, START_SIDX, NOISE, the best peak with CAR_FW and RATIO, PEAKS and the
distinct peak list (entries at and above PEAKS 0), the group bests (0 for groups at or above NG),
BLOCKS, CYC_BUSY = BLOCKS x N, SRCH_STALL against ACQ_SRCH_STALL (not modelled: timing), CYC_JOB + CYC_WAIT against the cycles the test counted, the
handover start values against the model's list of code-period starts, HO_STEP, HO_FW and the
group code, and the map-dump records.

Cycle loop: inputs of a cycle are driven just after the rising edge that starts it, outputs
are read in its read-only phase, a handshake completes when valid and ready are both high. The
cycle counter counts rising edges after the reset release.
"""

from dataclasses import dataclass, field

import cocotb
import numpy as np
from cocotb.triggers import ReadOnly, RisingEdge

from acg_env.env_base import PERIOD_CORE_PS, AcgTestBase, RegPortMaster
from acg_model import acq as am
from acg_model import cfg as acg_cfg
from acg_model import sbuf as sbm
from acg_model.smp import SMP_PER_WORD, iq_byte

MASK32 = (1 << 32) - 1
CODE_RAM_BASE = 0x80000
JOB_FIELDS = [("job_id", 8), ("band", 2), ("log2_spc", 2), ("group", 3), ("verify_en", 1),
              ("map_dump", 1), ("code_src", 1), ("boc_en", 1), ("mem_slot", 6),
              ("code_len", 14), ("l1_fb", 14), ("l1_out", 14), ("l1_init", 14),
              ("l1_short", 14), ("l2_fb", 14), ("l2_out", 14), ("l2_init", 14),
              ("l2_short", 14), ("phase_start", 16), ("phase_count", 16), ("dop_centre", 32),
              ("dop_step", 32), ("coh", 8), ("noncoh", 16), ("dop_passes", 8),
              ("start_now", 1), ("start_sidx", 48), ("det_thr", 16), ("conf_thr", 16),
              ("code_step", 32), ("rq_shift", 4), ("sec_en", 1), ("sec_len", 7),
              ("sec_start", 7)]
RES_SCALARS = ["status", "sat", "nc_sat", "start_sidx", "noise", "best_phase", "best_bin",
               "best_section", "best_pass", "best_mag", "best_fw", "best_ratio", "ho_valid",
               "ho_sidx", "ho_cp_frac", "ho_step", "ho_fw", "ho_mem_slot", "ho_l2_init",
               "ho_l2_out", "cyc_busy", "cyc_job", "blocks"]
TOP_FIELDS = [("phase", 16), ("bin", 8), ("section", 4), ("pass", 8), ("mag", 32)]
# result fields of the distinct list, the group bests and the search stall (flat bench ports
# res_peaks_o, res_srch_stall_o, res_bests_<field>_o with S entries packed like res_top_*)
NEW_RES_PORTS = ["res_peaks_o", "res_srch_stall_o"] + [f"res_bests_{n}_o" for n, _ in TOP_FIELDS]
ABORT_LIMIT = 400  # cycles from abort_i to the STATUS 5 result


@dataclass
class JobRun:
    """One job offered to the engine and everything the bench saw of it."""

    job: am.AcqJob
    offer_cycle: int = None
    accept_cycle: int = None
    result_cycle: int = None
    res: dict = None
    map_beats: list = field(default_factory=list)  # (data, last)
    rd_cmds: list = field(default_factory=list)  # (cycle, start, words, cont)
    overrun_words: int = 0
    abort_cycle: int = None
    map_last_cycle: int = None  # cycle of the last map beat seen
    w_accept: int = None  # wstat wr_sidx of the job's band in the accepting cycle
    srch_stall_reg: int = None  # ACQ_SRCH_STALL read after the result

    def map_records(self):
        recs = []
        cur = []
        for data, last in self.map_beats:
            cur.append(data)
            if last:
                recs.append(cur)
                cur = []
        if cur:
            recs.append(cur + ["unterminated"])
        return recs


class AcqTestBase(AcgTestBase):
    CLOCKS = {"clk_i": PERIOD_CORE_PS}
    RESETS = {"rst_ni": "clk_i"}
    WATCHDOG_CYCLES = 400000
    JOB_LIMIT = None  # cycles a job may take before the test gives up (None: job_limit())

    def build_env(self):
        self.cfg_name, self.hw = acg_cfg.current()
        self.S = self.hw["acq_sections"]
        self.N = self.hw["acq_taps"]
        self.B = self.hw["acq_bins"]
        self.NP = self.hw["num_ports"]
        self.sbuf_samples = 8 * self.hw["sbuf_words"]
        am.self_check()
        self.reg = RegPortMaster(self.dut, "reg", self.dut.clk_i)
        self.cram = RegPortMaster(self.dut, "cram", self.dut.clk_i)
        self.bands = [sbm.BandModel(self.hw["sbuf_words"], self.hw["smp_bits"])
                      for _ in range(self.NP)]
        self.codes_i = [[] for _ in range(self.NP)]  # port codes written, per band
        self.codes_q = [[] for _ in range(self.NP)]
        self.wr_disc_first = [[] for _ in range(self.NP)]  # per queued chunk: disc
        self.wr_queue = [[] for _ in range(self.NP)]  # 64-bit sample fields
        self.wr_disc = [[] for _ in range(self.NP)]  # their discontinuity bits
        self.wr_period = [1] * self.NP  # one word every wr_period cycles
        self.wr_next = [0] * self.NP
        self.mem = {}  # memory-code slots loaded
        self.grp_l2 = {}
        self.car_aid = am.CAR_AID_RESET
        self.sec_codes = {0: 0}  # g -> ACQ_SEC_CODE g 0 .. 3
        self.sec_cfg = {}  # g -> ACQ_SEC_CFG g
        self.peak_cfg = am.PEAK_CFG_RESET
        self.peak_floor = 0
        self.missing_ports = None
        self.cycle = -1
        self.cur = None  # JobRun in flight
        self.prev_run = None  # the job before it (its map dump may still run)
        self.map_run = None  # JobRun of the map record being received
        self.offer = None
        self.abort_at = None
        self.stray_map = 0
        self.stray_res = 0
        self.cover = {}
        self.meas = []
        # Ring-2 staging drain: ready except for st_stall cycles from the first map beat seen
        # while st_stall_armed (a test that wants the staging full sets both).
        self.st_stall = 0
        self.st_stall_armed = False
        self.st_stall_end = None
        self.st_beats = []  # (data, last) taken from the staging

    def cov(self, name):
        self.cover[name] = self.cover.get(name, 0) + 1

    async def init_inputs(self):
        d = self.dut
        d.wr_valid_i.value = 0
        d.wr_smp_i.value = 0
        d.wr_disc_i.value = 0
        d.job_valid_i.value = 0
        for name, _ in JOB_FIELDS:
            getattr(d, f"job_{name}_i").value = 0
        d.abort_i.value = 0
        d.st_ready_i.value = 1
        self.reg.idle()
        self.cram.idle()

    async def body(self):
        cocotb.start_soon(self._cycle_loop())
        await RisingEdge(self.dut.clk_i)
        await self.run_test()
        if self.stray_res:
            self.error(f"{self.stray_res} results without a job in flight")
        if self.stray_map:
            self.error(f"{self.stray_map} map-dump beats without a job in flight")

    async def run_test(self):
        """Test body (subclass hook)."""

    # ------------------------------------------------------------------ cycle loop
    async def _cycle_loop(self):
        d = self.dut
        wv_prev = 0
        drop_valid = False
        while True:
            await RisingEdge(d.clk_i)
            if not int(d.rst_ni.value):
                continue
            self.cycle += 1
            cyc = self.cycle
            if drop_valid:
                d.job_valid_i.value = 0
                drop_valid = False
            # writers
            wv = 0
            smp = 0
            disc = 0
            for b in range(self.NP):
                q = self.wr_queue[b]
                if q and cyc >= self.wr_next[b]:
                    word = q.pop(0)
                    db = self.wr_disc[b].pop(0)
                    wv |= 1 << b
                    smp |= word << (64 * b)
                    disc |= db << b
                    self.bands[b].write(word, 0, db, cyc)
                    self.wr_next[b] = cyc + self.wr_period[b]
            if wv or wv_prev:
                d.wr_valid_i.value = wv
                d.wr_disc_i.value = disc
                if wv:
                    d.wr_smp_i.value = smp
            wv_prev = wv
            # job offer and abort
            if self.offer is not None and self.offer.offer_cycle is None:
                self._drive_job(self.offer.job)
                d.job_valid_i.value = 1
                self.offer.offer_cycle = cyc
            if self.abort_at is not None:
                if cyc == self.abort_at:
                    d.abort_i.value = 1
                    if self.cur is not None:
                        self.cur.abort_cycle = cyc
                elif cyc > self.abort_at:
                    d.abort_i.value = 0
                    self.abort_at = None
            # ring-2 staging drain
            stalled = self.st_stall_end is not None and cyc < self.st_stall_end
            d.st_ready_i.value = 0 if stalled else 1
            await ReadOnly()
            if self.st_stall_armed and self.st_stall_end is None and int(d.map_valid_o.value):
                self.st_stall_end = cyc + 1 + self.st_stall
            if not stalled and int(d.st_valid_o.value):
                self.st_beats.append((int(d.st_data_o.value), int(d.st_last_o.value)))
            if self.offer is not None and self.offer.offer_cycle is not None and \
                    int(d.job_ready_o.value):
                self.offer.accept_cycle = cyc
                b = self.offer.job.band
                if b < self.NP:
                    v = int(d.wstat_sidx_o.value)
                    self.offer.w_accept = (v >> (48 * b)) & ((1 << 48) - 1)
                self.cur = self.offer
                self.offer = None
                drop_valid = True
            self._sample_outputs(self.cur)

    def _sample_outputs(self, run):
        """Read the outputs of the current cycle (read-only phase)."""
        d = self.dut
        cyc = self.cycle
        if int(d.sbcmd_valid_o.value) and int(d.sbcmd_ready_o.value):
            if run is not None:
                run.rd_cmds.append((cyc, int(d.sbcmd_start_o.value), int(d.sbcmd_words_o.value),
                                    int(d.sbcmd_cont_o.value)))
        if int(d.sbdata_valid_o.value) and int(d.sbdata_ready_o.value) and \
                int(d.sbdata_overrun_o.value) and run is not None:
            run.overrun_words += 1
        if int(d.map_valid_o.value):
            data, last = int(d.map_data_o.value), int(d.map_last_o.value)
            if self.map_run is None:
                self.map_run = self._map_owner((data >> 16) & 0xFF)
            if self.map_run is None:
                self.stray_map += 1
            else:
                self.map_run.map_beats.append((data, last))
                self.map_run.map_last_cycle = cyc
            if last:
                self.map_run = None
        if int(d.res_valid_o.value):
            if run is None or run.res is not None:
                self.stray_res += 1
            else:
                run.res = self._read_result()
                run.result_cycle = cyc

    def _map_owner(self, job_id):
        """The run a map record with this JOB_ID belongs to: the previous job while its dump
        is not complete, else the current job."""
        for r in (self.prev_run, self.cur):
            if r is not None and r.job.map_dump and r.job.job_id == job_id and \
                    len(r.map_records()) < self.dump_records(r.job):
                return r
        return None

    def dump_records(self, job):
        """Map records of a job's search passes (S N / 4 a pass)."""
        if am.check_job(job, self.hw, self.sec_cfg):
            return 0
        gn = (1 << job.group) * self.N
        return -(-job.phase_count // gn) * job.dop_passes * self.S * self.N // 4

    async def wait_dump(self, run, limit=None):
        """Wait until the map records of a finished job's search passes have all arrived (the
        last pass's dump runs after the result); returns False at the limit."""
        want = self.dump_records(run.job)
        if limit is None:
            limit = 2 * want * (1 + self.B) + 2000
        t0 = self.cycle
        while sum(last for _, last in run.map_beats) < want:  # whole records only
            await RisingEdge(self.dut.clk_i)
            if self.cycle - t0 > limit:
                return False
        return True

    def _drive_job(self, job):
        d = self.dut
        for name, w in JOB_FIELDS:
            getattr(d, f"job_{name}_i").value = getattr(job, name) & ((1 << w) - 1)

    def _read_result(self):
        d = self.dut
        r = {n: int(getattr(d, f"res_{n}_o").value) for n in RES_SCALARS}
        r["top"] = self._read_entries("top", am.ACQ_TOP)
        if self.missing_ports is None:
            self.missing_ports = [n for n in NEW_RES_PORTS if not hasattr(d, n)]
            if self.missing_ports:
                self.error(f"the bench has no result ports {self.missing_ports}: PEAKS, "
                           f"SRCH_STALL and the group bests cannot be checked")
        if self.missing_ports:
            r["peaks"] = r["srch_stall"] = None
            r["bests"] = None
        else:
            r["peaks"] = int(d.res_peaks_o.value)
            r["srch_stall"] = int(d.res_srch_stall_o.value)
            r["bests"] = self._read_entries("bests", self.S)
        return r

    def _read_entries(self, name, count):
        d = self.dut
        out = []
        vals = {fn: int(getattr(d, f"res_{name}_{fn}_o").value) for fn, _ in TOP_FIELDS}
        for q in range(count):
            out.append({fn: (vals[fn] >> (w * q)) & ((1 << w) - 1) for fn, w in TOP_FIELDS})
        return out

    # ------------------------------------------------------------------ stimulus
    def queue_samples(self, band, i_codes, q_codes, disc=False):
        """Queue port codes (4-bit component codes, a multiple of 8 samples) on a band; disc:
        the first word carries the discontinuity bit (sample-buffer chapter, Segments: a new
        segment starts at its first sample)."""
        i_codes = np.asarray(i_codes, dtype=np.int64)
        q_codes = np.asarray(q_codes, dtype=np.int64)
        assert len(i_codes) % SMP_PER_WORD == 0
        self.codes_i[band].append(i_codes)
        self.codes_q[band].append(q_codes)
        self.wr_disc_first[band].append(bool(disc))
        by = iq_byte(i_codes, q_codes).reshape(-1, SMP_PER_WORD)
        for n, row in enumerate(by):
            v = 0
            for k in range(SMP_PER_WORD):
                v |= int(row[k]) << (8 * k)
            self.wr_queue[band].append(v)
            self.wr_disc[band].append(int(bool(disc) and n == 0))

    def written(self, band):
        """Samples queued on a band so far (the band's index after the queue drains)."""
        return sum(len(a) for a in self.codes_i[band])

    def band_samples(self, band):
        """The model's view of a band: every sample queued, from index 0."""
        ci = np.concatenate(self.codes_i[band]) if self.codes_i[band] else np.zeros(0)
        cq = np.concatenate(self.codes_q[band]) if self.codes_q[band] else np.zeros(0)
        return am.BandSamples(ci, cq, self.hw["smp_bits"], seg_starts=self.seg_starts(band))

    def seg_starts(self, band):
        """Segment base indices of a band: 0 and the first sample of every chunk queued with
        disc (the sample buffer's segment rule on the words as queued)."""
        out = [0]
        n = 0
        for k, a in enumerate(self.codes_i[band]):
            if k and self.wr_disc_first[band][k]:
                out.append(n)
            n += len(a)
        return out

    async def wait_written(self, band=None, extra=4):
        bands = range(self.NP) if band is None else [band]
        while any(self.wr_queue[b] for b in bands):
            await RisingEdge(self.dut.clk_i)
        for _ in range(extra):
            await RisingEdge(self.dut.clk_i)

    async def cycles(self, n):
        for _ in range(n):
            await RisingEdge(self.dut.clk_i)

    # ------------------------------------------------------------------ host
    async def wr(self, addr, data):
        err = await self.reg.write(addr, data)
        if err:
            self.error(f"register write 0x{addr:05x} answered err")

    async def rd(self, addr):
        v, err = await self.reg.read(addr)
        if err:
            self.error(f"register read 0x{addr:05x} answered err")
        return v

    async def set_grp_l2(self, g, l2_init, l2_out):
        v = (l2_init & 0x3FFF) | ((l2_out & 0x3FFF) << 16)
        await self.wr(am.ACQ_BASE + am.ACQ_GRP_L2 + 4 * g, v)
        self.grp_l2[g] = v

    async def set_car_aid(self, v):
        await self.wr(am.ACQ_BASE + am.ACQ_CAR_AID, v)
        self.car_aid = v & 0xFFFFFF

    async def set_sec_code(self, v, g=0, alias=True):
        """Write a 128-bit secondary code (chip k is bit k) of code group g into ACQ_SEC_CODE
        g 0 .. 3 (0x200 + 16 g + 4 w; group 0 at 0x040 + 4 w with alias, its other
        address)."""
        for w in range(4):
            if g == 0 and alias:
                a = am.ACQ_SEC_CODE + 4 * w
            else:
                a = am.ACQ_SEC_CODE_G + 16 * g + 4 * w
            await self.wr(am.ACQ_BASE + a, (v >> (32 * w)) & MASK32)
        self.sec_codes[g] = v
        if g == 0:
            self.sec_code = v

    async def set_sec_cfg(self, g, sec_len, sec_start):
        """ACQ_SEC_CFG g (1 <= g < S): SEC_LEN (0 means 128) and SEC_START of code group g."""
        v = am.sec_cfg_value(sec_len, sec_start)
        await self.wr(am.ACQ_BASE + am.ACQ_SEC_CFG + 4 * g, v)
        self.sec_cfg[g] = v

    async def set_peak_cfg(self, zc, zb):
        v = (zc & 7) | ((zb & 3) << 8)
        await self.wr(am.ACQ_BASE + am.ACQ_PEAK_CFG, v)
        self.peak_cfg = v

    async def set_peak_floor(self, v):
        await self.wr(am.ACQ_BASE + am.ACQ_PEAK_FLOOR, v)
        self.peak_floor = v & MASK32

    async def load_mem(self, slot, chips):
        """Write a memory code (logic chips, at most code_chips) into a slot through the code
        RAM's host window: the 32-chip registers that hold its chips (the rest of the slot is
        never read by a job of that code length; the model sees zeros there)."""
        cc = self.hw["code_chips"]
        n = len(chips)
        full = np.zeros(cc, dtype=np.int64)
        full[:n] = np.asarray(chips, dtype=np.int64)
        for v in range(-(-n // 32)):
            word = 0
            for b in range(32):
                word |= int(full[32 * v + b]) << b
            err = await self.cram.write(CODE_RAM_BASE + 4 * (slot * cc // 32 + v), word)
            if err:
                self.error(f"code RAM write slot {slot} word {v} answered err")
        self.mem[slot] = full

    def model(self):
        return am.AcqModel(self.hw, mem=self.mem, grp_l2=self.grp_l2, car_aid=self.car_aid,
                           sec_codes=self.sec_codes, sec_cfg=self.sec_cfg,
                           peak_cfg=self.peak_cfg, peak_floor=self.peak_floor)

    # ------------------------------------------------------------------ plans
    async def load_plan(self, plan):
        """Memory codes, ACQ_GRP_L2, ACQ_CAR_AID and the samples of a plan; waits until the
        samples are written."""
        for s, chips in plan.mem.items():
            await self.load_mem(s, chips)
        for g, (init, out) in plan.grp_l2.items():
            await self.set_grp_l2(g, init, out)
        if plan.car_aid is not None:
            await self.set_car_aid(plan.car_aid)
        if plan.sec_code:
            await self.set_sec_code(plan.sec_code)
        for g, v in plan.sec_codes.items():
            await self.set_sec_code(v, g)
        for g, (n, st) in plan.sec_cfg.items():
            await self.set_sec_cfg(g, n, st)
        if plan.peak_cfg is not None:
            await self.set_peak_cfg(plan.peak_cfg & 7, (plan.peak_cfg >> 8) & 3)
        if plan.peak_floor is not None:
            await self.set_peak_floor(plan.peak_floor)
        for b, (i, q) in plan.samples.items():
            self.queue_samples(b, i, q)
        await self.wait_written()

    async def run_case(self, case):
        """Run one job of a plan, check it bit-exact, check the stimulus' physics on the
        model's result and the cycle registers. Returns (run, model result)."""
        from acg_env.acq_stim import physics
        run = await self.run_job(case.job)
        exp = self.check(run, name=case.name)
        if exp is not None and run.res is not None:
            for e in physics(exp, case):
                self.error(e)
            await self.check_cycle_regs(run, case.name)
        return run, exp

    async def run_plan(self, plan):
        await self.load_plan(plan)
        out = []
        for c in plan.cases:
            out.append(await self.run_case(c))
        return out

    # ------------------------------------------------------------------ jobs
    def job_limit(self, job):
        """A generous bound on a job's cycles (a hang fails the job, not the whole run): eight
        times its compute cycles, two cycles per map-dump beat, a fixed allowance."""
        if am.check_job(job, self.hw, self.sec_cfg):
            return 2000
        gn = (1 << job.group) * self.N
        passes = -(-job.phase_count // gn) * job.dop_passes + job.verify_en
        cyc = passes * job.coh * job.noncoh * self.N
        dump = passes * self.S * self.N // 4 * (1 + self.B) if job.map_dump else 0
        return 20000 + 8 * cyc + 2 * dump

    async def run_job(self, job, abort_after=None, limit=None, wait_map=True):
        """Offer a job, wait for its result; abort_after: pulse abort_i that many cycles after
        the acceptance; wait_map: with MAP_DUMP also wait for the last pass's dump, which
        runs after the result. Returns the JobRun (res None if no result came within the
        limit)."""
        if limit is None:
            limit = self.JOB_LIMIT if self.JOB_LIMIT is not None else self.job_limit(job)
        while self.cur is not None and self.cur.res is None:
            await RisingEdge(self.dut.clk_i)
        run = JobRun(job=job)
        self.prev_run = self.cur
        self.cur = None
        self.offer = run
        t0 = self.cycle
        while run.accept_cycle is None:
            await RisingEdge(self.dut.clk_i)
            if self.cycle - t0 > 2000:
                self.error(f"job {job.job_id}: not accepted within 2000 cycles")
                self.offer = None
                return run
        if abort_after is not None:
            self.abort_at = run.accept_cycle + abort_after
        while run.res is None:
            await RisingEdge(self.dut.clk_i)
            if self.cycle - run.accept_cycle > limit:
                self.error(f"job {job.job_id}: no result within {limit} cycles")
                return run
        # a few cycles for stray beats after the result
        await self.cycles(4)
        if wait_map and job.map_dump and run.res["status"] in (am.ST_NONE, am.ST_DETECTED, am.ST_CONFIRMED):
            await self.wait_dump(run)
        return run

    def expect(self, run, start_sidx=None):
        """Model result for a run (start_sidx: the engine's START_SIDX for a start_now
        job)."""
        band = self.band_samples(run.job.band) if run.job.band < self.NP else None
        return self.model().run_job(run.job, band, start_sidx)

    def check(self, run, exp=None, name=None):
        """Compare a finished run with the model; returns the model result."""
        job = run.job
        where = name or f"job {job.job_id}"
        got = run.res
        if got is None:
            self.error(f"{where}: no result")
            return exp
        if exp is None:
            s0 = None
            if job.start_now and got["status"] != am.ST_DESC_ERR:
                s0 = got["start_sidx"]
                self.check_start_now(run, where)
            exp = self.expect(run, s0)
        errs = []

        def chk(fname, e, g):
            if e != g:
                errs.append(f"{where}: {fname} = 0x{g:x}, expected 0x{e:x}")

        chk("status", exp.status, got["status"])
        if exp.status == am.ST_DESC_ERR:
            if run.rd_cmds:
                errs.append(f"{where}: descriptor error but {len(run.rd_cmds)} read commands")
            exp.start_sidx = run.w_accept if job.start_now else job.start_sidx
        if exp.status == am.ST_DESC_ERR or got["status"] in (am.ST_ABORTED, am.ST_OVERRUN):
            # STATUS 5, 6 and 7: STATUS, START_SIDX, CYC_BUSY, CYC_JOB and BLOCKS only; every
            # other field is 0 (acquisition chapter, Control, Result fields)
            if exp.status == am.ST_DESC_ERR:
                chk("start_sidx", exp.start_sidx, got["start_sidx"])
                chk("blocks", 0, got["blocks"])
                chk("cyc_busy", 0, got["cyc_busy"])
            self._check_zero(got, where, errs)
            self._report(errs)
            return exp
        if got["status"] != exp.status:
            self.logger.info(f"{where}: model best {exp.best} noise {exp.noise} ratio "
                             f"{exp.best_ratio} verify {exp.verify_mag}")
        chk("sat", exp.sat, got["sat"])
        chk("nc_sat", exp.nc_sat, got["nc_sat"])
        chk("start_sidx", exp.start_sidx, got["start_sidx"])
        chk("noise", exp.noise, got["noise"])
        f = exp.best.fields()
        chk("best.phase", f["phase"], got["best_phase"])
        chk("best.bin", f["bin"], got["best_bin"])
        chk("best.pass", f["pass_"], got["best_pass"])
        chk("best.mag", f["mag"], got["best_mag"])
        chk("best.section", f["section"], got["best_section"])
        chk("best_fw", exp.best_fw, got["best_fw"])
        chk("best_ratio", exp.best_ratio, got["best_ratio"])
        self._check_list(got, exp, chk)
        chk("blocks", exp.blocks, got["blocks"])
        chk("cyc_busy (BLOCKS x N)", exp.blocks * self.N, got["cyc_busy"])
        self._check_map(run, exp, where, errs)
        if exp.status == am.ST_CONFIRMED:
            # the group's code: the slot for a memory code, LFSR 2's INIT and OUT for a dual
            # LFSR (the fields the other code source does not use are not specified)
            if job.code_src == 1:
                chk("ho_mem_slot", exp.ho_mem_slot, got["ho_mem_slot"])
            else:
                chk("ho_l2_init", exp.ho_l2_init, got["ho_l2_init"])
                chk("ho_l2_out", exp.ho_l2_out, got["ho_l2_out"])
            self._check_handover(run, exp, where, errs)
        else:
            # STATUS 0 and 1: no handover values (HO_VALID 0, values 0)
            for fname in ("ho_valid", "ho_sidx", "ho_cp_frac", "ho_step", "ho_fw"):
                chk(fname, 0, got[fname])
        self._report(errs)
        self.logger.info(f"{where}: status {got['status']} best phase {got['best_phase']} bin "
                         f"{am.s8(got['best_bin'])} pass {got['best_pass']} mag "
                         f"{got['best_mag']} noise {got['noise']} ratio "
                         f"{got['best_ratio'] / 256:.1f} ho_valid {got['ho_valid']} blocks "
                         f"{got['blocks']} cycles {run.result_cycle - run.accept_cycle}: "
                         f"{len(errs)} mismatches")
        if exp.status == am.ST_DETECTED and job.verify_en:
            self.cov("cp_acq_detect_no_confirm")
        if exp.status == am.ST_CONFIRMED:
            self.cov("cp_acq_confirm")
        if len(exp.passes) > 1:
            self.cov("cp_acq_multi_pass")
        return exp

    def _check_list(self, got, exp, chk):
        """PEAKS, the distinct list (entries q >= PEAKS are 0) and the group bests (0 for
        g >= NG) against the model."""
        zero = am.Peak()
        exp_top = list(exp.top) + [zero] * (am.ACQ_TOP - len(exp.top))
        for q, pk in enumerate(exp_top):
            e = pk.fields()
            gq = got["top"][q]
            for fn, gn in (("phase", "phase"), ("bin", "bin"), ("section", "section"),
                           ("pass_", "pass"), ("mag", "mag")):
                chk(f"top[{q}].{gn}", e[fn], gq[gn])
        if got["peaks"] is None:
            return
        chk("peaks", len(exp.top), got["peaks"])
        for g in range(self.S):
            pk = exp.bests[g] if exp.bests and exp.bests[g] is not None else zero
            e = pk.fields()
            gq = got["bests"][g]
            for fn, gn in (("phase", "phase"), ("bin", "bin"), ("section", "section"),
                           ("pass_", "pass"), ("mag", "mag")):
                chk(f"bests[{g}].{gn}", e[fn], gq[gn])
        if len(exp.top) == am.ACQ_TOP:
            self.cov("cp_acq_list_full")
        elif exp.top:
            self.cov("cp_acq_list_short")
        if got["srch_stall"]:
            self.cov("cp_acq_srch_stall")

    async def check_abort(self, run, where):
        """A job aborted during its run: the STATUS 5 result (check_ended) within ABORT_LIMIT
        cycles of the abort and busy_o low two cycles after it. False when the run has no
        result or ended before the abort (both errors)."""
        if run.res is None:
            self.error(f"{where}: no result")
            return False
        if run.abort_cycle is None:
            self.error(f"{where}: the job ended before the abort (test timing)")
            return False
        if self.check_ended(run, am.ST_ABORTED, where):
            self.cov("cp_acq_abort")
        lat = run.result_cycle - run.abort_cycle
        if lat > ABORT_LIMIT:
            self.error(f"{where}: result {lat} cycles after the abort (limit {ABORT_LIMIT})")
        await self.cycles(2)
        if int(self.dut.busy_o.value):
            self.error(f"{where}: busy_o still set after the aborted job's result")
        return True

    def check_ended(self, run, status, where):
        """A job ended by an abort (STATUS 5) or an overrun (STATUS 6): the status, START_SIDX,
        and 0 in every field but STATUS, START_SIDX, CYC_BUSY, CYC_JOB and BLOCKS; no
        handover."""
        got = run.res
        if got is None:
            self.error(f"{where}: no result")
            return False
        errs = []
        if got["status"] != status:
            errs.append(f"{where}: status {got['status']}, expected {status}")
        s0 = run.w_accept if run.job.start_now else run.job.start_sidx
        if got["start_sidx"] != s0:
            errs.append(f"{where}: START_SIDX {got['start_sidx']}, expected {s0}")
        self._check_zero(got, where, errs)
        self._report(errs)
        return not errs

    def _check_zero(self, got, where, errs):
        keep = ("status", "start_sidx", "cyc_busy", "cyc_job", "blocks")
        for name in RES_SCALARS:
            if name not in keep and got[name] != 0:
                errs.append(f"{where}: {name} = 0x{got[name]:x} with STATUS {got['status']} "
                            f"(only STATUS, START_SIDX, CYC_BUSY, CYC_JOB and BLOCKS are set)")
        for q, e in enumerate(got["top"]):
            if any(e.values()):
                errs.append(f"{where}: top[{q}] {e} not 0 with STATUS {got['status']}")
                break
        if got["peaks"] is None:
            return
        for name in ("peaks", "srch_stall"):
            if got[name]:
                errs.append(f"{where}: {name} = 0x{got[name]:x} with STATUS {got['status']} "
                            f"(only STATUS, START_SIDX, CYC_BUSY, CYC_JOB and BLOCKS are set)")
        for g, e in enumerate(got["bests"]):
            if any(e.values()):
                errs.append(f"{where}: bests[{g}] {e} not 0 with STATUS {got['status']}")
                break

    def _report(self, errs):
        for e in errs:
            self.error(e)

    def _check_map(self, run, exp, where, errs):
        got = run.map_records()
        if not run.job.map_dump:
            if got:
                errs.append(f"{where}: {len(got)} map records without MAP_DUMP")
            return
        self.cov("cp_acq_map_dump")
        exp_recs = exp.map_records
        if len(got) != len(exp_recs):
            errs.append(f"{where}: {len(got)} map records, expected {len(exp_recs)}")
        exp_by = {r[0]: r for r in exp_recs}
        seen = set()
        bad = 0
        for r in got:
            e = exp_by.get(r[0])
            if e is None:
                bad += 1
                if bad <= 3:
                    errs.append(f"{where}: map record header 0x{r[0]:032x} not expected")
                continue
            if r[0] in seen:
                errs.append(f"{where}: map record 0x{r[0]:032x} twice")
            seen.add(r[0])
            if r != e:
                bad += 1
                if bad <= 3:
                    k = next((i for i in range(min(len(r), len(e))) if r[i] != e[i]),
                             min(len(r), len(e)))
                    gv = r[k] if k < len(r) else None
                    ev = e[k] if k < len(e) else None
                    errs.append(f"{where}: map record 0x{r[0]:032x} beat {k}: got "
                                f"{gv if gv is None else hex(gv)}, expected "
                                f"{ev if ev is None else hex(ev)} ({len(r)} beats, "
                                f"expected {len(e)})")
        if bad > 3:
            errs.append(f"{where}: {bad} map records differ")

    def _check_handover(self, run, exp, where, errs):
        """Handover start values (formats chapter, Handover start values): the engine takes
        the writer's index W_c at the confirmation and gives the result once its trackers have
        processed every sample below it. W_c lies between W_lo, the first writer index that
        covers the verification pass's last input sample, and W_res, the index at the result.
        So HO_SIDX / HO_CP_FRAC must be a code-period start of the winner below W_res with no
        later one below W_lo; HO_VALID needs W_res - HO_SIDX <= 8 sbuf_words."""
        got = run.res
        ho = exp.handover
        band = self.bands[run.job.band]
        w_res = band.w_at(run.result_cycle)
        w_lo = (ho.sv + exp.verify_samples + 7) // 8 * 8  # first W covering the last sample
        starts = ho.period_starts(w_res)
        before_lo = [s for s in starts if s[0] < w_lo]
        if got["ho_valid"]:
            pair = (got["ho_sidx"], got["ho_cp_frac"])
            if pair not in starts:
                near = [s for s in starts if abs(s[0] - pair[0]) < 64]
                errs.append(f"{where}: HO_SIDX {pair[0]} / HO_CP_FRAC 0x{pair[1]:08x} is not a "
                            f"code-period start of the winner below the writer's index {w_res} "
                            f"(nearby starts {[(s, hex(c)) for s, c in near]}, SV {ho.sv})")
            later = [s for s in before_lo if s[0] > pair[0]]
            if later:
                errs.append(f"{where}: HO_SIDX {pair[0]} is not the most recent period start: "
                            f"{later[-1][0]} is below the writer's index {w_lo} at the earliest "
                            f"possible confirmation")
            if w_res - pair[0] > self.sbuf_samples:
                errs.append(f"{where}: HO_VALID with HO_SIDX {pair[0]} no longer in the buffer "
                            f"(writer index {w_res})")
            for fname, e in (("ho_step", exp.ho_step), ("ho_fw", exp.ho_fw)):
                if got[fname] != e:
                    errs.append(f"{where}: {fname} = 0x{got[fname]:x}, expected 0x{e:x}")
        else:
            if before_lo and w_res - before_lo[-1][0] <= self.sbuf_samples:
                errs.append(f"{where}: HO_VALID = 0, but the period start {before_lo[-1][0]} is "
                            f"below the writer's index {w_lo} at the earliest confirmation and "
                            f"in the buffer")
            for fname in ("ho_sidx", "ho_cp_frac", "ho_step", "ho_fw"):
                if got[fname] != 0:
                    errs.append(f"{where}: {fname} = 0x{got[fname]:x} without HO_VALID")
        if starts:
            self.cov("ho_period_start_seen")

    def check_start_now(self, run, where):
        """START_SIDX of a start_now job: the writer's wr_sidx of the job's band in the
        accepting cycle (acquisition chapter, Control, Job start)."""
        got = run.res["start_sidx"]
        if got != run.w_accept:
            self.error(f"{where}: START_SIDX {got} of a start_now job, the writer's index in the "
                       f"accepting cycle was {run.w_accept}")

    async def check_cycle_regs(self, run, where):
        """ACQ_CYC_BUSY / ACQ_CYC_JOB of the last job equal the result's counters, and
        CYC_JOB + CYC_WAIT is the job's cycle count from acceptance to result."""
        busy = await self.rd(am.ACQ_BASE + am.ACQ_CYC_BUSY)
        cjob = await self.rd(am.ACQ_BASE + am.ACQ_CYC_JOB)
        cwait = await self.rd(am.ACQ_BASE + am.ACQ_CYC_WAIT)
        stall = await self.rd(am.ACQ_BASE + am.ACQ_SRCH_STALL)
        got = run.res
        run.srch_stall_reg = stall
        # STATUS 5, 6 and 7 give 0 in the result (checked with the other fields)
        if got["srch_stall"] is not None and got["status"] not in (
                am.ST_ABORTED, am.ST_OVERRUN, am.ST_DESC_ERR) and \
                got["srch_stall"] != min(stall, am.SRCH_STALL_MAX):
            self.error(f"{where}: SRCH_STALL {got['srch_stall']} in the result, ACQ_SRCH_STALL "
                       f"{stall} (the field saturates at {am.SRCH_STALL_MAX})")
        if busy != got["cyc_busy"] or cjob != got["cyc_job"]:
            self.error(f"{where}: ACQ_CYC_BUSY/JOB 0x{busy:x}/0x{cjob:x}, result has "
                       f"0x{got['cyc_busy']:x}/0x{got['cyc_job']:x}")
        # CYC_JOB: the cycles after the accepting cycle up to the cycle before the result, less
        # CYC_WAIT (acquisition chapter, Control, Cycle counters)
        span = run.result_cycle - run.accept_cycle - 1
        if cjob + cwait != span:
            self.error(f"{where}: CYC_JOB {cjob} + CYC_WAIT {cwait} = {cjob + cwait}, the test "
                       f"counted {span} cycles after the accepting cycle up to the one before "
                       f"the result")
        return cwait

    def check_phase(self):
        if self.cover:
            self.logger.info(f"cover points hit: {dict(sorted(self.cover.items()))}")
        with open(f"acq_errors_{type(self).__name__}.txt", "w") as fh:
            fh.write("\n".join(self.errors) + "\n")
        super().check_phase()
