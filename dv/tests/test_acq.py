"""Acquisition engine (acg_acq with acg_sbuf and acg_code_ram) unit tests, and self-checks of the
acquisition model.

Each configuration builds dv/tb/acg_acq_tb.sv once and runs each cocotb test module of
dv/tests/acq/ as its own pytest case on that one
build (fixed seeds, random initial state, assertions on). The
measurement module prints the partial correlations per busy cycle and the busy fraction (line
ACQ_MEAS).

The model self-checks need no simulator: an injected satellite's peak position, Doppler bin,
confirmation and handover phase, and a slow per-cell evaluation of the formulas (loops over
samples, taps and blocks, written out directly from the formats chapter) against the model's
vectorized passes."""

import sys
from pathlib import Path

import numpy as np
import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))  # dv/: the model package

from acg_runner import run_tb  # noqa: E402
from acg_model import acq as am  # noqa: E402
from acg_model import cfg as acg_cfg  # noqa: E402
from acg_model import codegen as cg  # noqa: E402
from acg_model import signal as sg  # noqa: E402
from acg_model.lane import COS_TAB, SIN_TAB  # noqa: E402

ACQ_TESTS = [
    "acq.acq_regs",
    "acq.acq_desc_err",
    "acq.acq_ca",
    "acq.acq_e1",
    "acq.acq_l5",
    "acq.acq_groups",
    "acq.acq_straddle",
    "acq.acq_bin_edge",
    "acq.acq_verify",
    "acq.acq_sat",
    "acq.acq_wait",
    "acq.acq_overrun",
    "acq.acq_abort",
    "acq.acq_meas",
    "acq.acq_sec",
    "acq.acq_meas_long",
    "acq.acq_map_full",
    "acq.acq_latch",
]


def acq_sources():
    return ["rtl/codegen/codegen.f", "rtl/sbuf/sbuf.f", "rtl/acq/acq.f", "rtl/dma/dma.f",
            "dv/tb/acg_acq_tb.sv"]


# The model's NumPy runs inside the simulation: one BLAS thread, so that idle BLAS threads do not
# compete with the simulator for the core.
SIM_ENV = {"OPENBLAS_NUM_THREADS": "1", "OMP_NUM_THREADS": "1"}


@pytest.mark.parametrize("cfg", ["main", "small"])
@pytest.mark.parametrize("module", ACQ_TESTS)
def test_acq(module, cfg):
    run_tb(module, "acg_acq_tb", acq_sources(), module, cfg=cfg, seed=57,
           extra_env=SIM_ENV)


def dev_run(cfg, modules):
    """Run a subset of the modules (development aid, not collected by pytest)."""
    run_tb("acq", "acg_acq_tb", acq_sources(), ",".join(modules), cfg=cfg, seed=57,
           extra_env=SIM_ENV)


# ---------------------------------------------------------------------- model self-checks
FS = 4.092e6


def _fw(hz):
    return int(round(hz / FS * 2 ** 32)) & am.MASK32


def _ca_job(prn, **kw):
    from acg_env.codegen_env import ca_cfg
    job = am.AcqJob.from_code(ca_cfg(prn), code_step=int(round(sg.CHIP_L1 / FS * 2 ** 32)))
    for k, v in kw.items():
        setattr(job, k, v)
    return job


