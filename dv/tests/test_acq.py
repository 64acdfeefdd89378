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
vectorized passes, with per-group secondary codes; the distinct peak list against a slow
evaluation of its definition (every cell in visiting order, a copy of the list after every step,
the zone rule per candidate) on noise jobs and hand-built MAG arrays, the group bests against a
brute-force minimum, the per-group job checks and the record layout."""

import sys
from dataclasses import replace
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
    "acq.acq_peaks",
    "acq.acq_zone",
    "acq.acq_stall",
    "acq.acq_group_modes",
    "acq.acq_sec_groups",
    "acq.acq_meas3",
    "acq.acq_abort_start",
    "acq.acq_seg_cont",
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

    # the group's secondary code: group 0 from the descriptor and ACQ_SEC_CODE 0, group g >= 1
    # from ACQ_SEC_CFG g ([6:0] SEC_LEN, 0 means 128; [14:8] SEC_START) and ACQ_SEC_CODE g
    if g == 0:
        sec_len, sec_start = job.sec_len, job.sec_start
    else:
        reg = model.sec_cfg.get(g, 0)
        sec_len, sec_start = reg & 0x7F, (reg >> 8) & 0x7F
    sec_word = model.sec_codes.get(g, 0)
    sl = (sec_len or 128) if job.sec_en else 1

    def rep(uf):
        # uf: the unreduced replica index; the secondary chip of its primary period
        u = uf % lc
        i = u >> job.log2_spc
        h = u % spc
        bit = int(code[i]) ^ int(bool(job.boc_en and spc >= 2 and h >= spc // 2))
        if job.sec_en:
            bit ^= (sec_word >> ((sec_start + uf // lc) % sl)) & 1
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


@pytest.mark.parametrize("hwname", ["main", "small"])
def test_acq_model_slow_cells_sec_groups(hwname):
    """As test_acq_model_slow_cells_sec with a secondary code of its own for every code group
    (group 0: descriptor SEC_LEN 7, SEC_START 5 and ACQ_SEC_CODE 0; group g >= 1: ACQ_SEC_CFG g
    with other lengths and starts and ACQ_SEC_CODE g), GROUP 0 so that every section is a
    group; the verification pass uses the best entry's group's secondary code."""
    _slow_cells(hwname, sec=True, per_group=True)


def _slow_cells(hwname, sec, per_group=False):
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
    grp = 1 if S > 2 and not per_group else 0
    job = am.AcqJob(code_src=1, boc_en=1, mem_slot=0 if S > 2 or per_group else 1,
                    code_len=clen,
                    log2_spc=2, group=grp, phase_start=5, phase_count=min(4 * clen, 3 * N),
                    dop_centre=_fw(-500.0), dop_step=_fw(700.0), coh=2, noncoh=2,
                    dop_passes=2, code_step=int(round(sg.CHIP_L1 / fs * 2 ** 32)),
                    det_thr=256, conf_thr=0, verify_en=1, rq_shift=9 if hw["smp_bits"] == 4
                    else 8)
    sec_code = 0
    sec_codes = {}
    sec_cfg = {}
    if sec:
        job.sec_en, job.sec_len, job.sec_start = 1, 7, 5
        sec_code = 0b0110100 | (int(rng.integers(0, 1 << 60)) << 7)
    if per_group:
        for g in range(1, S):
            sl = (3, 11, 0, 25)[g % 4]  # 0: 128 chips
            sec_cfg[g] = am.sec_cfg_value(sl, (g * 7) % (sl or 128))
            sec_codes[g] = int(rng.integers(0, 1 << 62)) | (int(rng.integers(0, 1 << 62)) << 64)
    m = am.AcqModel(hw, mem=mem, sec_code=sec_code, sec_codes=sec_codes, sec_cfg=sec_cfg)
    r = m.run_job(job, band, 40)
    if per_group:
        # the satellite's code is slot 1, group 1's code (MEM_SLOT 0): the search's best entry
        # is in group 1, so that the verification pass runs group 1's secondary code
        assert r.best.section == 1 and r.passes[-1].verify, r.best
    assert sec or r.status == am.ST_CONFIRMED
    picks = [(0, 0, 0, 0), (1, S - 1, N - 1, B - 1), (len(r.passes) - 2, S // 2, 7, 1)]
    if per_group:
        picks += [(0, s, (5 * s) % N, s % B) for s in range(1, S)]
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


# ---------------------------------------------------------------------- distinct peak list
def _first(c, e):
    """K(c) > K(e): c comes first (larger MAG; equal MAG: lower p, g, ph, b), field by field
    as the formats chapter writes the key (c, e: dicts)."""
    if c["mag"] != e["mag"]:
        return c["mag"] > e["mag"]
    for f in ("p", "g", "ph", "b"):
        if c[f] != e[f]:
            return c[f] < e[f]
    return False


def _slow_distinct(passes, nw, B, phase_count, zc, zb, floor, dl=3):
    """Independent slow evaluation of the distinct peak list L (formats chapter, Acquisition
    engine: Visiting order and steps, Distinct peak list L): every cell of every search pass
    listed in visiting order with its step t, a copy of L kept after every step, the step
    threshold from the copy of step t - 1 - DL, the zone rule written out per candidate.
    Returns (L as a list of cell dicts, candidates)."""
    visit = []  # (t, cell)
    for q, po in enumerate(passes):
        S, N, _ = po.mag.shape
        for j in range(N):
            for s in range(S):
                for b in range(B):
                    ph = int(po.ph[s][j])
                    if ph >= phase_count:
                        continue
                    visit.append((q * N + j, dict(mag=int(po.mag[s][j][b]), p=int(po.p),
                                                  g=int(po.grp[s]), ph=ph, b=b,
                                                  x=(int(po.p) // nw) * B + b)))
    lst = []
    after = {}  # step -> copy of L after every candidate of the steps up to it
    ncand = 0
    last_t = -1
    for t, c in visit:
        while last_t < t - 1:  # steps without a cell keep L unchanged
            last_t += 1
            after[last_t] = list(lst)
        if last_t == t - 1:
            after[t - 1] = list(lst)
            last_t = t
        old = after.get(t - 1 - dl, [])
        eighth = old[7]["mag"] if len(old) >= 8 else 0
        if c["mag"] < max(floor, eighth):
            continue
        ncand += 1
        zone = [e for e in lst if e["g"] == c["g"] and abs(e["ph"] - c["ph"]) <= zc
                and abs(e["x"] - c["x"]) <= zb]
        if zone:
            if all(_first(c, e) for e in zone):
                lst = [e for e in lst if e not in zone]
            else:
                continue
        elif len(lst) == 8:
            if _first(c, lst[7]):
                lst = lst[:7]
            else:
                continue
        k = 0
        while k < len(lst) and _first(lst[k], c):
            k += 1
        lst.insert(k, c)
    return lst, ncand


def _model_list(res, B):
    return [dict(mag=p.mag, p=p.pass_, g=p.section, ph=p.phase, b=p.bin + B // 2)
            for p in res.top]


def _list_props(lst, best, floor, zc, zb, nw, B):
    """Properties of any L: key order, no two entries of one zone, L[0] the best entry when
    FLOOR <= its MAG."""
    for a, b in zip(lst, lst[1:]):
        assert _first(a, b), (a, b)
    for i, a in enumerate(lst):
        for b in lst[i + 1:]:
            xa = (a["p"] // nw) * B + a["b"]
            xb = (b["p"] // nw) * B + b["b"]
            assert not (a["g"] == b["g"] and abs(a["ph"] - b["ph"]) <= zc
                        and abs(xa - xb) <= zb), (a, b)
    if floor <= best.mag:
        assert lst and lst[0]["mag"] == best.mag and lst[0]["ph"] == best.phase, (lst, best)


def _noise_job(hwname, seed, **kw):
    """A noise-plus-satellite job with several passes (two windows, two Doppler passes)."""
    hw = acg_cfg.CONFIGS[hwname]
    N = hw["acq_taps"]
    sats = [sg.gps_l1ca(5, code_phase=60.0, doppler_hz=1000.0, cn0_dbhz=50.0),
            sg.gps_l1ca(5, code_phase=700.0, doppler_hz=-2000.0, cn0_dbhz=48.0)]
    ps = sg.composite(sats, 8192, bits=hw["smp_bits"], fs=FS, seed=seed)
    band = am.BandSamples(ps.i_code, ps.q_code, hw["smp_bits"])
    G = 1 << kw.get("group", 0)
    args = dict(log2_spc=1, group=0, phase_count=min(2046, 2 * G * N - 5), dop_step=_fw(1000),
                dop_centre=_fw(-1500), coh=2, noncoh=2, dop_passes=2, det_thr=0,
                rq_shift=7 if hw["smp_bits"] == 2 else 8)
    args.update(kw)
    return hw, band, _ca_job(5, **args)


@pytest.mark.parametrize("hwname", ["main", "small"])
def test_acq_model_list_slow(hwname):
    """The model's distinct list (per-step NumPy filter, candidate loop) against the slow
    evaluation on noise-and-satellite jobs over several passes, with the reset zone, a wider
    and a zero zone, a FLOOR, and every grouping mode; the group bests against a brute-force
    minimum per group; the list properties."""
    S = acg_cfg.CONFIGS[hwname]["acq_sections"]
    cases = [(0, 0x102, 0), (1, 0x307, 0), (2, 0x000, 0), (3, 0x102, 1 << 30)]
    for grp in range(S.bit_length()):
        cases.append((10 + grp, 0x201, 0))
    for seed, pcfg, floor in cases:
        grp = seed - 10 if seed >= 10 else 0
        hw, band, job = _noise_job(hwname, seed, group=grp)
        m = am.AcqModel(hw, grp_l2={g: 0x155 + 3 * g for g in range(1, S)}, peak_cfg=pcfg,
                        peak_floor=floor)
        r = m.run_job(job, band, 0)
        B = m.B
        zc, zb = pcfg & 7, (pcfg >> 8) & 3
        nw = -(-job.phase_count // ((1 << job.group) * m.N))
        floor_eff = floor
        if floor == 1 << 30:  # a FLOOR between the noise and the peak
            floor_eff = (r.noise + r.best.mag) // 2
            m = am.AcqModel(hw, grp_l2=m.grp_l2, peak_cfg=pcfg, peak_floor=floor_eff)
            r = m.run_job(job, band, 0)
            assert 0 < len(r.top) < 8 or r.candidates < m.S * m.N * m.B, r.candidates
            assert all(p.mag >= floor_eff for p in r.top)
        want, ncand = _slow_distinct(r.passes, nw, B, job.phase_count, zc, zb, floor_eff)
        got = _model_list(r, B)
        assert got == [{k: e[k] for k in ("mag", "p", "g", "ph", "b")} for e in want], \
            (seed, got, want)
        assert r.candidates == ncand
        _list_props(got, r.best, floor_eff, zc, zb, nw, B)
        # group bests: brute force over every valid cell
        ng = S >> job.group
        for g in range(S):
            cands = []
            for po in r.passes:
                for s in range(S):
                    if int(po.grp[s]) != g:
                        continue
                    for j in range(m.N):
                        if po.ph[s][j] >= job.phase_count:
                            continue
                        for b in range(B):
                            cands.append((-int(po.mag[s][j][b]), int(po.p), g,
                                          int(po.ph[s][j]), b))
            if g >= ng:
                assert not cands and r.bests[g] is None
                continue
            k = min(cands)
            e = r.bests[g]
            assert (e.mag, e.pass_, e.section, e.phase, e.bin) == (-k[0], k[1], g, k[3],
                                                                    k[4] - B // 2), (g, e, k)
        assert r.best == min((b for b in r.bests if b is not None),
                             key=lambda p: (-p.mag, p.pass_, p.section, p.phase, p.bin))


def _synth(hw, mags, nw=1, group=0):
    """Search passes (PassOut) from explicit MAG arrays [pass][S][N][B] (window w = p mod NW,
    cell phase W + r N + j)."""
    S, N = hw["acq_sections"], hw["acq_taps"]
    G = 1 << group
    out = []
    for p, m in enumerate(mags):
        w = p % nw
        ph = np.array([[w * G * N + (s % G) * N + j for j in range(N)] for s in range(S)])
        out.append(am.PassOut(p=p, fw=0, window=w * G * N, group=group, verify=False,
                              mag=np.asarray(m, dtype=np.int64), ph=ph,
                              grp=np.array([s >> group for s in range(S)]), sat=0, nc_sat=0))
    return out


def _both(hw, passes, nw, pc, zc=2, zb=1, floor=0):
    B = hw["acq_bins"]
    lst, nc = am.distinct_list(passes, nw, B, pc, zc, zb, floor)
    got = [dict(mag=-k[0], p=k[1], g=k[2], ph=k[3], b=k[4]) for k, _ in lst]
    want, nc2 = _slow_distinct(passes, nw, B, pc, zc, zb, floor)
    assert got == [{f: e[f] for f in ("mag", "p", "g", "ph", "b")} for e in want], (got, want)
    assert nc == nc2
    return got, nc


@pytest.mark.parametrize("hwname", ["main", "small"])
def test_acq_model_list_cases(hwname):
    """Hand-built MAG arrays with known lists: several strong cells of one zone give one entry;
    equal MAG resolved by the key; exclusion across a section boundary (phases r N + N - 1 and
    (r + 1) N of one group) and not across groups; exclusion across a Doppler-pass bin edge (bin
    B - 1 of pass d, bin 0 of pass d + 1) and not within one bin of a pass with ZB 0; the lag
    (a cell below the eighth entry is a candidate while the threshold lags); one candidate
    replacing two entries of its zone shrinks L; FLOOR; rising MAG makes every cell a
    candidate."""
    hw = acg_cfg.CONFIGS[hwname]
    S, N, B = hw["acq_sections"], hw["acq_taps"], hw["acq_bins"]
    z = lambda: np.ones((S, N, B), dtype=np.int64)  # noqa: E731
    # one zone: a 3 x 3 block of strong cells around (s 0, j 10, b 2)
    m = z()
    for dj in (-1, 0, 1):
        for db in (-1, 0, 1):
            m[0, 10 + dj, 2 + db] = 100 + 10 * dj + db
    m[0, 10, 2] = 500
    got, _ = _both(hw, _synth(hw, [m]), 1, S * N)
    assert got[0] == dict(mag=500, p=0, g=0, ph=10, b=2)
    assert all(e["mag"] <= 1 for e in got[1:]), got
    # equal MAG: the key decides (lower g, then ph, then b); three far-apart cells
    m = z()
    m[S - 1, 40, 0] = 77
    m[0, 50, 3] = 77
    m[0, 20, 1] = 77
    got, _ = _both(hw, _synth(hw, [m]), 1, S * N)
    assert [(e["g"], e["ph"], e["b"]) for e in got[:3]] == [(0, 20, 1), (0, 50, 3),
                                                             (S - 1, 40, 0)], got
    # section boundary: GROUP 1 (two sections a group), phases N - 1 (section 0) and N
    # (section 1) of group 0 are one zone; section 2 (group 1) at phase N - 1 is not
    if S >= 4:
        m = z()
        m[0, N - 1, 1] = 300
        m[1, 0, 1] = 200
        m[2, N - 1, 1] = 250
        got, _ = _both(hw, _synth(hw, [m], group=1), 1, 2 * N)
        top = [(e["g"], e["ph"], e["mag"]) for e in got[:3]]
        assert top[0] == (0, N - 1, 300) and top[1] == (1, N - 1, 250), got
        assert all(e["mag"] <= 1 for e in got[2:]), got
    else:
        m = z()
        m[0, N - 1, 1] = 300
        m[1, 0, 1] = 200
        got, _ = _both(hw, _synth(hw, [m], group=1), 1, 2 * N)
        assert got[0]["mag"] == 300 and all(e["mag"] <= 1 for e in got[1:]), got
    # Doppler-pass edge: bin B - 1 of pass 0 and bin 0 of pass 1 (NW 1): x = B - 1 and B
    m0, m1 = z(), z()
    m0[0, 30, B - 1] = 400
    m1[0, 31, 0] = 350
    got, _ = _both(hw, _synth(hw, [m0, m1]), 1, S * N)
    assert got[0]["mag"] == 400 and all(e["mag"] <= 1 for e in got[1:]), got
    got, _ = _both(hw, _synth(hw, [m0, m1]), 1, S * N, zb=0)
    assert [e["mag"] for e in got[:2]] == [400, 350], got
    # one candidate replacing two entries of its zone shrinks L, and the lag: L is full (eighth
    # 1003) after pass 0; in pass 1 (Doppler pass 1) c at phase 12, bin 0 (x = B) is in the zone
    # of e1 (phase 10) and e2 (phase 14), both at bin B - 1 of pass 0 (x = B - 1), which are not
    # in one zone with each other: L shrinks to 7 at step N + 12. A weak cell at step N + 15
    # still sees the threshold of L after step N + 11 (full): no candidate; one at step N + 16
    # sees L after step N + 12 (seven entries, threshold FLOOR = 1): listed.
    m0, m1 = z() * 0, z() * 0
    m0[0, 10, B - 1] = 1001
    m0[0, 14, B - 1] = 1002
    for k, ph in enumerate((20, 26, 32, 38, 44, 50)):
        m0[0, ph, 0] = 1003 + k
    m1[0, 12, 0] = 2000
    m1[S - 1, 15, 0] = 5
    m1[S - 1, 16, B - 1] = 5
    got, nc = _both(hw, _synth(hw, [m0, m1]), 1, S * N, floor=1)
    assert [(e["mag"], e["ph"]) for e in got] == (
        [(2000, 12)] + [(1008 - k, 50 - 6 * k) for k in range(6)] + [(5, 16)]), got
    assert nc == 10, nc
    # the same with no lag lists the cell of step N + 15 instead (a check that the lag counts)
    lst, nc = am.distinct_list(_synth(hw, [m0, m1]), 1, B, S * N, 2, 1, 1, dl=0)
    assert (-lst[7][0][0], lst[7][0][3]) == (5, 15) and nc == 11, lst
    # the eighth entry in L three steps after its cell only (a zone of one cell): steps 0 .. 7
    # give 1000 .. 1007;
    # a cell of 500 at step 10 (threshold from L after step 6: seven entries, FLOOR 1) is a
    # candidate and dropped (L full), one at step 11 (L after step 7: full) is none
    m = z() * 0
    for k in range(8):
        m[0, k, 0] = 1000 + k
    m[0, 10, 2] = 500
    m[0, 11 if N > 11 else 9, B - 1] = 500
    got, nc = _both(hw, _synth(hw, [m]), 1, S * N, zc=0, zb=0, floor=1)
    assert [e["mag"] for e in got] == [1007 - k for k in range(8)], got
    assert nc == 9, nc
    # FLOOR: nothing below it is listed
    got, nc = _both(hw, _synth(hw, [m]), 1, S * N, zc=0, zb=0, floor=1004)
    assert [e["mag"] for e in got] == [1007, 1006, 1005, 1004] and nc == 4, got
    # rising MAG along the visiting order: every valid cell is a candidate
    r = np.arange(S * N * B, dtype=np.int64).reshape(N, S, B).transpose(1, 0, 2) + 1
    got, nc = _both(hw, _synth(hw, [r]), 1, S * N)
    assert nc == S * N * B, nc


@pytest.mark.parametrize("hwname", ["main", "small"])
def test_acq_model_sec_checks(hwname):
    """Job checks of the per-group secondary codes: with SEC_EN a SEC_START >= SL of any code
    group g < NG (group 0 from the descriptor, g >= 1 from ACQ_SEC_CFG g; SEC_LEN 0 means 128)
    refuses the job; a group at or above NG is not checked; without SEC_EN nothing is."""
    hw = acg_cfg.CONFIGS[hwname]
    S = hw["acq_sections"]
    job = _ca_job(1, sec_en=1, sec_len=10, sec_start=9, group=0)
    assert not am.check_job(job, hw, {})  # groups g >= 1: reset 0, SL 128, SEC_START 0
    assert not am.check_job(job, hw, {S - 1: am.sec_cfg_value(0, 127)})
    assert am.check_job(job, hw, {S - 1: am.sec_cfg_value(5, 5)})
    assert am.check_job(job, hw, {1: am.sec_cfg_value(1, 1)})
    assert not am.check_job(replace(job, sec_en=0), hw, {1: am.sec_cfg_value(1, 1)})
    assert am.check_job(replace(job, sec_start=10), hw, {})
    # GROUP log2 S: one group, group 1's register not used
    job1 = replace(job, group=S.bit_length() - 1)
    assert not am.check_job(job1, hw, {1: am.sec_cfg_value(1, 1)})
    m = am.AcqModel(hw, sec_cfg={1: am.sec_cfg_value(3, 3)})
    assert m.run_job(job, None, 0).status == am.ST_DESC_ERR


@pytest.mark.parametrize("hwname", ["main", "small"])
def test_acq_model_record(hwname):
    """Result record layout: 8 + ceil(S / 2) beats (LEN_M1 = 7 + ceil(S / 2)), PEAKS in beat 0
    [15:12], the list in beats 2 .. 5 with 0 for q >= PEAKS, SRCH_STALL in beat 6 [127:113]
    saturated at 2^15 - 1, BEST[g] in beats 8 and up (0 for g >= NG); the job queue model's
    record of the same search-only result is the same."""
    from acg_model import jobq as jm
    hw = acg_cfg.CONFIGS[hwname]
    S, B = hw["acq_sections"], hw["acq_bins"]
    hw_, band, job = _noise_job(hwname, 21, group=1, dop_passes=1)
    m = am.AcqModel(hw, grp_l2={g: 0x2A5 + g for g in range(1, S)}, peak_floor=0)
    r = m.run_job(job, band, 0)
    floor = r.best.mag  # only the cells of the best MAG are candidates
    m = am.AcqModel(hw, grp_l2=m.grp_l2, peak_floor=floor)
    r = m.run_job(job, band, 0)
    assert 1 <= r.peaks < 8, r.top  # FLOOR leaves a short list
    for stall, field_v in ((0, 0), (123, 123), (40000, (1 << 15) - 1)):
        rec = am.result_record(r, 0x5A, cyc_busy=7, cyc_job=9, srch_stall=stall)
        assert len(rec) == 8 + (S + 1) // 2 == {"main": 16, "small": 9}[hwname]
        assert (rec[0] >> 8) & 0xF == len(rec) - 1 and (rec[0] >> 12) & 0xF == r.peaks
        assert rec[6] >> 113 == field_v
    for q in range(8):
        v = (rec[2 + q // 2] >> (64 * (q % 2))) & ((1 << 64) - 1)
        if q >= r.peaks:
            assert v == 0
        else:
            p = r.top[q]
            assert v == ((p.phase & 0xFFFF) | ((p.bin & 0xFF) << 16) | (p.section << 24)
                         | ((p.pass_ & 0xF) << 28) | (p.mag << 32))
    ng = S >> job.group
    for g in range(S):
        v = (rec[8 + g // 2] >> (64 * (g % 2))) & ((1 << 64) - 1)
        if g >= ng:
            assert v == 0 and r.bests[g] is None
        else:
            p = r.bests[g]
            assert (v >> 24) & 0xF == g and v >> 32 == p.mag and v & 0xFFFF == p.phase
    # the job queue model's record

    def pd(p):
        if p is None:
            return dict(phase=0, bin=0, section=0, mag=0, **{"pass": 0})
        f = p.fields()
        return dict(phase=f["phase"], bin=f["bin"], section=f["section"], mag=f["mag"],
                    **{"pass": f["pass_"]})
    words = [0] * 15
    words[0] = jm.ctrl_word(1, 0, 0, 0, 0, 0, 1, 1, 0, 0x5A)
    rd = dict(status=r.status, sat=r.sat, nc_sat=r.nc_sat, start_sidx=r.start_sidx,
              noise=r.noise, best=pd(r.best), best_fw=r.best_fw, best_ratio=r.best_ratio,
              top=[pd(p) for p in r.top] + [pd(None)] * (8 - r.peaks), peaks=r.peaks,
              bests=[pd(p) for p in r.bests], srch_stall=40000, ho_valid=0, ho_sidx=0,
              ho_cp_frac=0, ho_step=r.ho_step, ho_fw=r.ho_fw, cyc_busy=7, cyc_job=9,
              blocks=r.blocks)
    assert jm.record(words, rd, None) == rec
    assert jm.record_peaks(rec) == r.peaks and jm.record_srch_stall(rec) == (1 << 15) - 1
