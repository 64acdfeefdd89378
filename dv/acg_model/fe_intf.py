"""Front-end interference model: the notch cascade (first-order complex notches, CORDIC
coefficient, block sign-LMS tracking, host control), the spectrum monitor (exact radix-2
transform, power averaging, detector with floor and ratio, automatic engage and release with
hysteresis), the wideband jamming indicator, the interference causes and the spectrum-dump
records.

Bit-exact from the front-end chapter of the specification (doc/units/fe.rst), sections 16 to
20, and the formats chapter (section Spectrum records). It works on accepted samples n = 0, 1,
... from the stream start, like dv/acg_model/fe.py, which calls run_cascade() between pulse
blanking and the IF mixer. Slow independent checks (self_check): the transform against
numpy.fft within the specification's stage bound, the CORDIC against the exponential, the
notch's steady-state response against the analytic transfer function.

Readings where the chapter leaves a detail open (the model's own):
- Groups are numbered from 1 (MON_RES_CNT 0 means none yet), as the AGC windows.
- Monitor entries considered by a decision are the group's NUM reported entries.
- Capture c exists when its last sample c R + N - 1 is accepted; its group completes then.
"""

from dataclasses import dataclass, field

import numpy as np

# Register offsets (from the port's BASE), front-end chapter section 12.2.
NOTCH_CFG = 0x054
ENG_RATIO = 0x058
REL_RATIO = 0x05C
HYST_CNT = 0x060
MON_CTRL = 0x064
MON_INT = 0x068
DET_RATIO = 0x06C
MON_CNT = 0x070
MON_RES_CNT = 0x074
MON_IDX = 0x078
MON_BIN = 0x07C
DET_FLOOR = 0x080
DET_STAT = 0x084
DET0 = 0x088
JAM_CTRL = 0x098
JAM_E = 0x09C
JAM_REF = 0x0A0
INTF_CAUSE = 0x0A4
INTF_MASK = 0x0A8
INTF_STAT = 0x0AC
CNT_NSAT = 0x0B0
DUMP_CNT = 0x0B4
NOTCH_CTRL = 0x180
NOTCH_FREQ = 0x184
NOTCH_STAT = 0x188
NOTCH_THETA = 0x18C
NOTCH_STRIDE = 0x10
CMD_DUMP = 1 << 2

MODE_OFF, MODE_FORCE, MODE_AUTO = 0, 1, 2
CAUSE_ENGAGE, CAUSE_RELEASE, CAUSE_DETECT, CAUSE_JAM, CAUSE_NSAT = (1, 2, 4, 8, 16)

BLOCK = 32  # samples of a notch block
F = 8  # fractional bits of the cascade values
V_MIN, V_MAX = -8192, 8191
M32 = (1 << 32) - 1
CORDIC_C = 159188
CORDIC_T = [32768, 19344, 10221, 5188, 2604, 1303, 652, 326, 163, 81, 41, 20, 10, 5, 3, 1]
SPEC_TYPE = 0x07


# ------------------------------------------------------------------------------------------
# Settings
# ------------------------------------------------------------------------------------------
@dataclass
class NotchHost:
    """Host values of one notch: NOTCH_CTRL (MODE, TRACK) and NOTCH_FREQ."""

    mode: int = MODE_OFF
    track: int = 1
    freq: int = 0

    def ctrl_reg(self):
        return (self.mode & 3) | ((self.track & 1) << 2)


@dataclass
class IntfDynamic:
    """Dynamic notch registers (taken by CMD.APPLY with the other dynamic registers)."""

    k: int = 8
    step: int = 12
    eng_ratio: int = 0x200
    rel_ratio: int = 0x100
    eng_cnt: int = 2
    rel_cnt: int = 3
    notches: list = field(default_factory=list)  # NotchHost per notch (missing: reset)

    def notch(self, j):
        return self.notches[j] if j < len(self.notches) else NotchHost()

    def cfg_reg(self):
        return (self.k & 0xF) | ((self.step & 0x1F) << 8)

    def hyst_reg(self):
        return (self.eng_cnt & 0xF) | ((self.rel_cnt & 0xF) << 8)

    def copy(self):
        return IntfDynamic(self.k, self.step, self.eng_ratio, self.rel_ratio, self.eng_cnt,
                           self.rel_cnt, [NotchHost(n.mode, n.track, n.freq)
                                          for n in self.notches])


