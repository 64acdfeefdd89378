"""Acquisition-engine model: one whole job of the group correlator, bit-exact.

Written from the chapter "Numeric formats and record layouts" (sections Sample levels, Primary
code chips, Lane accumulation for the sine/cosine table, Acquisition engine, Acquisition
result record), the chapter "Group-correlator acquisition engine" (registers, map dump) and
the descriptor of the chapter "Acquisition job queue and handover". All arithmetic is exact
integer arithmetic; NumPy arrays carry the per-sample and per-cell values.

A job runs as in the formats chapter:
- job checks (STATUS 7);
- a pass whose read holds a segment start of the band after its first sample (a stream
  discontinuity) ends the job with STATUS 6 (seg_in_read()); overwritten samples are a matter
  of timing and are not modelled;
- NW phase windows x DOP_PASSES Doppler passes over the same input samples from the start
  sample: levels, coarse carrier removal with the pass's carrier word, integrate and dump
  with the code-rate NCO (residue), requantization to -7 .. +7;
- per code group (ACQ_GRP_L2 g or MEM_SLOT + g overrides; its own secondary code: group 0
  from the descriptor and ACQ_SEC_CODE 0, group g >= 1 from ACQ_SEC_CFG g and ACQ_SEC_CODE g)
  the replica with BOC and secondary code, the partial
  correlations of every cell phase and block, the rotation of every bin, the coherent and
  non-coherent post-integrator with the SAT and NC_SAT flags;
- valid cells, SUM, CNT, NOISE, the group bests BEST[g] and the best entry in the cell key
  order, the distinct peak list L (candidates by the threshold of the step DL = 3 steps back,
  the exclusion zone of ACQ_PEAK_CFG, ACQ_PEAK_FLOOR; distinct_list()), RATIO, detection;
- the verification dwell with the best entry's group code and secondary code on the data after
  the search data (replica advanced by MP) and the confirmation;
- the handover start values at the verification data's first sample and the list of the
  code-period starts that the trackers find after it (period_starts());
- HO_STEP and the correlation-map dump records.

run_job() returns an AcqResult with the fields of acg_pkg::acg_acq_res_t that do not depend on
cycles, and the extra values a test needs (the reader's end state, per-pass MAG arrays, the
map-dump records, the number of list candidates). SRCH_STALL depends on the hardware's timing
and is not modelled: result_record() takes it as an argument.
"""

from dataclasses import dataclass, field

import numpy as np

from . import codegen as cg
from .lane import COS_TAB, SIN_TAB
from .smp import level_from_code

MASK32 = (1 << 32) - 1
MASK16 = (1 << 16) - 1
SIDX_MASK = (1 << 48) - 1
ACQ_TOP = 8
PEAK_DL = 3  # fixed lag of the distinct list's step threshold (formats chapter)
PEAK_CFG_RESET = 0x102  # ACQ_PEAK_CFG: ZC [2:0] = 2, ZB [9:8] = 1
SRCH_STALL_MAX = (1 << 15) - 1  # record field [127:113] of beat 6 saturates
ZQ_MAX = 7  # requantized sample, -7 .. +7
COH_MAX = (1 << 15) - 1  # ssat_16
NC_MAX = MASK32  # usat_32
CAR_AID_RESET = 174309
MAP_TYPE = 0x03
RES_TYPE = 0x02

COS = np.array(COS_TAB, dtype=np.int64)
SIN = np.array(SIN_TAB, dtype=np.int64)

# Result statuses (acg_pkg::acg_acq_status_e)
ST_NONE = 0
ST_DETECTED = 1
ST_CONFIRMED = 2
ST_HANDED = 3
ST_HO_FAIL = 4
ST_ABORTED = 5
ST_OVERRUN = 6
ST_DESC_ERR = 7

# Engine registers (offsets from the engine's base 0x70000)
ACQ_BASE = 0x70000
ACQ_INFO = 0x000
ACQ_STATUS = 0x004
ACQ_CAR_AID = 0x008
ACQ_JOBS = 0x010
ACQ_CYC_BUSY = 0x014
ACQ_CYC_JOB = 0x018
ACQ_CYC_WAIT = 0x01C
ACQ_SRCH_STALL = 0x020  # cycles the last job's search waited on its candidate queue
ACQ_MAP_DONE = 0x024  # [15:0] pass dumps completed, [23:16] JOB_ID, [31:24] PASS of the last
ACQ_PEAK_CFG = 0x028  # [2:0] ZC, [9:8] ZB
ACQ_PEAK_FLOOR = 0x02C
ACQ_STATUS_MAP = 1 << 4  # ACQ_STATUS: a map dump runs
ACQ_GRP_L2 = 0x100  # + 4 g, 1 <= g < S
ACQ_SEC_CODE = 0x040  # + 4 w, w = 0 .. 3: group 0's secondary-code bits 32 w .. 32 w + 31
ACQ_SEC_CODE_G = 0x200  # + 16 g + 4 w, 0 <= g < S (group 0 is the storage of 0x040 .. 0x04C)
ACQ_SEC_CFG = 0x300  # + 4 g, 1 <= g < S: [6:0] SEC_LEN (0 means 128), [14:8] SEC_START


def res_beats(S):
    """Beats of the acquisition result record: LEN_M1 + 1 = 8 + ceil(S / 2)."""
    return 8 + (S + 1) // 2


