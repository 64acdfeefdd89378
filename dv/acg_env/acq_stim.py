"""Stimulus helpers of the acquisition-engine tests: carrier words and code steps, jobs for the
test signals (GPS L1 C/A and L5 dual-LFSR codes, memory codes with BOC), composite signals from
the model's generator quantized to the configuration's sample bits, the requantization shift
that keeps the decimated samples inside -7 .. +7, and the cell phase and Doppler bin at which a
satellite is expected."""

import math
from dataclasses import dataclass, field

import numpy as np

from acg_env.codegen_env import ca_cfg, l5_cfg
from acg_model import acq as am
from acg_model import codegen as cg
from acg_model import codes
from acg_model import signal as sg

MASK32 = (1 << 32) - 1


def fw_of(hz, fs):
    """Carrier word (turns per input sample, 2^-32) of a frequency."""
    return int(round(hz / fs * 2 ** 32)) & MASK32


def step_of(chip_rate, fs):
    return int(round(chip_rate / fs * 2 ** 32)) & MASK32


def rq_for(hw, job):
    """Requantization shift that puts the noise of a decimated sample near 2.5 (-7 .. +7):
    the level's RMS (4-bit steps of sigma / 2: about 4.3; 2-bit threshold at sigma: about 1.9)
    times 127 times the root of the input samples per decimated sample."""
    lvl = 4.3 if hw["smp_bits"] == 4 else 1.9
    d = 2 ** 32 / job.ds()
    sig = lvl * 127 * math.sqrt(d)
    return max(0, int(round(math.log2(sig / 2.5))))


def ca_job(prn, fs, **kw):
    """Job over the GPS L1 C/A code of a PRN (dual LFSR)."""
    job = am.AcqJob.from_code(ca_cfg(prn), code_step=step_of(sg.CHIP_L1, fs))
    for k, v in kw.items():
        setattr(job, k, v)
    return job


def ca_l2(prn):
    """(INIT, OUT) of LFSR 2 for a C/A PRN: a code group's ACQ_GRP_L2 value."""
    c = ca_cfg(prn)
    return c.l2_init, c.l2_out


def l5_job(xb_init, fs, **kw):
    """Job over a GPS L5 primary code (XA short-cycled at 8190 chips, XB from xb_init)."""
    job = am.AcqJob.from_code(l5_cfg(xb_init), code_step=step_of(sg.CHIP_L5, fs))
    for k, v in kw.items():
        setattr(job, k, v)
    return job


def mem_job(slot, code_len, fs, boc=0, chip_rate=sg.CHIP_L1, **kw):
    """Job over memory code slot 'slot' (and slot + g for code group g)."""
    code = cg.CodeCfg(code_len=code_len, epoch_chips=code_len, code_src=1, mem_slot=slot,
                      boc_en=boc)
    job = am.AcqJob.from_code(code, code_step=step_of(chip_rate, fs))
    for k, v in kw.items():
        setattr(job, k, v)
    return job


def mem_sat(chips, boc=False, chip_rate=sg.CHIP_L1, data_symbols=4, data_seed=77,
            epochs_per_symbol=1, **kw):
    """Satellite transmitting a memory code (logic chips) with optional BOC(1,1) and data."""
    lev = codes.chip_to_level(chips)
    data = None
    if data_symbols:
        data = codes.chip_to_level(codes.memory_code(data_symbols, data_seed))
    comp = sg.Component(lev, 1.0, None, data, epochs_per_symbol)
    return sg.Satellite(f"M{len(chips)}", [comp], chip_rate=chip_rate, boc=boc, **kw)


def make_signal(hw, sats, n, fs, seed, n0=0, noise=True, sigma=1.0):
    """Port codes (i, q) of n samples (indices n0 ..) of a composite signal quantized to the
    configuration's sample bits."""
    assert n % 8 == 0
    ps = sg.composite(sats, n, bits=hw["smp_bits"], sigma=sigma, seed=seed, fs=fs, n0=n0,
                      noise=noise)
    return ps.i_code, ps.q_code


def cell_phase(sat, fs, sidx, job):
    """Cell phase (1/SPC chip from PHASE_START, fractional) at which a satellite's code lines
    up with the replica for a job starting at band sample sidx: decimated sample m spans the
    replica samples (PHASE_START + ph + m); the signal's code phase at the middle of the first
    decimated sample is code_phase(t) + half a replica sample."""
    spc = job.spc()
    d = 2 ** 32 / job.ds()  # input samples per decimated sample
    t = (sidx + (d - 1) / 2) / fs
    chips = sat.code_phase_at(t)
    ph = chips * spc - job.phase_start - 0.5
    return ph % job.lc()


def place(sat, fs, sidx, job, ph):
    """Set a satellite's code phase so that its cell phase for the job (from PHASE_START, at
    band sample sidx) is ph (fractional)."""
    sat.code_phase = 0.0
    base = cell_phase(sat, fs, sidx, job)
    sat.code_phase = ((ph - base) / job.spc()) % sat.code_len
    return sat


