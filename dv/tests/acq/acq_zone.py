"""Exclusion zone of the distinct peak list across a section boundary and across a Doppler-pass
bin edge, a zone setting other than the reset one, and ACQ_PEAK_FLOOR (formats chapter,
Exclusion zone, Distinct peak list L). GPS L1 C/A at SPC 2.

Job 1: GROUP 1 (two sections a group), PRN 7 at cell phase N - 0.5: its two strong cells are
phase N - 1 (section 0, last phase index) and phase N (section 1, phase index 0) of group 0,
one zone (ph includes the rank offset r N): the model must list one entry for the pair.
Job 2: two Doppler passes, PRN 9 half-way between bin B - 1 of Doppler pass 0 and bin 0 of pass 1
(absolute bins B - 1 and B, one zone): one entry for the pair.
Job 3: job 2 again with ACQ_PEAK_CFG ZC 5, ZB 0 and ACQ_PEAK_FLOOR at the second entry's MAG of
job 2's list: with ZB 0 the two cells across the pass edge are two entries, nothing below
FLOOR is listed and the list is shorter than eight; the model's list must differ from the reset
setting's. Every job bit-exact against the model (list, PEAKS, group bests, result)."""

from dataclasses import replace

import pyuvm

from acg_env.acq_env import AcqTestBase
from acg_env.acq_stim import JobCase, Plan, ca_job, ca_l2, fw_of, make_signal, place, rq_for
from acg_model import acq as am
from acg_model import signal as sg

FS = 4.092e6


def plan(hw):
    S, N, B = hw["acq_sections"], hw["acq_taps"], hw["acq_bins"]
    main = S > 2
    dstep = 1000.0 if main else 4000.0
    j1 = ca_job(7, FS, job_id=0xB1, log2_spc=1, group=1, phase_start=0, phase_count=2 * N,
                dop_step=fw_of(dstep, FS), coh=8, noncoh=2, det_thr=3 * 256, start_sidx=0)
    j1.rq_shift = rq_for(hw, j1)
    s1 = place(sg.gps_l1ca(7, doppler_hz=0.0, cn0_dbhz=62.0), FS, 0, j1, N - 0.5)
    pc = min(S * N, 2046)
    j2 = ca_job(9, FS, job_id=0xB2, log2_spc=1, group=S.bit_length() - 1, phase_start=0,
                phase_count=pc, dop_step=fw_of(dstep, FS), dop_passes=2, coh=8, noncoh=2,
                det_thr=3 * 256, start_sidx=0)
    j2.rq_shift = j1.rq_shift
    ph2 = float(min(300, pc - 28))
    s2 = place(sg.gps_l1ca(9, doppler_hz=(B // 2 - 0.5) * dstep, cn0_dbhz=62.0), FS, 0, j2,
               ph2)
    i, q = make_signal(hw, [s1, s2], 16384, FS, seed=97)
    cases = [JobCase("section boundary", j1, want_ph=N - 0.5, ph_tol=1.0, want_group=0,
                     want_status=1),
             JobCase("Doppler-pass edge", j2, want_ph=ph2, ph_tol=1.0, want_status=1)]
    return Plan(samples={0: (i, q)}, cases=cases,
                grp_l2={g: ca_l2(10 + g) for g in range(1, S)})


def cell_mag(res, p, s, j, b):
    return int(res.passes[p].mag[s][j][b])


@pyuvm.test()
class AcqZone(AcqTestBase):
    SEED = 7951

    async def run_test(self):
        S, N, B = self.S, self.N, self.B
        p = plan(self.hw)
        (_, e1), (_, e2) = await self.run_plan(p)
        if e1 is None or e2 is None:
            return
        # job 1: cells N - 1 (section 0, j N - 1) and N (section 1, j 0) of group 0
        b1 = e1.search_best.bin + B // 2
        pair = (cell_mag(e1, 0, 0, N - 1, b1), cell_mag(e1, 0, 1, 0, b1))
        second = e1.top[1].mag if len(e1.top) > 1 else 0
        if min(pair) <= second:
            self.error(f"section boundary: the cells at phases N - 1 and N have MAG {pair}, not "
                       f"both above the second entry's {second}: the stimulus does not test "
                       f"the boundary")
        n_pair = [e for e in e1.top if e.section == 0 and e.phase in (N - 1, N) and
                  abs(e.bin + B // 2 - b1) <= 1]
        if len(n_pair) != 1:
            self.error(f"section boundary: the model lists {len(n_pair)} entries for the pair")
        else:
            self.cov("cp_acq_zone_section")
        # job 2: bin B - 1 of pass 0 and bin 0 of pass 1 at the best phase
        ph = e2.search_best.phase
        pair = (cell_mag(e2, 0, ph // N, ph % N, B - 1), cell_mag(e2, 1, ph // N, ph % N, 0))
        second = e2.top[1].mag if len(e2.top) > 1 else 0
        if min(pair) <= second:
            self.error(f"Doppler-pass edge: the cells across the edge have MAG {pair}, not both "
                       f"above the second entry's {second}")
        n_pair = [e for e in e2.top if abs(e.phase - ph) <= 2 and
                  (e.pass_, e.bin) in ((0, B // 2 - 1), (1, -B // 2))]
        if len(n_pair) != 1:
            self.error(f"Doppler-pass edge: the model lists {len(n_pair)} entries for the pair")
        else:
            self.cov("cp_acq_zone_pass_edge")
        # job 3: ZC 5, ZB 0 and a FLOOR
        j3 = replace(p.cases[1].job, job_id=0xB3)
        floor = second  # the second entry's MAG with the reset setting
        await self.set_peak_cfg(5, 0)
        await self.set_peak_floor(floor)
        run3 = await self.run_job(j3)
        e3 = self.check(run3, name="ZC 5, ZB 0, FLOOR")
        if run3.res is not None:
            await self.check_cycle_regs(run3, "ZC 5, ZB 0, FLOOR")
        await self.set_peak_cfg(am.PEAK_CFG_RESET & 7, am.PEAK_CFG_RESET >> 8)
        await self.set_peak_floor(0)
        if e3 is None:
            return
        n_pair = [e for e in e3.top if e.phase == ph and
                  (e.pass_, e.bin) in ((0, B // 2 - 1), (1, -B // 2))]
        if len(n_pair) != 2:
            self.error(f"ZB 0: the model lists {len(n_pair)} entries across the pass edge, two "
                       f"expected")
        if any(e.mag < floor for e in e3.top) or not 2 <= len(e3.top) < 8:
            self.error(f"FLOOR {floor}: the model lists {[e.mag for e in e3.top]}")
        if [(e.phase, e.bin, e.pass_) for e in e3.top] == \
                [(e.phase, e.bin, e.pass_) for e in e2.top]:
            self.error("ZC 5, ZB 0 and FLOOR: the model's list is the reset setting's")
        self.cov("cp_acq_zone_cfg")
        self.cov("cp_acq_floor")
        self.logger.info(f"zone: section boundary {[(e.phase, e.bin) for e in e1.top]}; pass "
                         f"edge {[(e.pass_, e.phase, e.bin) for e in e2.top]}; ZC 5 ZB 0 FLOOR "
                         f"{floor}: {[(e.pass_, e.phase, e.bin, e.mag) for e in e3.top]}")
