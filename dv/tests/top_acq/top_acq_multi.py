"""Top level, several satellites in one job's distinct peak list: GPS L1 C/A on RF port 0 at
81.84 Msps, front end decimating by 20 to 4.092 Msps on band 0, noise, and four satellites: two
of PRN 7 far apart in code phase (code group 0, the descriptor's code) and one each of PRN 12
and PRN 21 in code groups 1 and 2 (ACQ_GRP_L2 g written over AXI4-Lite); in the smallest
configuration (two code groups) PRN 7 twice in group 0 and PRN 12 in group 1. One search job
(SPC 1, GROUP log2 S - 2 in main: four groups of four sections, 512 phases each; GROUP 0 in the
smallest: two groups of 64 phases), one Doppler pass, no verification; in the main
configuration ACQ_PEAK_CFG sets a zone of +-3 bins (the Doppler sidelobes). The model must list
every satellite as its own entry of the distinct peak list (the entry in the satellite's code
group within 1.5 cells of its phase) and the engine's record (8 + ceil(S / 2) beats: PEAKS,
the list, the group bests, SRCH_STALL against ACQ_SRCH_STALL) must be bit-exact against the
engine and job-queue models. Prints TOP_ACQ_MEAS with the list."""

import pyuvm

from acg_env import top_trk_stim as stim
from acg_env.acq_stim import ca_job, ca_l2, fw_of, near_phase
from acg_env.top_acq_env import (TopAcqTestBase, cell_phase, desc_words, rec_bytes, res_dict,
                                 rq_for_band)
from acg_model import acq as am
from acg_model import jobq as jm
from acg_model import signal as sg
from acg_model import top as tm

START = 64
COH = {"main": 4, "small": 8}  # 512 decimated samples at SPC 1: 0.5 ms
DSTEP = {"main": 1000.0, "small": 2000.0}
# ACQ_PEAK_CFG: in the main configuration the zone spans +-3 bins, the first Doppler sidelobes
# of a 0.5 ms coherent interval at 1 kHz bins (1.5 / 0.5 ms), which the reset zone of +-1 bin
# keeps as entries of their own; the smallest configuration keeps the reset zone.
PEAK_CFG = {"main": 0x302, "small": am.PEAK_CFG_RESET}


@pyuvm.test()
class TopAcqMulti(TopAcqTestBase):
    SEED = 6731
    WATCHDOG_CYCLES = 300000

    async def body(self):
        am.self_check()
        cfg = self.cfg
        name = self.cfg_name
        S, N, B = cfg["acq_sections"], cfg["acq_taps"], cfg["acq_bins"]
        main = S > 2
        P = cfg["fe_taps_per_phase"]
        port = stim.make_port(name, cfg, 0, 20, seed=5)
        fs = port.fs
        group = S.bit_length() - 3 if main else 0
        G = 1 << group
        job = ca_job(7, fs, job_id=0x57, log2_spc=0, group=group, dop_centre=0,
                     dop_step=fw_of(DSTEP[name], fs), coh=COH[name], noncoh=1, dop_passes=1,
                     det_thr=3 * 256, conf_thr=0, verify_en=0, map_dump=0, start_sidx=START,
                     phase_start=0, phase_count=G * N)
        # (PRN, code group, cell phase, Doppler in steps, C/N0)
        span = G * N
        want = [(7, 0, 0.15 * span + 0.3, 1.0, 58.0), (7, 0, 0.7 * span + 0.6, -1.0, 56.0),
                (12, 1, 0.4 * span + 0.2, 0.0, 58.0)]
        if main:
            want.append((21, 2, 0.55 * span + 0.4, 2.0, 57.0))
        grp_l2 = {1: ca_l2(12), 2: ca_l2(21)} if main else {1: ca_l2(12)}
        for g in range(3, S >> group):
            grp_l2[g] = ca_l2(25 + g)
        sats = []
        for prn, g, ph, dop, cn0 in want:
            sat = sg.gps_l1ca(prn, code_phase=0.0, doppler_hz=dop * DSTEP[name], cn0_dbhz=cn0)
            base = cell_phase(sat, port, P, START, job)
            sat.code_phase = (ph - base) % 1023
            sats.append(sat)
        mp = COH[name] * N
        n_band = START + 4 * mp + 64
        sig, si, sq = stim.rf_stream(port, sats, n_band, cfg, seed=23)
        band = am.BandSamples(si, sq, cfg["smp_bits"])
        job.rq_shift = rq_for_band(si, sq, cfg["smp_bits"], job, START, 4 * mp)
        job.check_fields()
        regs = {g: init | out << 16 for g, (init, out) in grp_l2.items()}
        r = am.AcqModel(cfg, grp_l2=regs, peak_cfg=PEAK_CFG[name]).run_job(job, band)
        for (prn, g, ph, _, _), sat in zip(want, sats):
            got_ph = cell_phase(sat, port, P, START, job)
            hit = [e for e in r.top if e.section == g and near_phase(e.phase, got_ph, job.lc())]
            if len(hit) != 1:
                self.error(f"model: PRN {prn} (group {g}, cell phase {got_ph:.2f}) has "
                           f"{len(hit)} list entries; list "
                           f"{[(e.section, e.phase, e.bin, e.mag) for e in r.top]}")
        # program: code groups, ring 1, front end, stream
        for g, v in regs.items():
            await self.wr(am.ACQ_BASE + am.ACQ_GRP_L2 + 4 * g, v)
        await self.wr(am.ACQ_BASE + am.ACQ_PEAK_CFG, PEAK_CFG[name])
        await self.start_ring1()
        writes, enable = tm.fe_writes(port, P)
        await self.wr_list(writes)
        await self.wr(*enable)
        self.send(0, sig)
        await self.drain_driver(40)
        await self.cycles("clk_core", 400)
        self.check_sent(0, sig)
        words = desc_words(job, prio=2)
        await self.submit(0, words)
        await self.wait_finished(1, 40 * job.coh * N + 40000)
        await self.wait_dma_idle(20000)
        recs, wr = await self.read_ring1()
        if len(recs) != 1 or wr != rec_bytes(cfg):
            self.error(f"ring 1: WR_IDX 0x{wr:x}, {len(recs)} records, 1 expected")
            return
        got = recs[0]
        stall = await self.rd(am.ACQ_BASE + am.ACQ_SRCH_STALL)
        if jm.record_srch_stall(got) != min(stall, am.SRCH_STALL_MAX):
            self.error(f"record SRCH_STALL {jm.record_srch_stall(got)}, ACQ_SRCH_STALL {stall}")
        cyc_busy = r.blocks * N
        cyc_job = jm.bits(got[7], 32, 32)
        if not cyc_busy <= cyc_job <= 4 * cyc_busy + 4000:
            self.error(f"CYC_JOB {cyc_job} outside [{cyc_busy}, {4 * cyc_busy + 4000}]")
        exp = jm.record(words, res_dict(r, cyc_busy, cyc_job, stall), None)
        bad = self.check_record("job 0x57", got, exp)
        if jm.record_peaks(got) < len(want):
            self.error(f"PEAKS {jm.record_peaks(got)}: fewer entries than satellites")
        self.logger.info(
            f"TOP_ACQ_MEAS {name}: {len(want)} satellites, GROUP {group}, PEAKS "
            f"{jm.record_peaks(got)}, list {[(e.section, e.phase, e.bin, e.mag) for e in r.top]}"
            f", SRCH_STALL {stall}, record {'bit-exact' if not bad else f'{bad} beats differ'}")