def _slow_pass_cell(model, job, band, start, res0, fw, g, ph, b, adv):
    """MAG of one cell, with the formulas of the formats chapter written out as loops: levels,
    carrier removal, integrate and dump, requantization, replica, partial correlation per
    block, bin rotation, coherent and non-coherent sums."""
    N, B = model.N, model.B
    mp = job.noncoh * job.coh * N
    spc = 1 << job.log2_spc
    lc = job.code_len * spc
    code = cg.primary_code(model.group_code(job, g), model.mem)
    ds = job.code_step * spc
    z = []
    nfirst = []
    res = res0
    ai = aq = 0
    n = 0
    first = 0
    while len(z) < mp:
        xi = int(band.xi[start - band.base + n])
        xq = int(band.xq[start - band.base + n])
        k = ((n * fw) % 2 ** 32) >> 26
        ai += xi * COS_TAB[k] + xq * SIN_TAB[k]
        aq += xq * COS_TAB[k] - xi * SIN_TAB[k]
        t = res + ds
        if t >= 2 ** 32:
            vals = []
            for a in (ai, aq):
                if job.rq_shift:
                    a = (a + (1 << (job.rq_shift - 1))) >> job.rq_shift
                vals.append(max(-7, min(7, a)))
            z.append(tuple(vals))
            nfirst.append(first)
            first = n + 1
            ai = aq = 0
        res = t % 2 ** 32
        n += 1

    sl = (job.sec_len or 128) if job.sec_en else 1

    def rep(uf):
        # uf: the unreduced replica index; the secondary chip of its primary period
        u = uf % lc
        i = u >> job.log2_spc
        h = u % spc
        bit = int(code[i]) ^ int(bool(job.boc_en and spc >= 2 and h >= spc // 2))
        if job.sec_en:
            bit ^= (model.sec_code >> ((job.sec_start + uf // lc) % sl)) & 1
        return -1 if bit else 1

    beta = b - B // 2
    nc = 0
    for iv in range(job.noncoh):
        ci = cq = 0
        for kk in range(job.coh):
            k = iv * job.coh + kk
            pi = pq = 0
            for t in range(N):
                u = job.phase_start + adv + ph + k * N + t
                pi += z[k * N + t][0] * rep(u)
                pq += z[k * N + t][1] * rep(u)
            th1 = (nfirst[k * N] * job.dop_step) % 2 ** 32
            e = ((beta * th1) % 2 ** 32) >> 26
            ri = (pi * COS_TAB[e] + pq * SIN_TAB[e] + 64) >> 7
            rq = (pq * COS_TAB[e] - pi * SIN_TAB[e] + 64) >> 7
            ci = max(-32767, min(32767, ci + ri))
            cq = max(-32767, min(32767, cq + rq))
        mx, mn = max(abs(ci), abs(cq)), min(abs(ci), abs(cq))
        nc = min(2 ** 32 - 1, nc + mx + (mn >> 2) + (mn >> 3))
    return nc


def test_acq_model_ca_peak():
    """Main configuration, GPS L1 C/A PRN 7 at 100.25 chips and +4 kHz with data bits and a
    weaker PRN 12: peak at cell phase 200 or 201, bin +2 (2 kHz bins), confirmed by the
    verification dwell, and the handover phase at SV is the satellite's code phase there within
    half a chip."""
    hw = acg_cfg.MAIN
    sats = [sg.gps_l1ca(7, code_phase=100.25, doppler_hz=4000.0, cn0_dbhz=60.0),
            sg.gps_l1ca(12, code_phase=700.0, doppler_hz=-3000.0, cn0_dbhz=52.0)]
    ps = sg.composite(sats, 16384, bits=4, fs=FS, seed=5)
    band = am.BandSamples(ps.i_code, ps.q_code, 4)
    job = _ca_job(7, log2_spc=1, group=4, phase_count=2046, dop_step=_fw(2000), coh=8,
                  noncoh=2, code_step=int(round(sg.CHIP_L1 / FS * 2 ** 32)), det_thr=3 * 256,
                  conf_thr=2 * 256, verify_en=1, map_dump=1, rq_shift=8)
    m = am.AcqModel(hw)
    r = m.run_job(job, band, 0)
    assert r.status == am.ST_CONFIRMED, r
    assert r.top[0].phase in (200, 201) and r.top[0].bin == 2, r.top[0]
    assert r.best.phase in (200, 201) and r.best.bin in (1, 2, 3)
    assert r.blocks == 2 * 16  # one search pass and the verification pass
    assert len(r.map_records) == hw["acq_sections"] * hw["acq_taps"] // 4
    assert all(len(x) == 1 + hw["acq_bins"] for x in r.map_records)
    ho = r.handover
    true = sats[0].code_phase_at(ho.sv / FS) % 1023
    got = ho.ci + ho.cf / 2 ** 32
    assert abs(got - true) <= 0.75, (got, true)
    starts = ho.period_starts(16384)
    assert starts, "no code-period start after SV"
    for sidx, cf in starts:
        assert cf < job.code_step
        t = sats[0].code_phase_at(sidx / FS) % 1023
        assert min(t, 1023 - t) < 0.75, (sidx, t)
    # the record layout carries the fields
    rec = am.result_record(r, 9)
    assert rec[0] & 0xFF == 0x02 and (rec[0] >> 24) & 0xF == am.ST_CONFIRMED


def test_acq_model_groups_small():
    """Smallest configuration, one code per section (GROUP 0) over two C/A PRNs (group 1 from
    ACQ_GRP_L2 1), 2-bit samples: each group's best cell is at its own satellite."""
    hw = acg_cfg.SMALL
    from acg_env.codegen_env import ca_cfg
    sats = [sg.gps_l1ca(3, code_phase=20.0, doppler_hz=0.0, cn0_dbhz=62.0),
            sg.gps_l1ca(9, code_phase=40.0, doppler_hz=0.0, cn0_dbhz=62.0)]
    ps = sg.composite(sats, 8192, bits=2, fs=FS, seed=9)
    band = am.BandSamples(ps.i_code, ps.q_code, 2)
    c9 = ca_cfg(9)
    job = _ca_job(3, log2_spc=1, group=0, phase_start=8, phase_count=100, dop_step=_fw(8000),
                  coh=2, noncoh=2, det_thr=256, rq_shift=7)
    m = am.AcqModel(hw, grp_l2={1: c9.l2_init | (c9.l2_out << 16)})
    r = m.run_job(job, band, 0)
    best = {}
    for po in r.passes:
        for s in range(hw["acq_sections"]):
            g = int(po.grp[s])
            valid = po.ph[s] < job.phase_count
            mm = np.where(valid[:, None], po.mag[s], -1)
            j, b = np.unravel_index(np.argmax(mm), mm.shape)
            cand = (int(mm[j, b]), int(po.ph[s][j]))
            if cand > best.get(g, (-1, 0)):
                best[g] = cand
    assert abs(best[0][1] - (40 - 8)) <= 1, best
    assert abs(best[1][1] - (80 - 8)) <= 1, best


@pytest.mark.parametrize("hwname", ["main", "small"])
def test_acq_model_slow_cells(hwname):
    """Vectorized passes against the per-cell loops for a memory code with BOC at SPC 4, COH 2,
    NONCOH 2, a non-zero Doppler centre and step, a window offset, code groups, and the
    verification pass (replica advanced by MP, data after the search data)."""
    _slow_cells(hwname, sec=False)


@pytest.mark.parametrize("hwname", ["main", "small"])
def test_acq_model_slow_cells_sec(hwname):
    """As test_acq_model_slow_cells with the secondary-code wipe-off: SEC_EN, a 7-chip code
    from ACQ_SEC_CODE, SEC_START 5 (the per-cell loops apply the formats chapter's C[U] with
    the unreduced index U, also in the verification pass)."""
    _slow_cells(hwname, sec=True)


def _slow_cells(hwname, sec):
    hw = acg_cfg.CONFIGS[hwname]
    rng = np.random.default_rng(3)
    S, N, B = hw["acq_sections"], hw["acq_taps"], hw["acq_bins"]
    clen = 255
    mem = {s: rng.integers(0, 2, size=hw["code_chips"]) for s in range(hw["code_slots"])}
    fs = 8.184e6
    chips = np.asarray(mem[1][:clen], dtype=np.int8)
    from acg_model import codes
    sat = sg.Satellite("m", [sg.Component(codes.chip_to_level(chips))], boc=True,
                       code_phase=30.4, doppler_hz=1500.0, cn0_dbhz=62.0)
    ps = sg.composite([sat], 16384, bits=hw["smp_bits"], fs=fs, seed=4)
    band = am.BandSamples(ps.i_code, ps.q_code, hw["smp_bits"])
    grp = 1 if S > 2 else 0
    job = am.AcqJob(code_src=1, boc_en=1, mem_slot=0 if S > 2 else 1, code_len=clen,
                    log2_spc=2, group=grp, phase_start=5, phase_count=min(4 * clen, 3 * N),
                    dop_centre=_fw(-500.0), dop_step=_fw(700.0), coh=2, noncoh=2,
                    dop_passes=2, code_step=int(round(sg.CHIP_L1 / fs * 2 ** 32)),
                    det_thr=256, conf_thr=0, verify_en=1, rq_shift=9 if hw["smp_bits"] == 4
                    else 8)
    sec_code = 0
    if sec:
        job.sec_en, job.sec_len, job.sec_start = 1, 7, 5
        sec_code = 0b0110100 | (int(rng.integers(0, 1 << 60)) << 7)
    m = am.AcqModel(hw, mem=mem, sec_code=sec_code)
    r = m.run_job(job, band, 40)
    assert sec or r.status == am.ST_CONFIRMED
    picks = [(0, 0, 0, 0), (1, S - 1, N - 1, B - 1), (len(r.passes) - 2, S // 2, 7, 1)]
    picks += [(len(r.passes) - 1, s, j, b) for s, j, b in ((0, 0, B // 2), (0, 2, B // 2 - 1),
                                                            (S - 1, N - 3, 0))]
    nw = -(-job.phase_count // ((1 << job.group) * N))
    for pidx, s, j, b in picks:
        po = r.passes[pidx]
        if po.verify:
            start, res0, fw, adv = r.next_sidx, r.res_end, po.fw, job.noncoh * job.coh * N
        else:
            start, res0, fw, adv = 40, 0, po.fw, 0
            d = po.p // nw
            assert fw == (job.dop_centre + d * B * job.dop_step) & am.MASK32
        want = _slow_pass_cell(m, job, band, start, res0, fw, int(po.grp[s]),
                               int(po.ph[s][j]), b, adv)
        assert int(po.mag[s][j][b]) == want, (pidx, s, j, b, int(po.mag[s][j][b]), want)
