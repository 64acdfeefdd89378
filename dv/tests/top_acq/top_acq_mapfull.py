"""Top level, a correlation-map dump while ring 2's staging is full: GPS L1 C/A PRN 7 plus noise on
RF port 0 (81.84 Msps, decimated by 20 to 4.092 Msps on band 0), rings 1 and 2 started. Job A
(MAP_DUMP 0) and then job B, the same search with MAP_DUMP 1, while the AXI4 memory holds AWREADY
and WREADY low from before B's submit until B's result is in and its dump is complete
(ACQ_MAP_DONE): ring 2's bus side stops, its crossing and staging fill, and the dump's records
are dropped whole at the staging (the engine never waits for the dump). Then the memory is
released. Checked: both result records bit-exact against the engine and job-queue models
(SRCH_STALL from ACQ_SRCH_STALL for B, the record's own field for A), B's CYC_BUSY equal to A's
and its busy fraction CYC_BUSY / CYC_JOB not below A's by more than 0.5 percentage points;
ring 2's DROP.STAGE > 0; COMMIT + DROP.STAGE + DROP.RING of ring 2 equal to the model's number
of map records of B; every committed ring-2 record bit-exact, in order, a record of B's dump.
Prints TOP_ACQ_MEAS with the drop count and both busy fractions."""

from dataclasses import replace

import pyuvm

from acg_env import top_trk_stim as stim
from acg_env.acq_stim import ca_job, fw_of
from acg_env.top_acq_env import (TopAcqTestBase, cell_phase, desc_words, rec_bytes, res_dict,
                                 ring_writes, rq_for_band, split_records)
from acg_env.top_trk_env import DMA_BASE, R_COMMIT, R_DROP, R_WR_IDX
from acg_model import acq as am
from acg_model import jobq as jm
from acg_model import signal as sg
from acg_model import top as tm

START = 64
COH = {"main": 8, "small": 8}
RING2 = DMA_BASE + 0x180
RING2_SETUP = tm.RingSetup(base=0x1_5680_0000, size_log2=16, burst_len=8, burst_tmo=0,
                           irq_count=1, irq_tmo=0)