def sec_start_of(sat, fs, sidx, job, sl):
    """SEC_START that matches a satellite's secondary phase for a job starting at band sample
    sidx (PHASE_START set): the signal's primary period, counted from its epoch 0, at the
    unreduced replica index U0 = PHASE_START + ph of data sample 0 is K + floor(U0 / LC), so
    SEC_START = K mod SL."""
    spc = job.spc()
    d = 2 ** 32 / job.ds()
    t = (sidx + (d - 1) / 2) / fs
    x = sat.code_phase_at(t) * spc - 0.5
    u0 = job.phase_start + cell_phase(sat, fs, sidx, job)
    return int(round((x - u0) / job.lc())) % sl


def bin_of(hz, fs, job, nbins, d=0):
    """Signed bin number (fractional) of a carrier frequency in Doppler pass d."""
    fw = hz / fs * 2 ** 32
    centre = am.s32(job.dop_centre) + d * nbins * am.s32(job.dop_step)
    return (fw - centre) / am.s32(job.dop_step)


def near_phase(ph, want, lc, tol=1.5):
    """ph within tol of the (fractional) cell phase want, modulo lc."""
    dlt = (ph - want) % lc
    return min(dlt, lc - dlt) <= tol


def rng_codes(seed, n):
    """n pseudo-random memory-code chips from a seed."""
    return codes.memory_code(n, seed)


@dataclass
class JobCase:
    """One job of a test plan with what the injected signal should give: the model's best
    search peak near cell phase want_ph (fractional, tolerance ph_tol) and bin want_bin, in
    code group want_group, and the model's status want_status (None: not checked)."""

    name: str
    job: am.AcqJob
    want_ph: float = None
    want_bin: int = None
    want_group: int = None
    want_status: int = None
    ph_tol: float = 1.5


@dataclass
class Plan:
    """Stimulus of a test: port codes per band, memory-code slots, ACQ_GRP_L2 values
    (g -> (INIT, OUT)), ACQ_CAR_AID (None: reset value), the secondary code of ACQ_SEC_CODE
    and the jobs."""

    samples: dict
    cases: list
    mem: dict = field(default_factory=dict)
    grp_l2: dict = field(default_factory=dict)
    car_aid: int = None
    sec_code: int = 0  # ACQ_SEC_CODE 0 .. 3 (chip k is bit k): group 0
    sec_codes: dict = field(default_factory=dict)  # g -> ACQ_SEC_CODE g 0 .. 3 (g >= 1)
    sec_cfg: dict = field(default_factory=dict)  # g -> (SEC_LEN, SEC_START) of ACQ_SEC_CFG g
    peak_cfg: int = None  # ACQ_PEAK_CFG (None: reset value)
    peak_floor: int = None  # ACQ_PEAK_FLOOR (None: reset value)

    def grp_regs(self):
        return {g: (i & 0x3FFF) | ((o & 0x3FFF) << 16) for g, (i, o) in self.grp_l2.items()}

    def sec_cfg_regs(self):
        return {g: am.sec_cfg_value(n, st) for g, (n, st) in self.sec_cfg.items()}

    def model(self, hw, mem):
        return am.AcqModel(hw, mem=mem, grp_l2=self.grp_regs(),
                           car_aid=am.CAR_AID_RESET if self.car_aid is None else self.car_aid,
                           sec_code=self.sec_code, sec_codes=self.sec_codes,
                           sec_cfg=self.sec_cfg_regs(),
                           peak_cfg=am.PEAK_CFG_RESET if self.peak_cfg is None else self.peak_cfg,
                           peak_floor=self.peak_floor or 0)


def physics(res, case):
    """Checks that the injected signal does what the case says in the model (a stimulus that
    no longer tests what it should is an error). Returns error strings."""
    errs = []
    job = case.job
    if case.want_status is not None and res.status != case.want_status:
        errs.append(f"{case.name}: the model gives status {res.status}, the stimulus is made "
                    f"for {case.want_status} (best {res.search_best}, noise {res.noise})")
    if res.search_best is None:
        return errs
    top = res.search_best
    if case.want_ph is not None and not near_phase(top.phase, case.want_ph, job.lc(),
                                                   case.ph_tol):
        errs.append(f"{case.name}: the model's best peak phase {top.phase} is not at the "
                    f"injected satellite ({case.want_ph:.2f})")
    if case.want_bin is not None and top.bin != case.want_bin:
        errs.append(f"{case.name}: the model's best peak bin {top.bin}, the satellite is in bin "
                    f"{case.want_bin}")
    if case.want_group is not None and top.section != case.want_group:
        errs.append(f"{case.name}: the model's best peak is in code group {top.section}, the "
                    f"satellite's code is group {case.want_group}")
    return errs


def run_offline(hw, plan):
    """Run a plan's jobs on the model alone (no simulator): [(case, result, errors)]."""
    out = []
    bands = {b: am.BandSamples(i, q, hw["smp_bits"]) for b, (i, q) in plan.samples.items()}
    mem = {}
    for s, chips in plan.mem.items():
        full = np.zeros(hw["code_chips"], dtype=np.int64)
        full[:len(chips)] = chips
        mem[s] = full
    m = plan.model(hw, mem)
    for c in plan.cases:
        r = m.run_job(c.job, bands.get(c.job.band))
        out.append((c, r, physics(r, c)))
    return out


def zero_codes(n):
    return np.zeros(n, dtype=np.int64), np.zeros(n, dtype=np.int64)