@dataclass
class IntfStatic:
    """Static monitor and jamming registers (MON_CTRL, MON_INT, DET_RATIO, JAM_CTRL)."""

    mon_en: int = 0
    avg: int = 2
    mon_int: int = 0x10000
    det_ratio: int = 0x100
    jam_en: int = 0
    jam_ratio: int = 0x20
    jam_tc: int = 4

    def mon_ctrl_reg(self):
        return (self.mon_en & 1) | ((self.avg & 7) << 4)

    def jam_ctrl_reg(self):
        return (self.jam_en & 1) | ((self.jam_ratio & 0xFF) << 4) | ((self.jam_tc & 0xF) << 16)


def reset_regs(nn, n_points):
    """Reset values of the new registers (offset -> value)."""
    lg = n_points.bit_length() - 1
    out = {NOTCH_CFG: 0x0C08, ENG_RATIO: 0x200, REL_RATIO: 0x100, HYST_CNT: 0x302,
           MON_CTRL: 0x20, MON_INT: 0x10000, DET_RATIO: 0x100, MON_CNT: 0, MON_RES_CNT: 0,
           MON_IDX: 0, DET_FLOOR: 0, DET_STAT: 0, JAM_CTRL: 0x0004_0200, JAM_E: 0,
           JAM_REF: 0, INTF_CAUSE: 0, INTF_MASK: 0x1F, INTF_STAT: (nn << 16) | (lg << 20),
           CNT_NSAT: 0, DUMP_CNT: 0}
    for i in range(4):
        out[DET0 + 4 * i] = 0
    for j in range(nn):
        b = NOTCH_CTRL + NOTCH_STRIDE * j
        out.update({b: 0x4, b + 4: 0, b + 8: 0, b + 12: 0})
    return out


def mon_int_min(n_points):
    lg = n_points.bit_length() - 1
    return 2 * n_points * (lg + 2) + 512


# ------------------------------------------------------------------------------------------
# Coefficient: CORDIC CS(TH), section 16.4
# ------------------------------------------------------------------------------------------
def cs(th):
    """(aI, aQ) of the 32-bit frequency word th, 1.0 = 65536."""
    p = (th & M32) >> 14
    qd = ((p + (1 << 15)) >> 16) % 4
    z = ((p - qd * (1 << 16) + (1 << 17)) % (1 << 18)) - (1 << 17)
    x, y = ((CORDIC_C, 0), (0, CORDIC_C), (-CORDIC_C, 0), (0, -CORDIC_C))[qd]
    for i in range(16):
        if z >= 0:
            x, y, z = x - (y >> i), y + (x >> i), z - CORDIC_T[i]
        else:
            x, y, z = x + (y >> i), y - (x >> i), z + CORDIC_T[i]
    return (x + 2) >> 2, (y + 2) >> 2


def notch_bin(th, lg):
    """The bin b of a notch (section 17.5)."""
    return ((th + (1 << (31 - lg))) & M32) >> (32 - lg)


def bin_word(k, lg):
    return (k << (32 - lg)) & M32


def sgn(v):
    return (v > 0) - (v < 0)