@pyuvm.test()
class TopAcqMapFull(TopAcqTestBase):
    SEED = 6741
    WATCHDOG_CYCLES = 400000

    async def body(self):
        am.self_check()
        cfg = self.cfg
        name = self.cfg_name
        S, N = cfg["acq_sections"], cfg["acq_taps"]
        P = cfg["fe_taps_per_phase"]
        port = stim.make_port(name, cfg, 0, 20, seed=7)
        fs = port.fs
        dstep = 1000.0 if S > 2 else 2000.0
        job_a = ca_job(7, fs, job_id=0x5A, log2_spc=0, group=S.bit_length() - 1,
                       dop_centre=0, dop_step=fw_of(dstep, fs), coh=COH[name], noncoh=1,
                       dop_passes=1, det_thr=3 * 256, conf_thr=0, verify_en=0, map_dump=0,
                       start_sidx=START, phase_start=0, phase_count=min(S * N, 1023))
        sat = sg.gps_l1ca(7, code_phase=0.0, doppler_hz=dstep, cn0_dbhz=58.0)
        sat.code_phase = (40.3 - cell_phase(sat, port, P, START, job_a)) % 1023
        mp = COH[name] * N
        n_band = START + 4 * mp + 64
        sig, si, sq = stim.rf_stream(port, [sat], n_band, cfg, seed=29)
        band = am.BandSamples(si, sq, cfg["smp_bits"])
        job_a.rq_shift = rq_for_band(si, sq, cfg["smp_bits"], job_a, START, 4 * mp)
        job_b = replace(job_a, job_id=0x5B, map_dump=1)
        job_a.check_fields()
        job_b.check_fields()
        m = am.AcqModel(cfg)
        r_a = m.run_job(job_a, band)
        r_b = m.run_job(job_b, band)
        if r_a.status != am.ST_DETECTED or not r_b.map_records:
            self.error(f"model: status {r_a.status}, {len(r_b.map_records)} map records")
        # rings 1 and 2, front end, stream
        await self.start_ring1()
        await self.wr_list(ring_writes(RING2_SETUP, RING2))
        writes, enable = tm.fe_writes(port, P)
        await self.wr_list(writes)
        await self.wr(*enable)
        self.send(0, sig)
        await self.drain_driver(40)
        await self.cycles("clk_core", 400)
        self.check_sent(0, sig)
        limit = 40 * COH[name] * N + 40000
        # job A, memory free
        words_a = desc_words(job_a, prio=1)
        await self.submit(0, words_a)
        await self.wait_finished(1, limit)
        busy_a = await self.rd(am.ACQ_BASE + am.ACQ_CYC_BUSY)
        cjob_a = await self.rd(am.ACQ_BASE + am.ACQ_CYC_JOB)
        await self.wait_dma_idle(20000)
        # job B with the memory held: ring 2's staging fills
        self.mem.block(aw=True, w=True)
        words_b = desc_words(job_b, prio=1)
        await self.submit(1, words_b)
        await self.wait_finished(2, limit)
        busy_b = await self.rd(am.ACQ_BASE + am.ACQ_CYC_BUSY)
        cjob_b = await self.rd(am.ACQ_BASE + am.ACQ_CYC_JOB)
        stall_b = await self.rd(am.ACQ_BASE + am.ACQ_SRCH_STALL)
        done = 0
        for _ in range(limit // 200):
            done = (await self.rd(am.ACQ_BASE + am.ACQ_MAP_DONE)) & 0xFFFF
            if done >= 1:
                break
            await self.cycles("clk_bus", 200)
        if done < 1:
            self.error(f"ACQ_MAP_DONE count {done}: job B's dump did not complete")
        drop_held = await self.rd(RING2 + R_DROP)
        self.mem.unblock()
        await self.wait_dma_idle(40000)
        # results
        recs, wr = await self.read_ring1()
        if len(recs) != 2 or wr != 2 * rec_bytes(cfg):
            self.error(f"ring 1: WR_IDX 0x{wr:x}, {len(recs)} records, 2 expected")
            return
        for got, r, words, cjob, stall, tag in (
                (recs[0], r_a, words_a, cjob_a, jm.record_srch_stall(recs[0]), "A"),
                (recs[1], r_b, words_b, cjob_b, stall_b, "B")):
            if jm.bits(got[7], 32, 32) != cjob:
                self.error(f"job {tag}: record CYC_JOB {jm.bits(got[7], 32, 32)}, ACQ_CYC_JOB "
                           f"{cjob}")
            exp = jm.record(words, res_dict(r, r.blocks * N, cjob, stall), None)
            self.check_record(f"job {tag}", got, exp)
        frac_a = busy_a / cjob_a if cjob_a else 0.0
        frac_b = busy_b / cjob_b if cjob_b else 0.0
        if busy_b != busy_a or frac_b < frac_a - 0.005:
            self.error(f"job B with the dump dropped: CYC_BUSY {busy_b} / CYC_JOB {cjob_b} "
                       f"({100 * frac_b:.2f}%), job A {busy_a} / {cjob_a} ({100 * frac_a:.2f}%)")
        # ring 2: drops counted, every record committed or counted, committed ones exact
        drop = await self.rd(RING2 + R_DROP)
        commit = await self.rd(RING2 + R_COMMIT)
        wr2 = await self.rd(RING2 + R_WR_IDX)
        d_stage, d_ring = drop & 0xFFFF, drop >> 16
        n_exp = len(r_b.map_records)
        if not d_stage or not drop_held & 0xFFFF:
            self.error(f"ring 2 DROP 0x{drop:08x} (0x{drop_held:08x} while held): no record "
                       f"dropped at the staging")
        if commit + d_stage + d_ring != n_exp:
            self.error(f"ring 2: COMMIT {commit} + DROP.STAGE {d_stage} + DROP.RING {d_ring} "
                       f"!= {n_exp} map records of job B")
        data = self.mem.read(RING2_SETUP.base, wr2)
        recs2, rest = split_records(data, wr2)
        if rest or len(recs2) != commit:
            self.error(f"ring 2: {len(recs2)} whole records in WR_IDX {wr2} ({rest} bytes "
                       f"left), COMMIT {commit}")
        k = 0
        for n, rec in enumerate(recs2):
            while k < n_exp and r_b.map_records[k] != rec:
                k += 1
            if k == n_exp:
                self.error(f"ring 2 record {n} (beat 0 0x{rec[0]:032x}) is not a record of job "
                           f"B's dump in order")
                break
            k += 1
        self.logger.info(
            f"TOP_ACQ_MEAS {name}: map dump with ring 2 held: {n_exp} records, {commit} "
            f"committed, DROP.STAGE {d_stage}, DROP.RING {d_ring}; busy job A "
            f"{100 * frac_a:.2f}% ({busy_a} / {cjob_a}), job B {100 * frac_b:.2f}% "
            f"({busy_b} / {cjob_b})")