def sec_cfg_value(sec_len, sec_start):
    """ACQ_SEC_CFG g value of a group's SEC_LEN (0 means 128) and SEC_START."""
    return (sec_len & 0x7F) | ((sec_start & 0x7F) << 8)


def group_sec(job, g, sec_cfg=None):
    """(SL, SEC_START) of code group g: group 0 from the descriptor, g >= 1 from ACQ_SEC_CFG g
    (sec_cfg: dict g -> register value, reset 0: SEC_LEN 128, SEC_START 0). SL = 1 and
    SEC_START = 0 without SEC_EN (SEC_EN of the descriptor applies to every group)."""
    if not job.sec_en:
        return 1, 0
    if g == 0:
        return job.sl(), job.sec_start
    v = (sec_cfg or {}).get(g, 0)
    sl = v & 0x7F
    return (sl if sl else 128), (v >> 8) & 0x7F


def s32(x):
    x &= MASK32
    return x - (1 << 32) if x >> 31 else x


def s8(x):
    x &= 0xFF
    return x - 256 if x >> 7 else x


def rhu(x, s):
    """Round half up, (x + 2^(s-1)) >>> s, for integers or int64 arrays (s >= 1)."""
    return (x + (1 << (s - 1))) >> s


def acq_info(hw):
    """ACQ_INFO value: [4:0] S - 1, [15:8] log2 N, [19:16] B - 1."""
    n = hw["acq_taps"]
    return (hw["acq_sections"] - 1) | ((n.bit_length() - 1) << 8) | ((hw["acq_bins"] - 1) << 16)


@dataclass
class AcqJob:
    """Descriptor fields of one job (acg_pkg::acg_acq_job_t)."""

    job_id: int = 0
    band: int = 0
    log2_spc: int = 1
    group: int = 0
    verify_en: int = 0
    map_dump: int = 0
    code_src: int = 0
    boc_en: int = 0
    mem_slot: int = 0
    code_len: int = 1023
    l1_fb: int = 0
    l1_out: int = 0
    l1_init: int = 0
    l1_short: int = 0
    l2_fb: int = 0
    l2_out: int = 0
    l2_init: int = 0
    l2_short: int = 0
    phase_start: int = 0
    phase_count: int = 1
    dop_centre: int = 0
    dop_step: int = 0
    coh: int = 1
    noncoh: int = 1
    dop_passes: int = 1
    start_now: int = 0
    start_sidx: int = 0
    det_thr: int = 0
    conf_thr: int = 0
    code_step: int = 0x4000_0000
    rq_shift: int = 0
    sec_en: int = 0
    sec_len: int = 0  # 0 means 128
    sec_start: int = 0

    WIDTHS = dict(job_id=8, band=2, log2_spc=2, group=3, verify_en=1, map_dump=1, code_src=1,
                  boc_en=1, mem_slot=6, code_len=14, l1_fb=14, l1_out=14, l1_init=14,
                  l1_short=14, l2_fb=14, l2_out=14, l2_init=14, l2_short=14, phase_start=16,
                  phase_count=16, dop_centre=32, dop_step=32, coh=8, noncoh=16,
                  dop_passes=8, start_now=1, start_sidx=48, det_thr=16, conf_thr=16,
                  code_step=32, rq_shift=4, sec_en=1, sec_len=7, sec_start=7)

    def check_fields(self):
        """Every field within its width of acg_acq_job_t (a test that builds a job outside
        them has a bug: the hardware would see other values)."""
        for name, w in self.WIDTHS.items():
            v = getattr(self, name)
            if not 0 <= v < (1 << w):
                raise ValueError(f"job field {name} = {v} outside its {w} bits")

    def spc(self):
        return 1 << self.log2_spc

    def lc(self):
        return self.code_len * self.spc()

    def ds(self):
        return self.code_step * self.spc()

    def sl(self):
        """SL: secondary code length (SEC_LEN, code 0 means 128; 1 without SEC_EN)."""
        if not self.sec_en:
            return 1
        return self.sec_len if self.sec_len else 128

    @classmethod
    def from_code(cls, code, **kw):
        """Job with the code fields of a codegen.CodeCfg (code source, BOC, slot, LFSRs)."""
        job = cls(code_src=code.code_src, boc_en=code.boc_en, mem_slot=code.mem_slot,
                  code_len=code.code_len, l1_fb=code.l1_fb, l1_out=code.l1_out,
                  l1_init=code.l1_init, l1_short=code.l1_short, l2_fb=code.l2_fb,
                  l2_out=code.l2_out, l2_init=code.l2_init, l2_short=code.l2_short)
        for k, v in kw.items():
            assert hasattr(job, k), f"AcqJob has no field {k}"
            setattr(job, k, v)
        return job


@dataclass
class Peak:
    """One peak-list entry (acg_pkg::acg_acq_peak_t): PHASE, BIN (signed), SECTION (code
    group), PASS and MAG."""

    phase: int = 0
    bin: int = 0
    section: int = 0
    pass_: int = 0
    mag: int = 0

    def fields(self):
        return dict(phase=self.phase & MASK16, bin=self.bin & 0xFF, section=self.section & 0xF,
                    pass_=self.pass_ & 0xFF, mag=self.mag & MASK32)