# ------------------------------------------------------------------------------------------
# Spectrum monitor: transform, power, averaging, detector (section 17)
# ------------------------------------------------------------------------------------------
def twiddles(n_points):
    m = np.arange(n_points // 2)
    c = np.floor(127 * np.cos(2 * np.pi * m / n_points) + 0.5).astype(np.int64)
    s = np.floor(127 * np.sin(2 * np.pi * m / n_points) + 0.5).astype(np.int64)
    return c, s


def bitrev(lg):
    idx = np.arange(1 << lg)
    out = np.zeros_like(idx)
    for b in range(lg):
        out |= ((idx >> b) & 1) << (lg - 1 - b)
    return out


def transform(xi, xq):
    """Exact radix-2 DIT transform of section 17.2 (int64 arrays of N levels)."""
    n = len(xi)
    lg = n.bit_length() - 1
    assert 1 << lg == n
    cn, sn = twiddles(n)
    ai = np.zeros(n, dtype=np.int64)
    aq = np.zeros(n, dtype=np.int64)
    br = bitrev(lg)
    ai[br] = np.asarray(xi, dtype=np.int64)
    aq[br] = np.asarray(xq, dtype=np.int64)
    for s in range(1, lg + 1):
        h = 1 << (s - 1)
        m = np.arange(h) * (n // (2 * h))
        c, sw = cn[m], sn[m]
        xi2 = ai.reshape(-1, 2, h)
        xq2 = aq.reshape(-1, 2, h)
        a_i, b_i = xi2[:, 0, :], xi2[:, 1, :]
        a_q, b_q = xq2[:, 0, :], xq2[:, 1, :]
        ti = c * b_i + sw * b_q
        tq = c * b_q - sw * b_i
        top_i = (127 * a_i + ti + 64) >> 7
        top_q = (127 * a_q + tq + 64) >> 7
        bot_i = (127 * a_i - ti + 64) >> 7
        bot_q = (127 * a_q - tq + 64) >> 7
        ai = np.stack((top_i, bot_i), axis=1).reshape(n)
        aq = np.stack((top_q, bot_q), axis=1).reshape(n)
    return ai, aq


def stage_bound(lg, level_max=15):
    """The chapter's magnitude bound M_L (M_s <= 1.99 M_{s-1} + 0.71, M_0 = level_max sqrt 2:
    15 for 4-bit input levels, 3 for 2-bit levels) and the rounding-error bound e_L of the
    same recursion from e_0 = 0."""
    m, e = level_max * np.sqrt(2), 0.0
    for _ in range(lg):
        m = 1.99 * m + 0.71
        e = 1.99 * e + 0.71
    return m, e


@dataclass
class Group:
    """One completed monitor group."""

    number: int  # from 1
    capture: int  # its last capture c
    power: np.ndarray  # P[k]
    det: dict


def detect(p, lg, det_ratio):
    """Detector of section 17.4 on P[0 .. N-1]: dict(entries=[(bin, pk, ratio, detected)],
    floor, num, ndet)."""
    n = len(p)
    pl = [int(v) for v in p]
    maxima = [k for k in range(n) if pl[k] > pl[(k - 1) % n] and pl[k] >= pl[(k + 1) % n]]
    maxima.sort(key=lambda k: (-pl[k], k))
    top = maxima[:4]
    total = sum(pl)
    floor = (total - sum(pl[k] for k in top)) >> lg
    ent = []
    for k in top:
        r = min((16 * pl[k]) // floor, 65535) if floor > 0 else 65535
        ent.append((k, pl[k], r, r >= det_ratio))
    return dict(entries=ent, floor=floor, num=len(ent), ndet=sum(1 for e in ent if e[3]))


def det_regs(det):
    """DET_STAT, DET_FLOOR, DET0 .. DET3 read values of a detector result (or None: 0)."""
    if det is None:
        return {DET_STAT: 0, DET_FLOOR: 0, **{DET0 + 4 * i: 0 for i in range(4)}}
    out = {DET_STAT: (det["num"] & 7) | ((det["ndet"] & 7) << 4), DET_FLOOR: det["floor"]}
    for i in range(4):
        if i < det["num"]:
            b, _, r, d = det["entries"][i]
            out[DET0 + 4 * i] = (b & 0x3FF) | (1 << 14) | (int(d) << 15) | ((r & 0xFFFF) << 16)
        else:
            out[DET0 + 4 * i] = 0
    return out


def monitor(xi, xq, n_points, st):
    """Completed groups of a stream of blanked levels (section 17.1 - 17.4)."""
    if not st.mon_en:
        return []
    lg = n_points.bit_length() - 1
    r = st.mon_int
    m = 1 << st.avg
    n = len(xi)
    groups = []
    acc = np.zeros(n_points, dtype=np.int64)
    c = 0
    while c * r + n_points <= n:
        lo = c * r
        ti, tq = transform(xi[lo:lo + n_points], xq[lo:lo + n_points])
        acc = acc + ti * ti + tq * tq
        if c % m == m - 1:
            pw = acc >> st.avg
            groups.append(Group(len(groups) + 1, c, pw, detect(pw, lg, st.det_ratio)))
            acc = np.zeros(n_points, dtype=np.int64)
        c += 1
    return groups


# ------------------------------------------------------------------------------------------
# Notch cascade with block control (sections 16.2 - 16.6, 17.5 - 17.7)
# ------------------------------------------------------------------------------------------
@dataclass
class NotchState:
    e: int = 0
    th: int = 0
    pend: int = 0
    engc: int = 0
    relc: int = 0


@dataclass
class CascadeResult:
    zi: np.ndarray
    zq: np.ndarray
    nsat: np.ndarray  # per sample: saturated in at least one notch
    blocks: list  # per block k: [(e, th, mode, engc, relc)] per notch, state of block k
    events: list  # (sample n, cause bit): ENGAGE/RELEASE at the decision block's first
    #               sample, NSAT at the sample
    groups: list
    grad: list = field(default_factory=list)  # per block: [G_k] per notch (None: off)


def run_cascade(xi, xq, nn, n_points, dyn0, updates=(), static=None):
    """The cascade on the blanked levels (xI, xQ) of a stream: z = u_NN (14-bit, 8
    fractional bits) per sample, with host updates [(n0, IntfDynamic)] taken at block
    floor(n0 / 32) + 2 and the monitor's decisions (static: IntfStatic)."""
    st = static or IntfStatic()
    lg = n_points.bit_length() - 1
    n = len(xi)
    ui = (np.asarray(xi, dtype=np.int64) << F)
    uq = (np.asarray(xq, dtype=np.int64) << F)
    groups = monitor(np.asarray(xi, dtype=np.int64), np.asarray(xq, dtype=np.int64),
                     n_points, st)
    # decision of a group completed with capture c: scheduled for block (c + 1) R / 32 + 1
    decisions = {}
    for g in groups:
        decisions[(g.capture + 1) * st.mon_int // BLOCK + 1] = g
    host = {}
    for n0, d in updates:
        host[n0 // BLOCK + 2] = d
    cur = dyn0.copy()
    ns = []
    for j in range(nn):
        h = cur.notch(j)
        ns.append(NotchState(e=int(h.mode == MODE_FORCE), th=h.freq & M32))
    nsat = np.zeros(n, dtype=bool)
    events = []
    blocks = []
    grads = []
    prev_u = [(0, 0)] * nn  # u_j[n-1]
    prev_v = [(0, 0)] * nn  # v_j[n-1] (0 unless engaged for n-1)
    n_blocks = (n + BLOCK - 1) // BLOCK
    for k in range(n_blocks):
        if k > 0:
            # 1. tracking
            for j in range(nn):
                s = ns[j]
                s.th = (s.th + s.pend) & M32
                g = grads[k - 1][j]
                h = cur.notch(j)
                s.pend = ((sgn(g) << cur.step) & M32) if (s.e and h.track and g is not None) \
                    else 0
            # 2. host effects
            if k in host:
                new = host[k].copy()
                for j in range(nn):
                    s, ho, hn = ns[j], cur.notch(j), new.notch(j)
                    if hn.mode == MODE_OFF:
                        s.e, s.pend = 0, 0
                    elif hn.mode == MODE_FORCE:
                        if ho.mode != MODE_FORCE or (hn.freq & M32) != (ho.freq & M32):
                            s.e, s.th, s.pend = 1, hn.freq & M32, 0
                    elif hn.mode == MODE_AUTO and ho.mode != MODE_AUTO:
                        s.e, s.pend = 0, 0
                    if hn.mode != ho.mode:
                        s.engc, s.relc = 0, 0
                cur = new
            # 3. monitor decision
            if k in decisions:
                _decide(ns, cur, decisions[k].det, lg, n_points, events, k * BLOCK)
        blocks.append([(s.e, s.th, cur.notch(j).mode, s.engc, s.relc)
                       for j, s in enumerate(ns)])
        lo, hi = k * BLOCK, min(n, (k + 1) * BLOCK)
        g_blk = []
        for j in range(nn):
            s = ns[j]
            if not s.e:
                prev_u[j] = (int(ui[hi - 1]), int(uq[hi - 1]))
                prev_v[j] = (0, 0)
                g_blk.append(None)
                continue
            ai, aq = cs(s.th)
            bi = ai - (ai >> cur.k)
            bq = aq - (aq >> cur.k)
            pui, puq = prev_u[j]
            pvi, pvq = prev_v[j]
            gsum = 0
            for m in range(lo, hi):
                u_i, u_q = int(ui[m]), int(uq[m])
                p_i = ai * pui - aq * puq
                p_q = ai * puq + aq * pui
                q_i = bi * pvi - bq * pvq
                q_q = bi * pvq + bq * pvi
                t_i = ((u_i << 16) - p_i + q_i + (1 << 15)) >> 16
                t_q = ((u_q << 16) - p_q + q_q + (1 << 15)) >> 16
                v_i = min(max(t_i, V_MIN), V_MAX)
                v_q = min(max(t_q, V_MIN), V_MAX)
                if v_i != t_i or v_q != t_q:
                    nsat[m] = True
                gsum += v_q * u_i - v_i * u_q  # Im(v conj(u)), section 16.5
                pui, puq = u_i, u_q
                pvi, pvq = v_i, v_q
                ui[m], uq[m] = v_i, v_q
            prev_u[j] = (pui, puq)
            prev_v[j] = (pvi, pvq)
            g_blk.append(gsum)
        grads.append(g_blk)
    for m in np.nonzero(nsat)[0]:
        events.append((int(m), CAUSE_NSAT))
    for g in groups:
        if g.det["ndet"]:
            events.append((g.capture * st.mon_int + n_points - 1, CAUSE_DETECT))
    events.sort()
    return CascadeResult(ui, uq, nsat, blocks, events, groups, grads)


def _decide(ns, cur, det, lg, n_points, events, n_evt):
    ent = det["entries"]

    def near(i, b):
        return (ent[i][0] - b) % n_points in (n_points - 1, 0, 1)

    released = set()
    for j, s in enumerate(ns):
        if cur.notch(j).mode != MODE_AUTO or not s.e:
            continue
        b = notch_bin(s.th, lg)
        ratio = next((ent[i][2] for i in range(len(ent)) if near(i, b)), 0)
        s.relc = min(s.relc + 1, 15) if ratio < cur.rel_ratio else 0
        if s.relc >= cur.rel_cnt:
            s.e, s.pend, s.relc, s.engc = 0, 0, 0, 0
            released.add(j)
            events.append((n_evt, CAUSE_RELEASE))
    claimed = {i for i in range(len(ent)) for s in ns if s.e and near(i, notch_bin(s.th, lg))}
    taken = set()
    for j, s in enumerate(ns):
        if cur.notch(j).mode != MODE_AUTO or s.e or j in released:
            continue
        cand = next((i for i in range(len(ent)) if ent[i][2] >= cur.eng_ratio
                     and i not in claimed and i not in taken), None)
        if cand is None:
            s.engc = 0
            continue
        taken.add(cand)
        s.engc = min(s.engc + 1, 15)
        if s.engc >= cur.eng_cnt:
            s.e, s.th, s.pend, s.engc, s.relc = 1, bin_word(ent[cand][0], lg), 0, 0, 0
            events.append((n_evt, CAUSE_ENGAGE))


def notch_stat(state, lg):
    """NOTCH_STAT of one notch's block state (e, th, mode, engc, relc), an entry of
    CascadeResult.blocks[k]: E, MODE, ENGC, RELC and the bin b of that block."""
    e, th, mode, engc, relc = state
    return (e & 1) | ((mode & 3) << 2) | ((engc & 0xF) << 4) | ((relc & 0xF) << 8) \
        | ((notch_bin(th, lg) & 0x3FF) << 16)


def notch_regs(res, j, lg):
    """NOTCH_STAT_j and NOTCH_THETA_j of the last block of a stream: the values read while
    that block runs and after the stream stop until the next stream start (section 12.2)."""
    state = res.blocks[-1][j]
    return notch_stat(state, lg), state[1]


def engaged_mask(res):
    return sum(b[0] << j for j, b in enumerate(res.blocks[-1])) if res.blocks else 0


# ------------------------------------------------------------------------------------------
# Wideband jamming indicator (section 18)
# ------------------------------------------------------------------------------------------
def jamming(hist_out, stored_bits, st):
    """Per completed output window: (E, REF after it, over); [] when disabled."""
    if not st.jam_en:
        return []
    out = []
    ref = 0
    for w, h in enumerate(hist_out):
        e = 0
        for c in range(2):
            for m in range(8):
                mp = m if stored_bits == 4 else m >> 2
                e += int(h[8 * c + m]) * (2 * mp + 1) ** 2
        if w == 0:
            ref = e
            out.append((e, ref, False))
            continue
        over = 16 * e > ref * st.jam_ratio
        if not over:
            ref = ref + ((e - ref) >> st.jam_tc)
        out.append((e, ref, over))
    return out


# ------------------------------------------------------------------------------------------
# Spectrum records (formats chapter, section Spectrum records)
# ------------------------------------------------------------------------------------------
def spectrum_records(group, floor, power, port, dump_id, n_points):
    """Record beat lists (128-bit ints) of one dump."""
    lg = n_points.bit_length() - 1
    nrec = max(1, n_points // 32)
    nb = min(8, n_points // 4)
    out = []
    for r in range(nrec):
        b0 = (SPEC_TYPE | (nb << 8) | ((port & 3) << 12) | ((dump_id & 0xFF) << 16)
              | ((r & 0xFF) << 24) | ((group & M32) << 32) | ((floor & ((1 << 29) - 1)) << 64)
              | (lg << 96))
        beats = [b0]
        for q in range(1, nb + 1):
            v = 0
            for i in range(4):
                k = 32 * r + 4 * (q - 1) + i
                v |= (int(power[k]) & ((1 << 29) - 1)) << (32 * i)
            beats.append(v)
        out.append(beats)
    return out


# ------------------------------------------------------------------------------------------
# Analytic response and self-checks
# ------------------------------------------------------------------------------------------
def notch_response(th, k, f_hz, fs=81.84e6):
    """|H| of the ideal notch (1 - a z^-1) / (1 - rho a z^-1) at f_hz."""
    a = np.exp(2j * np.pi * (th & M32) / 2 ** 32)
    rho = 1 - 2.0 ** -k
    z1 = np.exp(-2j * np.pi * np.asarray(f_hz) / fs)
    return np.abs((1 - a * z1) / (1 - rho * a * z1))


def freq_word(f_hz, fs=81.84e6):
    return int(round(f_hz / fs * 2 ** 32)) & M32


def self_check(seed=5):
    """Slow independent checks of the tricky arithmetic (raises AssertionError)."""
    rng = np.random.default_rng(seed)
    # CORDIC against the exponential. The chapter states |a| = 1 within 2**-15 and about
    # 2**-17 turn; its algorithm gives up to 1.24 * 2**-15 in magnitude and 2.6 * 2**-17 turn
    # (the truncated shifts of 16 iterations and the rounded angle table; measured over
    # 20,000 random words), so the check holds the algorithm to 2**-14 and 2**-15 turn.
    for th in list(rng.integers(0, 2 ** 32, size=400)) + [0, 1 << 30, 1 << 31, 3 << 30, M32]:
        ai, aq = cs(int(th))
        ref = np.exp(2j * np.pi * int(th) / 2 ** 32)
        assert abs(abs(complex(ai, aq)) / 65536 - 1) < 2 ** -14, (th, ai, aq)
        d = np.angle(complex(ai, aq) / ref) / (2 * np.pi)
        assert abs(d) < 2 ** -15, (th, d)
        assert max(abs(ai), abs(aq)) <= 65540
    # twiddle table of N <= 256 is the mixer's
    from .fe import COS_TAB, SIN_TAB
    for n in (16, 32, 64, 128, 256):
        c, s = twiddles(n)
        m = np.arange(n // 2) * (256 // n)
        assert np.array_equal(c, COS_TAB[m]) and np.array_equal(s, SIN_TAB[m]), n
    # transform against a float DIT with the same twiddles (rounding bound e_L) and
    # against numpy.fft scaled by (127/128)**L (plus the twiddles' quantization)
    for n in (16, 64, 256, 1024):
        lg = n.bit_length() - 1
        mbound, ebound = stage_bound(lg)
        for trial in range(3):
            if trial == 0:
                xi = np.full(n, 15)
                xq = np.full(n, -15)
            else:
                xi = rng.choice(np.arange(-15, 16, 2), size=n)
                xq = rng.choice(np.arange(-15, 16, 2), size=n)
            ti, tq = transform(xi, xq)
            assert np.max(np.abs(ti)) <= mbound and np.max(np.abs(tq)) <= mbound
            assert np.max(np.abs(ti)) < 2 ** 15 and np.max(np.abs(tq)) < 2 ** 15
            ref = _float_dit(xi + 1j * xq)
            err = np.max(np.abs((ti + 1j * tq) - ref))
            assert err <= ebound, (n, err, ebound)
            fft = np.fft.fft(xi + 1j * xq) * (127 / 128) ** lg
            rel = np.linalg.norm((ti + 1j * tq) - fft) / np.linalg.norm(fft)
            assert rel < 0.01 * lg, (n, rel)
    # the monitor's widths (section 17.2, 17.3): with 4-bit levels every component of every
    # stage is below 2**(L+5) and |X|**2 below 2**(2L+9); with 2-bit levels (+-1, +-3) below
    # 2**(L+3) and 2**(2L+5). The bound M_L itself is below those limits, and a constant
    # input at the largest level (the transform's largest output) stays within M_L.
    for n in (16, 32, 64, 128, 256, 512, 1024):
        lg = n.bit_length() - 1
        for level_max, head in ((15, 5), (3, 3)):
            mbound, _ = stage_bound(lg, level_max)
            assert mbound < 2 ** (lg + head) and mbound ** 2 < 2 ** (2 * (lg + head) - 1)
            levels = np.arange(-level_max, level_max + 1, 2)
            for trial in range(3):
                if trial == 0:
                    xi = np.full(n, level_max)
                    xq = np.full(n, -level_max)
                else:
                    xi = rng.choice(levels, size=n)
                    xq = rng.choice(levels, size=n)
                ti, tq = transform(xi, xq)
                assert max(np.max(np.abs(ti)), np.max(np.abs(tq))) <= mbound
                assert np.max(ti * ti + tq * tq) <= mbound ** 2
    # a tone at bin 5 is the strongest local maximum
    n = 64
    t = np.arange(n)
    x = 12 * np.exp(2j * np.pi * 5 * t / n)
    ti, tq = transform(np.round(x.real), np.round(x.imag))
    p = ti * ti + tq * tq
    det = detect(p, 6, 0x100)
    assert det["entries"][0][0] == 5
    # notch: steady-state response against the analytic transfer function
    for k in (4, 6, 8):
        for f_tone, f_notch in ((1.3e6, 1.3e6), (-2.2e6, -2.2e6 + 20e3), (0.5e6, 0.6e6)):
            th = freq_word(f_notch)
            nsmp = 32 * (8 << k) // 8 + 4096
            tt = np.arange(nsmp)
            ph = 2 * np.pi * f_tone / 81.84e6 * tt
            amp = 8.0
            xi = np.round(amp * np.cos(ph)).astype(np.int64)
            xq = np.round(amp * np.sin(ph)).astype(np.int64)
            dyn = IntfDynamic(k=k, notches=[NotchHost(MODE_FORCE, 0, th)])
            res = run_cascade(xi, xq, 1, 64, dyn)
            z = (res.zi + 1j * res.zq) / 256.0
            x = xi + 1j * xq
            lo = nsmp - 2048
            ref = np.exp(1j * ph[lo:])
            gain_in = abs(np.vdot(ref, x[lo:]))
            gain_out = abs(np.vdot(ref, z[lo:]))
            h = notch_response(th, k, f_tone)
            meas = gain_out / gain_in
            # the output quantization (1/256 level) limits what can be seen of a deep null
            assert abs(meas - h) < 0.01 + 0.02 * h, (k, f_tone, f_notch, meas, h)


def _float_dit(x):
    n = len(x)
    lg = n.bit_length() - 1
    cn, sn = twiddles(n)
    a = np.zeros(n, dtype=np.complex128)
    a[bitrev(lg)] = x
    for s in range(1, lg + 1):
        h = 1 << (s - 1)
        m = np.arange(h) * (n // (2 * h))
        w = (cn[m] - 1j * sn[m]).astype(np.complex128)
        a2 = a.reshape(-1, 2, h)
        ta = a2[:, 0, :] * 127
        tb = a2[:, 1, :] * w
        a = np.stack(((ta + tb) / 128, (ta - tb) / 128), axis=1).reshape(n)
    return a
