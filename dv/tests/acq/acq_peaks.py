"""Distinct peak list: several strong cells of one zone give one entry, and ties (formats
chapter, Cell key and order, Exclusion zone, Distinct peak list L).

Job 1: GPS L1 C/A PRN 5 at SPC 2, one code over all sections, two satellites of that PRN far
apart in phase, one strong (cell phase x.5 between two cells, Doppler between two bins: at
least three cells of its zone above every other list entry) and one weaker, plus noise. The
model must list one entry in the strong satellite's zone, the first, and the weaker satellite
as the second entry; the engine's list, PEAKS, group bests and result bit-exact.

Job 2, ties: DOP_STEP 0 and two Doppler passes (every bin and both passes see the same carrier),
GROUP 0 with every code group on PRN 5 (ACQ_GRP_L2 g = PRN 5's LFSR 2): every cell has equal-MAG
twins in every bin, pass and group, so the list is decided by the key (lower p, g, ph, b). The
model must show at least two entries of equal MAG; the engine's list bit-exact."""

import pyuvm

from acg_env.acq_env import AcqTestBase
from acg_env.acq_stim import (JobCase, Plan, ca_job, ca_l2, fw_of, make_signal, near_phase,
                              place, rq_for)
from acg_model import acq as am
from acg_model import signal as sg

FS = 4.092e6


def zone_cells(res, entry, zc, zb, nw, B, above):
    """Valid cells (MAG > above) of the search in the zone of a list entry."""
    out = []
    x0 = (entry.pass_ // nw) * B + entry.bin + B // 2
    for po in res.passes:
        if po.verify:
            continue
        for s in range(po.mag.shape[0]):
            if int(po.grp[s]) != entry.section:
                continue
            for j in range(po.mag.shape[1]):
                ph = int(po.ph[s][j])
                if abs(ph - entry.phase) > zc:
                    continue
                for b in range(B):
                    x = (po.p // nw) * B + b
                    if abs(x - x0) <= zb and int(po.mag[s][j][b]) > above:
                        out.append((po.p, s, j, b))
    return out


def plan(hw):
    S, N, B = hw["acq_sections"], hw["acq_taps"], hw["acq_bins"]
    main = S > 2
    dstep = 1000.0 if main else 4000.0
    pc = min(S * N, 2046)
    j1 = ca_job(5, FS, job_id=0xA1, log2_spc=1, group=S.bit_length() - 1, phase_start=0,
                phase_count=pc, dop_step=fw_of(dstep, FS), coh=8, noncoh=2, det_thr=3 * 256,
                start_sidx=0)
    j1.rq_shift = rq_for(hw, j1)
    strong = place(sg.gps_l1ca(5, doppler_hz=0.5 * dstep, cn0_dbhz=64.0), FS, 0, j1, 40.5)
    weak = place(sg.gps_l1ca(5, doppler_hz=-1.0 * dstep, cn0_dbhz=55.0), FS, 0, j1,
                 40.5 + pc // 2)
    j2 = ca_job(5, FS, job_id=0xA2, log2_spc=1, group=0, phase_start=0, phase_count=N,
                dop_centre=fw_of(0.5 * dstep, FS), dop_step=0, dop_passes=2, coh=8, noncoh=2,
                det_thr=3 * 256, start_sidx=0)
    j2.rq_shift = j1.rq_shift
    i, q = make_signal(hw, [strong, weak], 16384, FS, seed=91)
    cases = [JobCase("distinct peaks", j1, want_ph=40.5, ph_tol=1.0, want_status=1),
             JobCase("ties", j2, want_status=1)]
    return Plan(samples={0: (i, q)}, cases=cases,
                grp_l2={g: ca_l2(5) for g in range(1, S)}), (40.5, 40.5 + pc // 2)


@pyuvm.test()
class AcqPeaks(AcqTestBase):
    SEED = 7941

    async def run_test(self):
        p, (ph_strong, ph_weak) = plan(self.hw)
        B = self.B
        (r1, e1), (r2, e2) = await self.run_plan(p)
        if e1 is None or e2 is None:
            return
        zc, zb = am.PEAK_CFG_RESET & 7, am.PEAK_CFG_RESET >> 8
        j1 = p.cases[0].job
        nw = -(-j1.phase_count // ((1 << j1.group) * self.N))
        # job 1: one entry for the strong satellite's zone, several strong cells in it
        if len(e1.top) < 2:
            self.error(f"distinct peaks: the model lists {len(e1.top)} entries")
            return
        l0, l1 = e1.top[0], e1.top[1]
        strong = zone_cells(e1, l0, zc, zb, nw, B, l1.mag)
        if len(strong) < 3:
            self.error(f"distinct peaks: {len(strong)} cells of the first entry's zone above the "
                       f"second entry's MAG {l1.mag}; the stimulus is made for at least 3")
        in_zone = [e for e in e1.top if e.section == l0.section and
                   abs(e.phase - l0.phase) <= zc and abs(e.bin - l0.bin) <= zb]
        if len(in_zone) != 1:
            self.error(f"distinct peaks: the model lists {len(in_zone)} entries in one zone")
        lc = j1.lc()
        if not near_phase(l1.phase, ph_weak, lc, 1.5):
            self.error(f"distinct peaks: the model's second entry at phase {l1.phase}, the "
                       f"weaker satellite is at {ph_weak:.1f}")
        self.logger.info(f"distinct peaks: {len(strong)} cells of the first entry's zone above "
                         f"the second entry, list {[(e.phase, e.bin, e.mag) for e in e1.top]}")
        self.cov("cp_acq_list_zone")
        # job 2: ties resolved by the key
        ties = [e for e in e2.top if e.mag == e2.top[0].mag] if e2.top else []
        if len(ties) < 2:
            self.error(f"ties: the model's list has {len(ties)} entries of the first MAG; the "
                       f"stimulus is made for ties")
        else:
            self.cov("cp_acq_list_tie")
        self.logger.info(f"ties: {[(e.pass_, e.section, e.phase, e.bin, e.mag) for e in e2.top]}")