@dataclass
class Handover:
    """Handover start values at the verification data's first sample SV and the tracker rule
    of the formats chapter (section Acquisition engine, Handover start values)."""

    sv: int  # band sample index of the verification data's first input sample
    ci: int  # chip index at SV, 0 .. CODE_LEN - 1
    cf: int  # chip fraction at SV, 2^-32 chip
    code_step: int
    code_len: int
    q: int  # candidate cell phase of the winner (ph - 1 + i)

    def period_starts(self, upto):
        """Code-period starts the tracker finds over the samples SV + 1 .. upto - 1: list of
        (EPOCH_SIDX, EPOCH_CF). The tracker holds the phase of sample SV; one step
        A = CF + CODE_STEP gives the phase of the next sample, and a wrap of CI past CODE_LEN
        makes that next sample the first sample of a code period, with EPOCH_CF its chip
        fraction (the convention of the epoch time tag in section Code NCO: the boundary
        sample's CP_FRAC)."""
        n = int(upto) - self.sv
        if n <= 1:
            return []
        per = self.code_len << 32
        p0 = (self.ci << 32) + self.cf
        k = np.arange(n, dtype=np.int64)
        tot = p0 + k * self.code_step
        wraps = tot // per
        idx = np.nonzero(wraps[1:] > wraps[:-1])[0] + 1
        return [(self.sv + int(i), int(tot[i]) & MASK32) for i in idx]

    def expected(self, wr_sidx, sbuf_samples):
        """(valid, sidx, cf) the engine reports when its trackers have processed every sample
        below wr_sidx: the most recent period start, valid when one was seen and it is still
        within sbuf_samples of the writer."""
        ps = self.period_starts(wr_sidx)
        if not ps:
            return 0, None, None
        sidx, cf = ps[-1]
        return int(wr_sidx - sidx <= sbuf_samples), sidx, cf


@dataclass
class PassOut:
    """One computed pass."""

    p: int
    fw: int
    window: int  # W (search) or ph - 1 (verification)
    group: int  # log2 G of the pass
    verify: bool
    mag: np.ndarray  # [s][j][b] MAG of every cell (section s, cycle j, bin b)
    ph: np.ndarray  # [s][j] cell phase (offset from PHASE_START), before mod 2^16
    grp: np.ndarray  # [s] code group of section s
    sat: int
    nc_sat: int


@dataclass
class AcqResult:
    """Cycle-independent fields of acg_pkg::acg_acq_res_t, and the model's intermediate
    values."""

    status: int = ST_NONE
    sat: int = 0
    nc_sat: int = 0
    start_sidx: int = 0
    noise: int = 0
    best: Peak = field(default_factory=Peak)
    best_fw: int = 0
    best_ratio: int = 0
    top: list = field(default_factory=list)  # the distinct peak list L (Peak entries)
    bests: list = field(default_factory=list)  # BEST[g], g = 0 .. S - 1 (None for g >= NG)
    sections: int = 0  # S: the record has 8 + ceil(S / 2) beats
    ho_mem_slot: int = 0
    ho_l2_init: int = 0
    ho_l2_out: int = 0
    ho_step: int = 0
    ho_fw: int = 0
    blocks: int = 0
    # extra model values
    sum_: int = 0
    cnt: int = 0
    detected: bool = False
    handover: Handover = None
    passes: list = field(default_factory=list)
    next_sidx: int = 0  # reader end state after the search passes' last dump
    res_end: int = 0
    search_samples: int = 0  # input samples a search pass reads (to its last dump)
    verify_samples: int = 0
    verify_mag: np.ndarray = None  # [3][3] candidates (i, beta + 1)
    map_records: list = field(default_factory=list)  # list of lists of 128-bit beats
    candidates: int = 0  # candidates of the distinct list (cells at or above their threshold)
    search_best: Peak = None  # the search's best entry (best stays it unless confirmed)

    @property
    def peaks(self):
        """PEAKS: entries in the distinct peak list."""
        return len(self.top)


class BandSamples:
    """Band-buffer samples as levels: sample index base + n is element n of the arrays made
    from the port codes (4-bit component codes, decoded for the configuration's smp_bits).
    seg_starts: the band's segment base indices (sample-buffer chapter, Segments)."""

    def __init__(self, i_codes, q_codes, smp_bits, base=0, seg_starts=()):
        self.xi = level_from_code(np.asarray(i_codes), smp_bits).astype(np.int64)
        self.xq = level_from_code(np.asarray(q_codes), smp_bits).astype(np.int64)
        self.base = base
        self.seg_starts = sorted(seg_starts)

    def end(self):
        return self.base + len(self.xi)

    def get(self, start, count):
        lo = start - self.base
        if lo < 0 or lo + count > len(self.xi):
            raise ValueError(f"samples {start} .. {start + count - 1} not in the model's band "
                             f"({self.base} .. {self.end() - 1})")
        return self.xi[lo:lo + count], self.xq[lo:lo + count]


def seg_in_read(band, start, n_read):
    """A segment start inside a pass's read: the reader reads words of 8 samples from the
    pass's first input sample 'start' up to the word of its last dump (n_read input samples),
    and a word k spans a discontinuity when a segment starts at D with start < D <= start + 8 k
    + 7 (sample-buffer chapter, Read ports, Discontinuity; the reader's later commands are
    continuations, so this holds over the whole read). Such a word reports overrun, which
    ends the job with STATUS 6 (formats chapter, Overrun and waiting). A read that starts at a
    segment base is not affected. Returns the first such D or None."""
    if band is None or n_read <= 0:
        return None
    last = start + 8 * ((n_read - 1) // 8) + 7
    for d in getattr(band, "seg_starts", ()):
        if start < d <= last:
            return d
    return None


def check_job(job, hw, sec_cfg=None):
    """Job checks of the formats chapter: True when the job is refused with STATUS 7
    (including NW * DOP_PASSES > 255: every pass number, the verification pass's included,
    fits the 8-bit PASS field, and with SEC_EN a SEC_START >= SL of any code group g < NG,
    group g >= 1 from ACQ_SEC_CFG g in sec_cfg)."""
    job.check_fields()
    S = hw["acq_sections"]
    N = hw["acq_taps"]
    lc = job.code_len * (1 << job.log2_spc) if job.log2_spc != 3 else 0
    if job.log2_spc == 3:
        return True
    if (1 << job.group) > S:  # GROUP > log2 S (S is a power of two)
        return True
    if job.coh == 0 or job.noncoh == 0 or job.dop_passes == 0 or job.phase_count == 0:
        return True
    if job.phase_start >= lc or job.phase_count > lc:
        return True
    if job.sec_en:
        for g in range(S >> job.group):
            sl, st = group_sec(job, g, sec_cfg)
            if st >= sl:
                return True
    if job.code_len < 32:
        return True
    if job.code_step * (1 << job.log2_spc) >= (1 << 32):
        return True
    if job.band >= hw["num_ports"]:
        return True
    gn = (1 << job.group) * N
    if -(-job.phase_count // gn) * job.dop_passes > 255:  # NW * DOP_PASSES: 8-bit PASS field
        return True
    if job.code_src == 1:
        ng = S >> job.group
        if job.code_len > hw["code_chips"] or job.mem_slot + ng - 1 >= hw["code_slots"]:
            return True
    return False


def distinct_list(passes, nw, B, phase_count, zc, zb, floor, dl=PEAK_DL):
    """The distinct peak list L of the formats chapter (section Acquisition engine, Distinct
    peak list L) over the search passes (PassOut, in pass order; p = d * NW + w). Visiting
    order: pass by pass, step j = 0 .. N - 1 of a pass holds phase index j of every section, in
    section order, then bin order; step t = q * N + j. The threshold of step t is
    max(FLOOR, MAG of L's eighth entry (0 with fewer)) as L stood after the steps up to
    t - 1 - DL; a valid cell at or above it is a candidate and is processed against L as it
    stands. Returns (L, candidates): L as a list of (key, x) with key = (-MAG, p, g, ph, b) (a
    smaller key comes first) and x = d * B + b the absolute bin."""
    lst = []
    l8 = []  # MAG of the eighth entry after each step (0 with fewer than eight)
    ncand = 0
    t = 0
    for po in passes:
        S, N, _ = po.mag.shape
        d = po.p // nw
        valid = po.ph < phase_count  # [S][N]
        for j in range(N):
            thr = floor
            if t - 1 - dl >= 0:
                thr = max(floor, l8[t - 1 - dl])
            m = po.mag[:, j, :]  # [S][B]
            ok = (m >= thr) & valid[:, j][:, None]
            for s, b in zip(*np.nonzero(ok)):  # row-major: section, then bin
                ncand += 1
                key = (-int(m[s, b]), int(po.p), int(po.grp[s]), int(po.ph[s, j]), int(b))
                _list_insert(lst, key, d * B + int(b), zc, zb)
            l8.append(-lst[ACQ_TOP - 1][0][0] if len(lst) == ACQ_TOP else 0)
            t += 1
    return lst, ncand


def _list_insert(lst, key, x, zc, zb):
    """Process one candidate (key, x) against L (sorted by key), in place."""
    g, ph = key[2], key[3]
    zone = [i for i, (k, xe) in enumerate(lst)
            if k[2] == g and abs(k[3] - ph) <= zc and abs(xe - x) <= zb]
    if zone:
        if all(key < lst[i][0] for i in zone):
            for i in reversed(zone):
                del lst[i]
        else:
            return
    elif len(lst) >= ACQ_TOP:
        if key < lst[ACQ_TOP - 1][0]:
            del lst[ACQ_TOP - 1]
        else:
            return
    pos = 0
    while pos < len(lst) and lst[pos][0] < key:
        pos += 1
    lst.insert(pos, (key, x))


def key_peak(key, B):
    """Peak entry of a cell key (-MAG, p, g, ph, b)."""
    return Peak(phase=key[3] & MASK16, bin=key[4] - B // 2, section=key[2], pass_=key[1],
                mag=-key[0])


class AcqModel:
    """The engine's job model for one configuration (hw: acg_model.cfg dict).

    mem: memory-code slots (dict or list: slot -> array of code_chips logic chips);
    grp_l2: dict g -> ACQ_GRP_L2 g register value (1 <= g < S); car_aid: ACQ_CAR_AID;
    sec_code: group 0's secondary code of ACQ_SEC_CODE 0 .. 3 (chip k is bit k); sec_codes:
    dict g -> ACQ_SEC_CODE g 0 .. 3 as one 128-bit number (g >= 1; g = 0 overrides sec_code);
    sec_cfg: dict g -> ACQ_SEC_CFG g (1 <= g < S, reset 0); peak_cfg: ACQ_PEAK_CFG (ZC [2:0],
    ZB [9:8]); peak_floor: ACQ_PEAK_FLOOR."""

    def __init__(self, hw, mem=None, grp_l2=None, car_aid=CAR_AID_RESET, sec_code=0,
                 sec_codes=None, sec_cfg=None, peak_cfg=PEAK_CFG_RESET, peak_floor=0):
        self.hw = hw
        self.S = hw["acq_sections"]
        self.N = hw["acq_taps"]
        self.B = hw["acq_bins"]
        self.mem = mem if mem is not None else {}
        self.grp_l2 = dict(grp_l2 or {})
        self.car_aid = car_aid
        self.sec_codes = dict(sec_codes or {})
        self.sec_codes.setdefault(0, sec_code)
        self.sec_code = self.sec_codes[0]  # ACQ_SEC_CODE 0 .. 3 as one 128-bit number
        self.sec_cfg = dict(sec_cfg or {})
        self.zc = peak_cfg & 0x7
        self.zb = (peak_cfg >> 8) & 0x3
        self.peak_floor = peak_floor & MASK32
        self._code_cache = {}

    def group_sec(self, job, g):
        """(SL, SEC_START, SEC_CODE) of code group g (SEC_CODE 0 without SEC_EN)."""
        sl, st = group_sec(job, g, self.sec_cfg)
        code = self.sec_codes.get(g, 0) if job.sec_en else 0
        return sl, st, code

    # ------------------------------------------------------------------ codes
    def group_code(self, job, g):
        """CodeCfg of code group g (group 0: the descriptor's code; g >= 1: MEM_SLOT + g, or
        LFSR 2's INIT and OUT from ACQ_GRP_L2 g)."""
        c = cg.CodeCfg(code_len=job.code_len, epoch_chips=job.code_len, code_src=job.code_src,
                       boc_en=job.boc_en, mem_slot=job.mem_slot, l1_fb=job.l1_fb,
                       l1_out=job.l1_out, l1_init=job.l1_init, l1_short=job.l1_short,
                       l2_fb=job.l2_fb, l2_out=job.l2_out, l2_init=job.l2_init,
                       l2_short=job.l2_short)
        if g >= 1:
            if job.code_src == 1:
                c.mem_slot = job.mem_slot + g
            else:
                reg = self.grp_l2.get(g, 0)
                c.l2_init = reg & 0x3FFF
                c.l2_out = (reg >> 16) & 0x3FFF
        return c

    def replica(self, job, g):
        """Replica levels c[u], u = 0 .. LC - 1 (+1 / -1) of code group g."""
        c = self.group_code(job, g)
        key = (c.code_src, c.mem_slot, c.code_len, c.l1_fb, c.l1_out, c.l1_init, c.l1_short,
               c.l2_fb, c.l2_out, c.l2_init, c.l2_short, job.log2_spc, job.boc_en)
        if key in self._code_cache:
            return self._code_cache[key]
        if c.code_src == 1:
            chips = np.asarray(self.mem[c.mem_slot], dtype=np.int64)[:c.code_len]
        else:
            chips = cg.primary_code(c).astype(np.int64)
        spc = 1 << job.log2_spc
        u = np.arange(job.code_len * spc, dtype=np.int64)
        h = u & (spc - 1)
        boc = (h >= spc // 2).astype(np.int64) if (job.boc_en and spc >= 2) else 0
        bitv = chips[u >> job.log2_spc] ^ boc
        rep = 1 - 2 * bitv
        self._code_cache[key] = rep
        return rep

    # ------------------------------------------------------------------ input path
    def decimate(self, job, band, start, res0, fw, mp):
        """Levels, coarse carrier removal with fw, integrate and dump, requantization for the
        MP decimated samples of a pass that starts at band sample 'start' with residue res0.
        Returns (zI, zQ, nstart, n_read, res_end): nstart[m] is the index (from the pass start)
        of the first input sample of decimated sample m; n_read the input samples up to and
        including the last dump; res_end the residue after it."""
        ds = job.ds()
        assert 0 < ds < (1 << 32)
        # input samples needed: (mp + 1) dumps at most need this many
        need = min(((mp + 1) << 32) // ds + 2, band.end() - start)
        xi, xq = band.get(start, need)
        n = np.arange(need, dtype=np.int64)
        psi = (n * fw) & MASK32
        k = psi >> 26
        yi = xi * COS[k] + xq * SIN[k]
        yq = xq * COS[k] - xi * SIN[k]
        tot = res0 + (n + 1) * ds
        cnt = tot >> 32
        prev = np.concatenate(([res0 >> 32], cnt[:-1]))
        dumps = np.nonzero(cnt > prev)[0]
        if len(dumps) < mp:
            raise ValueError(f"the band ends at {band.end()}: a pass from sample {start} needs "
                             f"more samples")
        dumps = dumps[:mp]
        ci = np.cumsum(yi)
        cq = np.cumsum(yq)
        ai = ci[dumps] - np.concatenate(([0], ci[dumps[:-1]]))
        aq = cq[dumps] - np.concatenate(([0], cq[dumps[:-1]]))
        if job.rq_shift:
            ai = rhu(ai, job.rq_shift)
            aq = rhu(aq, job.rq_shift)
        zi = np.clip(ai, -ZQ_MAX, ZQ_MAX)
        zq = np.clip(aq, -ZQ_MAX, ZQ_MAX)
        nstart = np.concatenate(([0], dumps[:-1] + 1))
        last = int(dumps[-1])
        return zi, zq, nstart, last + 1, int(tot[last]) & MASK32

    # ------------------------------------------------------------------ correlator
    def correlate(self, job, rep, zi, zq, ph0, nph, adv, g=0):
        """Partial correlations P[ph][k] for the cell phases ph0 .. ph0 + nph - 1 (offsets
        from PHASE_START) and every block k, replica index advanced by adv:
        u = (PHASE_START + adv + ph + kN + t) mod LC. With SEC_EN the replica sample of the
        unreduced index U = PHASE_START + adv + ph + kN + t is c[U mod LC] times the sign of
        SEC_CODE[(SEC_START + floor(U / LC)) mod SL] of code group g. Returns (PI, PQ), int64
        [nph][K]."""
        N = self.N
        lc = len(rep)
        sl, sec_start, sec_code = self.group_sec(job, g)
        if job.sec_en:
            sec = np.array([1 - 2 * ((sec_code >> k) & 1) for k in range(sl)],
                           dtype=np.float64)
        else:
            sec = np.ones(1, dtype=np.float64)
        K = len(zi) // N
        pi = np.zeros((nph, K), dtype=np.int64)
        pq = np.zeros((nph, K), dtype=np.int64)
        off = np.arange(nph + N - 1, dtype=np.int64)
        repf = rep.astype(np.float64)
        for k in range(K):
            base = job.phase_start + adv + ph0 + k * N
            uf = base + off
            seg = repf[uf % lc] * sec[(sec_start + uf // lc) % sl]
            win = np.lib.stride_tricks.sliding_window_view(seg, N)  # [nph][N]
            zb = np.stack((zi[k * N:(k + 1) * N], zq[k * N:(k + 1) * N]), axis=1)
            prod = win @ zb.astype(np.float64)  # exact: |P| <= 7 N
            pi[:, k] = np.rint(prod[:, 0]).astype(np.int64)
            pq[:, k] = np.rint(prod[:, 1]).astype(np.int64)
        return pi, pq

    def rotate(self, job, pi, pq, nstart):
        """Bin rotations RI, RQ [nph][K][B] of the partial correlations."""
        N = self.N
        B = self.B
        K = pi.shape[1]
        nk = nstart[np.arange(K) * N].astype(np.int64)
        theta1 = (nk * job.dop_step) & MASK32
        beta = np.arange(B, dtype=np.int64) - B // 2
        th = (theta1[:, None] * beta[None, :]) & MASK32
        e = th >> 26  # [K][B]
        c = COS[e][None, :, :]
        s = SIN[e][None, :, :]
        a = pi[:, :, None]
        b = pq[:, :, None]
        ri = rhu(a * c + b * s, 7)
        rq = rhu(b * c - a * s, 7)
        return ri, rq

    def post_integrate(self, job, ri, rq):
        """Coherent and non-coherent post-integrator over the pass's blocks: MAG [nph][B] and
        the SAT and NC_SAT flags."""
        coh = job.coh
        sat = 0
        nc_sat = 0
        nc = None
        for i in range(job.noncoh):
            ci = np.zeros(ri.shape[::2], dtype=np.int64)
            cq = np.zeros(ri.shape[::2], dtype=np.int64)
            for kk in range(coh):
                k = i * coh + kk
                ti = ci + ri[:, k, :]
                tq = cq + rq[:, k, :]
                if np.any(np.abs(ti) > COH_MAX) or np.any(np.abs(tq) > COH_MAX):
                    sat = 1
                ci = np.clip(ti, -COH_MAX, COH_MAX)
                cq = np.clip(tq, -COH_MAX, COH_MAX)
            ai = np.abs(ci)
            aq = np.abs(cq)
            mx = np.maximum(ai, aq)
            mn = np.minimum(ai, aq)
            amp = mx + (mn >> 2) + (mn >> 3)
            t = amp if nc is None else nc + amp
            if np.any(t > NC_MAX):
                nc_sat = 1
            nc = np.minimum(t, NC_MAX)
        return nc, sat, nc_sat

    # ------------------------------------------------------------------ passes
    def run_pass(self, job, band, start, res0, fw, groups, ph0, adv, p, verify, zcache=None):
        """One pass: groups is a list of code groups (one per group of G sections); each
        group's sections cover the G N cell phases ph0 .. ph0 + G N - 1. Returns a PassOut
        and the reader's end state (n_read, res_end)."""
        S, N, B = self.S, self.N, self.B
        mp = job.noncoh * job.coh * N
        key = (start, res0, fw)
        if zcache is not None and key in zcache:
            dec = zcache[key]
        else:
            dec = self.decimate(job, band, start, res0, fw, mp)
            if zcache is not None:
                zcache[key] = dec
        zi, zq, nstart, n_read, res_end = dec
        ng = len(groups)
        G = S // ng
        nph = G * N
        mag = np.zeros((S, N, B), dtype=np.int64)
        phs = np.zeros((S, N), dtype=np.int64)
        grp = np.zeros(S, dtype=np.int64)
        sat = nc_sat = 0
        for gi, g in enumerate(groups):
            rep = self.replica(job, g)
            pi, pq = self.correlate(job, rep, zi, zq, ph0, nph, adv, g)
            ri, rq = self.rotate(job, pi, pq, nstart)
            m, s_, n_ = self.post_integrate(job, ri, rq)
            sat |= s_
            nc_sat |= n_
            for r in range(G):
                s = gi * G + r
                mag[s] = m[r * N:(r + 1) * N]
                phs[s] = ph0 + r * N + np.arange(N)
                grp[s] = g
        po = PassOut(p=p, fw=fw, window=ph0, group=(S // ng).bit_length() - 1, verify=verify,
                     mag=mag, ph=phs, grp=grp, sat=sat, nc_sat=nc_sat)
        return po, n_read, res_end

    # ------------------------------------------------------------------ map dump
    def map_records(self, job, po):
        """Map-dump records of one search pass: per section s and j0 = 4 i, 1 + B beats."""
        S, N, B = self.S, self.N, self.B
        recs = []
        for s in range(S):
            for j0 in range(0, N, 4):
                b0 = (MAP_TYPE | (B << 8) | ((job.job_id & 0xFF) << 16) | ((po.p & 0xFF) << 24)
                      | ((s & 0xF) << 32) | ((j0 & 0xFF) << 40)
                      | ((int(po.ph[s][j0]) & MASK16) << 48))
                beats = [b0] + [0] * B
                for q in range(4):
                    for b in range(B):
                        idx = 1 + q * B // 4 + b // 4
                        beats[idx] |= (int(po.mag[s][j0 + q][b]) & MASK32) << (32 * (b % 4))
                recs.append(beats)
        return recs

    # ------------------------------------------------------------------ job
    def ratio(self, mag, noise):
        if noise == 0:
            return MASK32
        return min((mag * 256) // noise, MASK32)

    def _ended(self, res, status):
        """A job ended early (STATUS 6): only STATUS and START_SIDX are modelled (CYC_BUSY,
        CYC_JOB and BLOCKS depend on timing), every other field 0."""
        out = AcqResult()
        out.sections = res.sections
        out.status = status
        out.start_sidx = res.start_sidx
        return out

    def run_job(self, job, band, start_sidx=None):
        """Run a whole job on band samples 'band' (BandSamples). start_sidx: the job's first
        band sample (the descriptor's, or for start_now the writer's index that the engine
        took). Returns an AcqResult."""
        S, N, B = self.S, self.N, self.B
        res = AcqResult()
        res.sections = S
        if check_job(job, self.hw, self.sec_cfg):
            res.status = ST_DESC_ERR
            return res
        s0 = job.start_sidx if start_sidx is None else start_sidx
        res.start_sidx = s0
        G = 1 << job.group
        ng = S // G
        gn = G * N
        nw = -(-job.phase_count // gn)
        mp = job.noncoh * job.coh * N
        kpp = job.noncoh * job.coh  # blocks per pass
        zcache = {}
        cells = []  # arrays (mag, p, g, ph, b) of the valid cells
        for d in range(job.dop_passes):
            fw = (job.dop_centre + d * B * job.dop_step) & MASK32
            for w in range(nw):
                p = d * nw + w
                po, n_read, res_end = self.run_pass(job, band, s0, 0, fw, list(range(ng)),
                                                    w * gn, 0, p, False, zcache)
                if seg_in_read(band, s0, n_read) is not None:
                    return self._ended(res, ST_OVERRUN)
                res.passes.append(po)
                res.sat |= po.sat
                res.nc_sat |= po.nc_sat
                res.next_sidx = (s0 + n_read) & SIDX_MASK
                res.res_end = res_end
                res.search_samples = n_read
                if job.map_dump:
                    res.map_records += self.map_records(job, po)
                valid = po.ph < job.phase_count  # [S][N]
                sv, jv = np.nonzero(valid)
                for b in range(B):
                    m = po.mag[sv, jv, b]
                    cells.append(np.stack((m, np.full_like(m, p), po.grp[sv], po.ph[sv, jv],
                                           np.full_like(m, b)), axis=1))
        res.blocks = nw * job.dop_passes * kpp
        allc = np.concatenate(cells, axis=0)
        res.sum_ = int(allc[:, 0].sum())
        res.cnt = int(allc.shape[0])
        # cell key order: larger MAG, then lower p, g, ph, b
        order = np.lexsort((allc[:, 4], allc[:, 3], allc[:, 2], allc[:, 1], -allc[:, 0]))
        grp_sorted = allc[order, 2]
        res.bests = [None] * S
        for g in range(ng):
            hit = np.nonzero(grp_sorted == g)[0]
            if len(hit):
                mag, p, gg, ph, b = (int(v) for v in allc[order[hit[0]]])
                res.bests[g] = Peak(phase=ph & MASK16, bin=b - B // 2, section=gg, pass_=p,
                                    mag=mag)
        mag, p, g, ph, b = (int(v) for v in allc[order[0]])
        best = Peak(phase=ph & MASK16, bin=b - B // 2, section=g, pass_=p, mag=mag)
        lst, res.candidates = distinct_list(res.passes, nw, B, job.phase_count, self.zc,
                                            self.zb, self.peak_floor)
        res.top = [key_peak(k, B) for k, _ in lst]
        res.noise = min(res.sum_ // res.cnt, MASK32)
        best_fw_pass = (job.dop_centre + (best.pass_ // nw) * B * job.dop_step) & MASK32
        res.best = Peak(**vars(best))
        res.search_best = Peak(**vars(best))
        res.best_fw = (best_fw_pass + best.bin * job.dop_step) & MASK32
        res.best_ratio = self.ratio(best.mag, res.noise)
        res.detected = best.mag * 256 >= job.det_thr * res.noise
        if not res.detected:
            res.status = ST_NONE
            return res
        res.status = ST_DETECTED
        if not job.verify_en:
            return res
        # verification dwell
        fw_v = res.best_fw
        pv = nw * job.dop_passes
        ph_v0 = best.phase - 1  # best.phase < LC <= 2^16 is the cell phase itself
        po, n_read_v, _ = self.run_pass(job, band, res.next_sidx, res.res_end, fw_v,
                                        [best.section], ph_v0, mp, pv, True)
        if seg_in_read(band, res.next_sidx, n_read_v) is not None:
            return self._ended(res, ST_OVERRUN)
        res.passes.append(po)
        res.sat |= po.sat
        res.nc_sat |= po.nc_sat
        res.blocks += kpp
        res.verify_samples = n_read_v
        cand = po.mag[0, 0:3, B // 2 - 1:B // 2 + 2]  # [i][beta + 1]
        res.verify_mag = cand.copy()
        win_i, win_b, mag_v = 0, 0, -1
        for i in range(3):
            for bb in range(3):
                if int(cand[i, bb]) > mag_v:
                    win_i, win_b, mag_v = i, bb - 1, int(cand[i, bb])
        if mag_v * 256 < job.conf_thr * res.noise:
            return res
        res.status = ST_CONFIRMED
        q = ph_v0 + win_i
        car_fw = (fw_v + win_b * job.dop_step) & MASK32
        res.best = Peak(phase=q & MASK16, bin=best.bin + win_b, section=best.section, pass_=pv,
                        mag=mag_v)
        res.best_fw = car_fw
        res.best_ratio = self.ratio(mag_v, res.noise)
        # handover start values at SV
        l2 = job.log2_spc
        lc = job.lc()
        u = (job.phase_start + q + mp) % lc
        v = (u << (32 - l2)) + ((res.res_end + job.ds()) >> l2)
        ci = v >> 32
        if ci >= job.code_len:
            ci -= job.code_len
        res.handover = Handover(sv=res.next_sidx, ci=ci, cf=v & MASK32, code_step=job.code_step,
                                code_len=job.code_len, q=q)
        diff = s32(car_fw - job.dop_centre)
        res.ho_step = (job.code_step + ((diff * self.car_aid) >> 28)) & MASK32
        res.ho_fw = car_fw
        gc = self.group_code(job, best.section)
        res.ho_mem_slot = gc.mem_slot
        res.ho_l2_init = gc.l2_init
        res.ho_l2_out = gc.l2_out
        return res


def peak_word(pk):
    """64-bit entry of the list or group bests (beats 2 .. 5 and 8 ..): [15:0] PHASE, [23:16]
    BIN, [27:24] SECTION, [31:28] PASS (low 4 bits), [63:32] MAG; None gives 0."""
    if pk is None:
        return 0
    e = pk.fields()
    return (e["phase"] | (e["bin"] << 16) | (e["section"] << 24) | ((e["pass_"] & 0xF) << 28)
            | (e["mag"] << 32))


def result_record(res, job_id, cyc_busy=0, cyc_job=0, ho_chan=0, ho_gen=0, ho_valid=0,
                  ho_sidx=0, ho_cp_frac=0, srch_stall=0, sections=None):
    """The 8 + ceil(S / 2) beats of the acquisition result record (formats chapter) from an
    AcqResult (S: res.sections, or sections). srch_stall: the engine's SRCH_STALL count (not
    modelled; the record field saturates at 2^15 - 1)."""
    S = sections if sections is not None else res.sections
    assert S >= 1, "result_record needs the number of sections"
    nb = res_beats(S)
    b = [0] * nb
    b[0] = (RES_TYPE | ((nb - 1) << 8) | ((len(res.top) & 0xF) << 12) | ((job_id & 0xFF) << 16)
            | ((res.status & 0xF) << 24) | (res.sat << 28) | (res.nc_sat << 29)
            | ((ho_chan & 0x7F) << 32) | ((ho_gen & 0xF) << 39)
            | ((res.start_sidx & SIDX_MASK) << 48) | ((res.noise & MASK32) << 96))
    f = res.best.fields()
    b[1] = (f["phase"] | (f["bin"] << 16) | (f["pass_"] << 24) | ((res.best_fw & MASK32) << 32)
            | (f["mag"] << 64) | ((res.best_ratio & MASK32) << 96))
    for q, pk in enumerate(res.top):
        b[2 + q // 2] |= peak_word(pk) << (64 * (q % 2))
    b[6] = ((ho_sidx & SIDX_MASK) | ((res.ho_step & MASK32) << 48) | ((res.ho_fw & MASK32) << 80)
            | ((ho_valid & 1) << 112) | (min(srch_stall, SRCH_STALL_MAX) << 113))
    b[7] = ((cyc_busy & MASK32) | ((cyc_job & MASK32) << 32) | ((res.blocks & MASK32) << 64)
            | ((ho_cp_frac & MASK32) << 96))
    for g, pk in enumerate(res.bests[:S]):
        b[8 + g // 2] |= peak_word(pk) << (64 * (g % 2))
    return b


def self_check():
    """Table and formula checks that need no simulator."""
    from .lane import self_check as lane_check
    lane_check()
    assert rhu(-3, 1) == -1 and rhu(3, 1) == 2 and rhu(-2, 2) == 0
