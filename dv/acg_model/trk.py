"""Tracking-loop engine model: block normalization, the vectoring CORDIC and the divider of the
common cells, Costas atan2 phase discriminator, cross-dot FLL, normalized early-minus-late
DLL, second- and third-order FLL-assisted carrier filter, carrier-aided code filter, host
aiding and override, NCO write-back, lock request and the epoch record; a closed-loop channel
simulator that produces the epoch-close sums of a signal with phase, frequency and code errors,
data bits and noise; coefficient design from loop bandwidths.

Written from the chapter "Numeric formats and record layouts" (sections Block normalization
to NCO write-back rule, and Epoch record), the chapter "Common cells" (exact integer
algorithms of acg_cordic_vec and acg_div), the chapter "Tracking-loop engine" (profiles,
registers, RESUME and OVERRUN handling, proposed shared types) and the channel chapter
(configuration read beats, LOOP_CTRL fields). All loop arithmetic is exact integer arithmetic.

Processing of one epoch-close message is split at the lock unit, as in the engine:
pre_lock() gives the discriminators, the carrier filter up to FW_loop, the code filter and the
expected lock request; post_lock() joins the lock response and gives FW_next, CODE_STEP_next,
the NCO write-back, the new loop state and the 8 record beats.
"""

import math
from dataclasses import dataclass, field, replace

import numpy as np

MASK32 = (1 << 32) - 1
MASK64 = (1 << 64) - 1
MAX_FINGERS = 8
NUM_COEF = 7
COEF_NAMES = ["KP1", "KP2", "KP3", "KF1", "KF2", "KD1", "KD2"]
KP1, KP2, KP3, KF1, KF2, KD1, KD2 = range(NUM_COEF)

# Engine figures of the loop-engine chapter (TRK_INFO and the pipeline table).
TRK_II = 8
LOCK_LAT = 96
ISSUE_TO_WB = 150
REC_BEATS = 8

# Register map of the loop engine (byte addresses).
TRK_BASE = 0x90000
PROF_STRIDE = 0x100
PROF_COEF = 0x000  # + 0x40 b + 4 j
PROF_PCTRL = 0x080
PROF_LOCK_K = 0x084
PROF_LOCK_L = 0x088
PROF_CN0_CFG = 0x08C
PROF_BS_CFG = 0x090
PROF_SC_CFG = 0x094
PROF_SYM_CFG = 0x098
PROF_FL_CFG = 0x09C
PROF_FL_THR = 0x0A0
PROF_COMMIT = 0x0FC
GLB_BASE = 0x91000
GLB_TRK_INFO = 0x000
GLB_TRK_STATUS = 0x004
GLB_CLOSE_CNT = 0x008
GLB_REC_CNT = 0x00C
GLB_LAT_LAST = 0x010
GLB_LAT_MAX = 0x014
GLB_GAP_MIN = 0x018
GLB_STALL_CNT = 0x01C
GLB_CNT_CLR = 0x020
STATE_RB_BASE = 0x92000
STATE_RB_STRIDE = 0x20

# Profile register reset values (loop-engine chapter, register table).
PROF_RESET = {PROF_PCTRL: 0x0000_0001, PROF_LOCK_K: 0xAA7F_0653, PROF_LOCK_L: 0x0000_F032,
              PROF_CN0_CFG: 0x1E00_00B4, PROF_BS_CFG: 0x0004_2654, PROF_SC_CFG: 0x0000_0020,
              PROF_SYM_CFG: 0x0000_0101, PROF_FL_CFG: 0x0000_604A, PROF_FL_THR: 0x0000_6680}


def nprof(num_chan):
    return 8 if num_chan >= 64 else 4


# ------------------------------------------------------------------------------------------
# Integer helpers (formats chapter, Notation)
# ------------------------------------------------------------------------------------------
def sat(x, w):
    lo, hi = -(1 << (w - 1)), (1 << (w - 1)) - 1
    return max(lo, min(hi, x))


def usat(x, w):
    return max(0, min((1 << w) - 1, x))


def bitlen(x):
    assert x >= 0
    return x.bit_length()


def sgn(x, w):
    """w-bit field to a signed value."""
    x &= (1 << w) - 1
    return x - (1 << w) if x >> (w - 1) else x


def s32(x):
    return sgn(x, 32)


def trunc_div(a, b):
    q = abs(a) // abs(b)
    return q if (a >= 0) == (b > 0) else -q


def norm(vals, n):
    """norm_N: common arithmetic right shift so that every value fits N bits signed."""
    b = max(bitlen(abs(v)) for v in vals)
    s = max(0, b - (n - 1))
    return [v >> s for v in vals], s


# ------------------------------------------------------------------------------------------
# acg_cordic_vec and acg_div (common-cells chapter, sections 10 and 11)
# ------------------------------------------------------------------------------------------
CORDIC_IN_W = 24
CORDIC_ITER = 16
CORDIC_PH_W = 16
CORDIC_GUARD = 2


def cordic_table(iters=CORDIC_ITER, ph_w=CORDIC_PH_W):
    return [math.floor(math.atan(2.0 ** -i) / (2 * math.pi) * (1 << ph_w) + 0.5)
            for i in range(iters)]


_ATAN = cordic_table()


def cordic_vec(x, y, in_w=CORDIC_IN_W, iters=CORDIC_ITER, ph_w=CORDIC_PH_W,
               guard=CORDIC_GUARD):
    """(mag, phase) of acg_cordic_vec: mag unsigned in_w + 2 bits (gain K not compensated),
    phase signed ph_w bits, 2^ph_w = one turn."""
    lo, hi = -(1 << (in_w - 1)), (1 << (in_w - 1)) - 1
    assert lo <= x <= hi and lo <= y <= hi, f"CORDIC input ({x}, {y}) outside {in_w} bits"
    tab = _ATAN if (iters, ph_w) == (CORDIC_ITER, CORDIC_PH_W) else cordic_table(iters, ph_w)
    q = 1 << (ph_w - 2)
    xx, yy = x << guard, y << guard
    if x >= 0:
        xx, yy, z = xx, yy, 0
    elif y >= 0:
        xx, yy, z = yy, -xx, q
    else:
        xx, yy, z = -yy, xx, -q
    for i in range(iters):
        if yy >= 0:
            xx, yy, z = xx + (yy >> i), yy - (xx >> i), z + tab[i]
        else:
            xx, yy, z = xx - (yy >> i), yy + (xx >> i), z - tab[i]
        assert xx >= 0
    return xx >> guard, sgn(z, ph_w)


def div(num, den, num_w, den_w, q_w, frac):
    """acg_div: trunc(num * 2^frac / den) saturated to q_w bits signed; den = 0 saturates."""
    assert -(1 << (num_w - 1)) <= num < (1 << (num_w - 1)) and 0 <= den < (1 << den_w)
    if den == 0:
        return (1 << (q_w - 1)) - 1 if num >= 0 else -(1 << (q_w - 1))
    return sat(trunc_div(num << frac, den), q_w)


# ------------------------------------------------------------------------------------------
# Configuration, profile and state
# ------------------------------------------------------------------------------------------
@dataclass
class TrkCfg:
    """Loop configuration (acg_trk_cfg_t, LOOP_CTRL and the words after it) with the two
    lane-configuration fields the engine reads (SEC_LEN of lane beat 0, SEC_CODE of beat 1).
    Word fields hold their register value (32-bit unsigned field, or 24-bit CAR_AID)."""

    profile: int = 0
    pll_en: int = 1
    fll_en: int = 1
    dll_en: int = 1
    fll_fold: int = 1
    bank_mode: int = 0
    ovr_carr: int = 0
    ovr_code: int = 0
    aid_en: int = 0
    bs_en: int = 0
    sc_en: int = 0
    fl_en: int = 0
    cn0_en: int = 0
    sym_en: int = 0
    fsel_p: int = 0
    fsel_e: int = 1
    fsel_l: int = 2
    code_step_nom: int = 0x4000_0000
    car_aid: int = 0x0002_A8E5
    if_fw: int = 0
    aid_fw: int = 0
    aid_dfw: int = 0
    carr_fw_host: int = 0
    code_step_host: int = 0x4000_0000
    sec_len: int = 0
    sec_code: int = 0
    lane_beat0: int = 0  # other lane-configuration bits of beat 0 (not used by the engine)

    def copy(self):
        return replace(self)


LOOP_CTRL_FIELDS = [("profile", 0, 4), ("pll_en", 4, 1), ("fll_en", 5, 1), ("dll_en", 6, 1),
                    ("fll_fold", 7, 1), ("bank_mode", 8, 2), ("ovr_carr", 10, 1),
                    ("ovr_code", 11, 1), ("aid_en", 12, 1), ("bs_en", 13, 1),
                    ("sc_en", 14, 1), ("fl_en", 15, 1), ("cn0_en", 16, 1), ("sym_en", 17, 1),
                    ("fsel_p", 18, 3), ("fsel_e", 21, 3), ("fsel_l", 24, 3)]


def loop_ctrl(c):
    v = 0
    for name, off, w in LOOP_CTRL_FIELDS:
        x = getattr(c, name)
        assert 0 <= x < (1 << w), f"{name} = {x}"
        v |= x << off
    return v


def cfg_beats(c):
    """The four configuration beats of an engine read, in order (index 8, 9, 13, 14): lane
    beats 0 and 1 (SEC_LEN at lane beat 0 [20:14], SEC_CODE = beat 1), loop beats 0 and 1
    (acg_trk_cfg_t bits [127:0] and [255:128])."""
    lb0 = (c.lane_beat0 & ~(0x7F << 14)) | ((c.sec_len & 0x7F) << 14)
    lb1 = c.sec_code & ((1 << 128) - 1)
    t0 = (loop_ctrl(c) | (c.code_step_nom & MASK32) << 32 | (c.car_aid & 0xFFFFFF) << 64
          | (c.if_fw & MASK32) << 96)
    t1 = ((c.aid_fw & MASK32) | (c.aid_dfw & MASK32) << 32 | (c.carr_fw_host & MASK32) << 64
          | (c.code_step_host & MASK32) << 96)
    return [(8, lb0), (9, lb1), (13, t0), (14, t1)]


@dataclass
class Profile:
    """One loop profile: two banks of seven (M, S) coefficients, ORDER3, and the lock,
    C/N0, synchronization and false-lock register words."""

    bank: list = field(default_factory=lambda: [[(0, 0)] * NUM_COEF for _ in range(2)])
    order3: int = 1
    lock_k: int = PROF_RESET[PROF_LOCK_K]
    lock_l: int = PROF_RESET[PROF_LOCK_L]
    cn0_cfg: int = PROF_RESET[PROF_CN0_CFG]
    bs_cfg: int = PROF_RESET[PROF_BS_CFG]
    sc_cfg: int = PROF_RESET[PROF_SC_CFG]
    sym_cfg: int = PROF_RESET[PROF_SYM_CFG]
    fl_cfg: int = PROF_RESET[PROF_FL_CFG]
    fl_thr: int = PROF_RESET[PROF_FL_THR]

    def copy(self):
        return replace(self, bank=[list(b) for b in self.bank])

    def reg_writes(self):
        """(offset, value) of every profile register, as written by software."""
        out = []
        for b in range(2):
            for j in range(NUM_COEF):
                m, s = self.bank[b][j]
                out.append((PROF_COEF + 0x40 * b + 4 * j, (m & 0xFFFF) | (s & 31) << 16))
        out += [(PROF_PCTRL, self.order3 & 1), (PROF_LOCK_K, self.lock_k),
                (PROF_LOCK_L, self.lock_l), (PROF_CN0_CFG, self.cn0_cfg),
                (PROF_BS_CFG, self.bs_cfg), (PROF_SC_CFG, self.sc_cfg),
                (PROF_SYM_CFG, self.sym_cfg), (PROF_FL_CFG, self.fl_cfg),
                (PROF_FL_THR, self.fl_thr)]
        return out

    def reg_readback(self):
        """Expected read value of each register: the fields only (other bits read 0)."""
        masks = {PROF_PCTRL: 0x1, PROF_LOCK_K: MASK32, PROF_LOCK_L: 0xFFFF,
                 PROF_CN0_CFG: 0xFFFF_00FF, PROF_BS_CFG: 0x7_FFFF, PROF_SC_CFG: 0x7F,
                 PROF_SYM_CFG: 0x3FF, PROF_FL_CFG: 0x7FFF, PROF_FL_THR: 0x7FFF_FFFF}
        out = []
        for off, v in self.reg_writes():
            out.append((off, v & masks.get(off, 0x1F_FFFF)))
        return out

    def lock_fields(self):
        """acg_prof_lock_t fields of the profile."""
        f = lambda v, o, w: (v >> o) & ((1 << w) - 1)  # noqa: E731
        return dict(k1=f(self.lock_k, 0, 16), k2=f(self.lock_k, 16, 16),
                    lo=f(self.lock_l, 0, 8), lp=f(self.lock_l, 8, 8),
                    cn0_m=f(self.cn0_cfg, 0, 5), cn0_log2k=f(self.cn0_cfg, 5, 3),
                    cn0_ofs=f(self.cn0_cfg, 16, 16),
                    bs_epochs=f(self.bs_cfg, 0, 5), bs_win=f(self.bs_cfg, 5, 7),
                    bs_confirm=f(self.bs_cfg, 12, 3), bs_max=f(self.bs_cfg, 15, 4),
                    sc_err=f(self.sc_cfg, 0, 4), sc_confirm=f(self.sc_cfg, 4, 3),
                    sym_epochs=f(self.sym_cfg, 0, 5), sym_shift=f(self.sym_cfg, 5, 5),
                    fl_log2n=f(self.fl_cfg, 0, 4), fl_ratio=f(self.fl_cfg, 4, 11),
                    fl_thr=f(self.fl_thr, 0, 31))


PROF_LOCK_LAYOUT = [("fl_thr", 31), ("fl_ratio", 11), ("fl_log2n", 4), ("sym_shift", 5),
                    ("sym_epochs", 5), ("sc_confirm", 3), ("sc_err", 4), ("bs_max", 4),
                    ("bs_confirm", 3), ("bs_win", 7), ("bs_epochs", 5), ("cn0_ofs", 16),
                    ("cn0_log2k", 3), ("cn0_m", 5), ("lp", 8), ("lo", 8), ("k2", 16),
                    ("k1", 16)]  # acg_prof_lock_t, least significant field first


def pack_fields(layout, vals):
    v, off = 0, 0
    for name, w in layout:
        x = int(vals.get(name, 0))
        assert 0 <= x < (1 << w), f"{name} = {x} does not fit {w} bits"
        v |= x << off
        off += w
    return v


def unpack_fields(layout, v):
    out, off = {}, 0
    for name, w in layout:
        out[name] = (v >> off) & ((1 << w) - 1)
        off += w
    return out


@dataclass
class LoopState:
    """Loop state of one channel (signed values)."""

    a: int = 0
    v: int = 0
    ci: int = 0
    prev_i: int = 0
    prev_q: int = 0
    prev_valid: int = 0
    prev_di: int = 0  # previous data prompt of a two-component channel (valid with prev_valid)
    prev_dq: int = 0

    def copy(self):
        return replace(self)

    def readback(self):
        """The eight 32-bit readback words A_LO .. PREV_Q."""
        out = []
        for x in (self.a, self.v, self.ci):
            out += [x & MASK32, (x >> 32) & MASK32]
        return out + [self.prev_i & MASK32, self.prev_q & MASK32]


# ------------------------------------------------------------------------------------------
# Discriminators
# ------------------------------------------------------------------------------------------
def costas(i_p, q_p):
    x = abs(i_p)
    y = q_p if i_p >= 0 else -q_p
    (xn, yn), _ = norm([x, y], 24)
    if xn == 0 and yn == 0:
        return 0
    return cordic_vec(xn, yn)[1]


def cross_dot(pi, pq, ci, cq, fold):
    (a, b, c, d), _ = norm([pi, pq, ci, cq], 11)
    cross = a * d - c * b
    dot = a * c + b * d
    folded = 0
    if fold and dot < 0:
        cross, dot, folded = -cross, -dot, 1
    (dn, cn), _ = norm([dot, cross], 24)
    e_f = 0 if (dn == 0 and cn == 0) else cordic_vec(dn, cn)[1]
    return e_f, dict(a=a, b=b, c=c, d=d, cross=cross, dot=dot, folded=folded)


def dll(i_e, q_e, i_l, q_l):
    (ie, qe, il, ql), _ = norm([i_e, q_e, i_l, q_l], 24)
    m_e = cordic_vec(ie, qe)[0]
    m_l = cordic_vec(il, ql)[0]
    den = m_e + m_l
    d = 0 if den == 0 else div(m_e - m_l, den, 27, 27, 17, 15)
    return d, m_e, m_l


def coef_t(coef, e):
    """T(K, e) = (e * M) << S, M the signed 16-bit mantissa."""
    m, s = coef
    return (e * sgn(m, 16)) << s


# ------------------------------------------------------------------------------------------
# One epoch-close message
# ------------------------------------------------------------------------------------------
def bank_of(c, pess_lock, first):
    """BANK_MODE 0 and 1: automatic (bank 1 with the pessimistic lock set after the previous
    epoch; a FIRST epoch has none and uses bank 0, whatever pess_lock shows); 2: bank 0; 3:
    bank 1 (formats chapter, loop filters). The formats chapter's "1 acts as 0" is read as
    mode 1 acting as mode 0."""
    if c.bank_mode in (0, 1):
        return int(bool(pess_lock) and not first)
    return 1 if c.bank_mode == 3 else 0


def start_state(c, car_fw):
    """Loop state at a FIRST epoch: a = 0, v = (CAR_FW - aid) << 32, ci = 0, no previous
    prompt. CAR_FW - aid is clamped to 32 bits signed before the shift, like the override
    value (loop-engine chapter, Clarifications)."""
    aid = s32(c.aid_fw) if c.aid_en else 0
    return LoopState(a=0, v=sat(s32(car_fw) - aid, 32) << 32, ci=0)


@dataclass
class Pre:
    """Everything the engine knows before the lock response."""

    msg: dict
    cfg: TrkCfg
    state: LoopState  # loop state used (after the FIRST replacement)
    bank: int
    e_p: int
    e_f: int
    fll_valid: int
    d: int
    m_e: int
    m_l: int
    a_new: int
    v_mid: int
    fw_loop: int
    ci_new: int
    code_corr: int
    hold: int  # OVERRUN or RESUME: no filter update
    resume: int
    lock_req: dict
    detail: dict


def pre_lock(msg, c, state, prof, pess_lock, num_fingers, disc=None):
    """Discriminators, carrier filter to FW_loop, code filter and the expected lock request.
    msg: epoch-close fields (acc[f] = [I, Q] signed). state: stored loop state. disc(st,
    fll_valid) -> (e_p, (e_f, fll detail), (d, m_e, m_l)) replaces the one-component
    discriminators (two-component channels: disc2)."""
    acc = msg["acc"]
    i_p, q_p = acc[c.fsel_p]
    i_e, q_e = acc[c.fsel_e]
    i_l, q_l = acc[c.fsel_l]
    overrun = int(msg["overrun"])
    resume = int(msg.get("resume", 0)) and not overrun
    hold = int(bool(overrun or resume))
    st = start_state(c, msg["car_fw"]) if msg["first"] else state.copy()
    bank = bank_of(c, pess_lock, msg["first"])
    coefs = prof.bank[bank]
    order3 = prof.order3

    # RESUME: the previous prompt is from before the idle period and is not used (formats
    # chapter: no valid previous prompt "after an idle period").
    fll_valid = int(bool(c.fll_en and st.prev_valid and not resume and not overrun))
    if disc is None:
        e_p = costas(i_p, q_p)
        e_f, fdet = (cross_dot(st.prev_i, st.prev_q, i_p, q_p, c.fll_fold) if fll_valid
                     else (0, {}))
        d, m_e, m_l = dll(i_e, q_e, i_l, q_l)
    else:
        e_p, (e_f, fdet), (d, m_e, m_l) = disc(st, fll_valid)

    aid = s32(c.aid_fw) if c.aid_en else 0
    ep = e_p if c.pll_en else 0
    ef = e_f if fll_valid else 0
    if hold:
        a_new, v_mid, fw_loop = st.a, st.v, 0
    elif c.ovr_carr:
        a_new = st.a
        fw_loop = sat(s32(c.carr_fw_host) - aid, 32)
        v_mid = fw_loop << 32
    else:
        t3 = coef_t(coefs[KP3], ep) if order3 else 0
        tf2 = coef_t(coefs[KF2], ef) if order3 else 0
        a_new = sat(st.a + t3 + tf2, 64)
        v_mid = sat(st.v + ((st.a + a_new) >> 1) + coef_t(coefs[KP2], ep)
                    + coef_t(coefs[KF1], ef) + (s32(c.aid_dfw) << 16), 64)
        w = sat(((st.v + v_mid) >> 1) + coef_t(coefs[KP1], ep), 64)
        fw_loop = w >> 32

    dd = d if c.dll_en else 0
    if hold:
        ci_new, code_corr = st.ci, 0
    else:
        ci_new = st.ci if c.ovr_code else sat(st.ci + coef_t(coefs[KD2], dd), 64)
        code_corr = sat(sat(ci_new + coef_t(coefs[KD1], dd), 64) >> 32, 32)

    lock_req = dict(chan=msg["chan"], gen=msg["gen"], first=int(msg["first"]),
                    overrun=hold, bs_en=c.bs_en, sc_en=c.sc_en, fl_en=c.fl_en,
                    cn0_en=c.cn0_en, sym_en=c.sym_en, i_p=i_p & MASK32, q_p=q_p & MASK32,
                    code_corr=code_corr & MASK32, sec_len=c.sec_len & 0x7F,
                    sec_code=c.sec_code, sec_idx=msg["tag_sec_idx"],
                    prof=pack_fields(PROF_LOCK_LAYOUT, prof.lock_fields()))
    if overrun:
        e_p_r, e_f_r, d_r = 0, 0, 0
    else:
        e_p_r, e_f_r, d_r = e_p, e_f, d
    return Pre(msg=msg, cfg=c, state=st, bank=bank, e_p=e_p_r, e_f=e_f_r, fll_valid=fll_valid,
               d=d_r, m_e=m_e, m_l=m_l, a_new=a_new, v_mid=v_mid, fw_loop=fw_loop,
               ci_new=ci_new, code_corr=code_corr, hold=hold, resume=resume, lock_req=lock_req,
               detail=dict(fll=fdet, e_p_raw=e_p, e_f_raw=e_f, d_raw=d))


LOCK_RSP_FIELDS = ["opt_lock", "pess_lock", "false_lock", "fl_corr", "bit_sync", "bit_pos",
                   "sec_sync", "sec_new", "sec_neg", "cn0_valid", "cn0", "sym_valid",
                   "sym_bit", "sym_soft"]


@dataclass
class Post:
    fw_next: int
    code_step_next: int
    wb: dict
    state: LoopState  # new loop state (None: not written)
    rec: dict
    beats: list


def post_lock(pre, rsp, num_fingers):
    """Join the lock response (dict of LOCK_RSP_FIELDS): FW_next, CODE_STEP_next, write-back,
    new loop state, record."""
    c, msg, st = pre.cfg, pre.msg, pre.state
    aid = s32(c.aid_fw) if c.aid_en else 0
    fl_corr = s32(rsp["fl_corr"]) if rsp["false_lock"] else 0
    acc = msg["acc"]
    if pre.hold:
        fw_next = s32(msg["car_fw"])
        code_step = msg["code_step"]
        new_state = None
        if pre.resume:
            new_state = LoopState(a=st.a, v=st.v, ci=st.ci, prev_i=acc[c.fsel_p][0],
                                  prev_q=acc[c.fsel_p][1], prev_valid=0)
    else:
        if c.ovr_carr:
            v_new = pre.v_mid
            fw_next = s32(c.carr_fw_host)
        else:
            v_new = sat(pre.v_mid + (fl_corr << 32), 64)
            fw_next = sat(pre.fw_loop + aid + fl_corr, 32)
        fd = fw_next - s32(c.if_fw)
        caid = (fd * c.car_aid) >> 28
        if c.ovr_code:
            code_step = c.code_step_host & MASK32
        else:
            code_step = min(max(c.code_step_nom + caid + pre.code_corr, 1), MASK32)
        new_state = LoopState(a=pre.a_new, v=v_new, ci=pre.ci_new, prev_i=acc[c.fsel_p][0],
                              prev_q=acc[c.fsel_p][1], prev_valid=1)
    sec_new = int(rsp["sec_new"]) if not pre.hold else 0
    wb = dict(chan=msg["chan"], gen=msg["gen"], car_fw=fw_next & MASK32, code_step=code_step,
              phase_flip=int(sec_new and rsp["sec_neg"]), sec_reset=sec_new,
              no_update=int(pre.hold and not pre.resume))
    sat_any = int(any((msg["sat"] >> f) & 1 for f in range(num_fingers)))
    rec = dict(chan=msg["chan"], gen=msg["gen"], band=msg["band"], epoch_cnt=msg["epoch_cnt"],
               tag_sidx=msg["tag_sidx"], tag_cp_idx=msg["tag_cp_idx"],
               tag_cp_frac=msg["tag_cp_frac"], tag_sec_idx=msg["tag_sec_idx"],
               bit_pos=rsp["bit_pos"], sym_soft=rsp["sym_soft"] & 0xFFFF,
               tag_car_phase=msg["tag_car_phase"], car_fw=msg["car_fw"] & MASK32,
               code_step=msg["code_step"], car_fw_next=fw_next & MASK32,
               code_step_next=code_step, e_p=pre.e_p & 0xFFFF, e_f=pre.e_f & 0xFFFF,
               d_dll=pre.d & 0x1FFFF, resume=pre.resume,
               code_corr=pre.code_corr & MASK32, car_loop=pre.fw_loop & MASK32,
               cn0=rsp["cn0"], overrun=int(msg["overrun"]), first=int(msg["first"]),
               fll_valid=pre.fll_valid, opt_lock=rsp["opt_lock"], pess_lock=rsp["pess_lock"],
               false_lock=rsp["false_lock"], bit_sync=rsp["bit_sync"],
               sec_sync=rsp["sec_sync"], cn0_valid=rsp["cn0_valid"],
               sym_valid=rsp["sym_valid"], sym_bit=rsp["sym_bit"], bank=pre.bank,
               ovr=int(bool(c.ovr_carr or c.ovr_code)), sat=sat_any, sec_neg=rsp["sec_neg"],
               cfg_err=int(msg["cfg_err"]),
               acc=[list(msg["acc"][f]) if f < num_fingers else [0, 0]
                    for f in range(MAX_FINGERS)])
    return Post(fw_next=fw_next, code_step_next=code_step, wb=wb, state=new_state, rec=rec,
                beats=record_beats(rec))


# ------------------------------------------------------------------------------------------
# Epoch record (formats chapter, Epoch record)
# ------------------------------------------------------------------------------------------
REC_TYPE_EPOCH = 0x01
REC_LAYOUT = [
    # beat 0
    [("type", 0, 8), ("len_m1", 8, 4), ("gen", 12, 4), ("chan", 16, 7), ("band", 24, 2),
     ("epoch_cnt", 32, 32), ("tag_sidx", 64, 48), ("tag_cp_idx", 112, 14)],
    # beat 1
    [("tag_cp_frac", 0, 32), ("tag_sec_idx", 32, 7), ("bit_pos", 39, 5), ("sym_soft", 44, 16),
     ("tag_car_phase", 64, 32), ("car_fw", 96, 32)],
    # beat 2
    [("code_step", 0, 32), ("car_fw_next", 32, 32), ("code_step_next", 64, 32),
     ("e_p", 96, 16), ("e_f", 112, 16)],
    # beat 3
    [("d_dll", 0, 17), ("resume", 17, 1), ("code_corr", 32, 32), ("car_loop", 64, 32),
     ("cn0", 96, 16), ("overrun", 112, 1), ("first", 113, 1), ("fll_valid", 114, 1),
     ("opt_lock", 115, 1), ("pess_lock", 116, 1), ("false_lock", 117, 1),
     ("bit_sync", 118, 1), ("sec_sync", 119, 1), ("cn0_valid", 120, 1), ("sym_valid", 121, 1),
     ("sym_bit", 122, 1), ("bank", 123, 1), ("ovr", 124, 1), ("sat", 125, 1),
     ("sec_neg", 126, 1), ("cfg_err", 127, 1)],
]


def record_beats(rec):
    vals = dict(rec, type=REC_TYPE_EPOCH, len_m1=REC_BEATS - 1)
    out = []
    for lay in REC_LAYOUT:
        v = 0
        for name, off, w in lay:
            x = int(vals[name])
            assert 0 <= x < (1 << w), f"record field {name} = {x}"
            v |= x << off
        out.append(v)
    for b in range(4):
        v = 0
        for k in range(2):
            i, q = rec["acc"][2 * b + k]
            v |= ((i & MASK32) | (q & MASK32) << 32) << (64 * k)
        out.append(v)
    return out


def unpack_record(beats):
    """Record beats to fields (for messages; the comparison is on whole beats)."""
    out = {}
    for b, lay in enumerate(REC_LAYOUT):
        for name, off, w in lay:
            out[name] = (beats[b] >> off) & ((1 << w) - 1)
    out["acc"] = []
    for b in range(4):
        for k in range(2):
            v = beats[4 + b] >> (64 * k)
            out["acc"].append([s32(v), s32(v >> 32)])
    return out


def record_diff(exp_beats, got_beats):
    """List of 'field exp != got' for every differing field (reserved bits included)."""
    e, g = unpack_record(exp_beats), unpack_record(got_beats)
    out = [f"{k} exp 0x{e[k]:x} got 0x{g[k]:x}" for k in e if k != "acc" and e[k] != g[k]]
    for f in range(MAX_FINGERS):
        if e["acc"][f] != g["acc"][f]:
            out.append(f"acc[{f}] exp {e['acc'][f]} got {g['acc'][f]}")
    used = {}
    for b, lay in enumerate(REC_LAYOUT):
        used[b] = sum(((1 << w) - 1) << off for _, off, w in lay)
        if (got_beats[b] & ~used[b]) & ((1 << 128) - 1):
            out.append(f"beat {b} reserved bits set: 0x{got_beats[b] & ~used[b]:x}")
    return out


# ------------------------------------------------------------------------------------------
# The engine over many messages (transaction level)
# ------------------------------------------------------------------------------------------
class TrkModel:
    """Per-channel loop state, the active profiles and the process of one message."""

    def __init__(self, num_chan, num_fingers):
        self.num_chan = num_chan
        self.num_fingers = num_fingers
        self.nprof = nprof(num_chan)
        self.state = [LoopState() for _ in range(num_chan)]
        self.prof = [Profile() for _ in range(self.nprof)]
        self.staging = [Profile() for _ in range(self.nprof)]

    def commit(self, p):
        self.prof[p] = self.staging[p].copy()

    def prof_index(self, c):
        """PROFILE selects profile PROFILE mod NPROF (loop-engine chapter, Clarifications)."""
        return c.profile % self.nprof

    def pre(self, msg, c, pess_lock, prof=None):
        p = prof if prof is not None else self.prof[self.prof_index(c)]
        return pre_lock(msg, c, self.state[msg["chan"]], p, pess_lock, self.num_fingers)

    def post(self, pre, rsp):
        res = post_lock(pre, rsp, self.num_fingers)
        if res.state is not None:
            self.state[pre.msg["chan"]] = res.state
        return res

    def pre2(self, msg, c, c2, pess_lock, prof=None, sec2_en=0):
        """pre() of a two-component channel (Trk2Cfg c2; sec2_en: SEC2_EN of the epoch)."""
        p = prof if prof is not None else self.prof[self.prof_index(c)]
        return pre_lock2(msg, c, c2, self.state[msg["chan"]], p, pess_lock, self.num_fingers,
                         sec2_en=sec2_en)

    def post2(self, pre, rsp, c2):
        res = post_lock2(pre, rsp, c2, self.num_fingers)
        if res.state is not None:
            self.state[pre.msg["chan"]] = res.state
        return res


def quiet_rsp():
    """A lock response with nothing to report."""
    return {k: 0 for k in LOCK_RSP_FIELDS}


# ------------------------------------------------------------------------------------------
# Coefficient design (formats chapter, Loop filters; Leon Huaca, Doppler-effect mitigation
# algorithm for GPS receivers on FPGA, sections 3.4.3 and 3.5)
# ------------------------------------------------------------------------------------------
def coef_of(g, scale):
    """(M, S) with M * 2^S = g * 2^scale, M in 16 bits signed, as precise as possible."""
    x = g * (1 << scale)
    if x == 0:
        return (0, 0)
    s = max(0, math.ceil(math.log2(abs(x))) - 14)
    m = int(round(x / (1 << s)))
    if abs(m) > 32767:
        s += 1
        m = int(round(x / (1 << s)))
    assert s <= 31 and abs(m) <= 32767, f"coefficient {g} out of range"
    return (m & 0xFFFF, s)


def design_bank(bn_pll, bn_fll, bn_dll, t_epoch, fs, order3, dll_gain=2.0):
    """Seven coefficients for PLL, FLL and DLL noise bandwidths (Hz), epoch length (s) and
    sample rate (Hz). Third order: PLL omega_0 = B_n / 0.7845, a3 = 1.1, b3 = 2.4, FLL
    omega_0f = B_n / 0.53, a2 = 1.414. Second order: PLL omega_0 = B_n / 0.53, a2 = 1.414,
    first-order FLL omega_0f = 4 B_n. dll_gain: dD/dtau of the discriminator (per chip)."""
    if order3:
        w0 = bn_pll / 0.7845
        kp1, kp2, kp3 = 2.4 * w0 / fs, 1.1 * w0 ** 2 * t_epoch / fs, w0 ** 3 * t_epoch ** 2 / fs
        wf = bn_fll / 0.53
        kf1, kf2 = 1.414 * wf / fs, wf ** 2 * t_epoch / fs
    else:
        w0 = bn_pll / 0.53
        kp1, kp2, kp3 = 1.414 * w0 / fs, w0 ** 2 * t_epoch / fs, 0.0
        wf = 4.0 * bn_fll
        kf1, kf2 = wf / fs, 0.0
    n = t_epoch * fs
    kd1 = 4.0 * bn_dll * t_epoch / (n * dll_gain)
    kd2 = 0.0
    return [coef_of(kp1, 48), coef_of(kp2, 48), coef_of(kp3, 48), coef_of(kf1, 48),
            coef_of(kf2, 48), coef_of(kd1, 49), coef_of(kd2, 49)]


# ------------------------------------------------------------------------------------------
# Closed-loop channel simulator
# ------------------------------------------------------------------------------------------
@dataclass
class SimSignal:
    """A received signal: carrier Doppler f_dopp (Hz) with rate (Hz/s), initial phase (turns),
    code phase error tau0 (chips, signal ahead of the replica), data bits, C/N0."""

    fs: float = 4.092e6
    f_carrier: float = 1575.42e6
    chip_rate: float = 1.023e6
    epoch_chips: int = 1023
    f_if: float = 0.0
    f_dopp: float = 0.0
    f_rate: float = 0.0
    rate_t0: float = 0.0  # the Doppler rate acts from this time (s) on
    phase0: float = 0.0
    tau0: float = 0.0
    amp: float = 2.0e5  # prompt sum magnitude at zero error
    cn0_dbhz: float = 45.0
    spacing: float = 0.5  # early and late offsets from the prompt (chips)
    bits: list = None  # data bit (+1 / -1) per epoch index; None: all +1
    sym_noise: bool = False  # noise taken with the data sign (data-insensitivity check)


class ChannelSim:
    """Produces the epoch-close message of each epoch from the signal and the NCO words the
    loop wrote back. The NCO is exact integer (CAR_PHASE, CAR_FW, code phase in 2^-32 chip);
    the signal is evaluated in floating point. Finger sums of one epoch are the sampled sums
    of the signal times the replica: a geometric series over the epoch for the carrier, the
    triangle correlation at the mean code error for each finger, Gaussian noise per sum."""

    def __init__(self, sig, chan, gen, car_fw, code_step, rng, num_fingers, fsel=(0, 1, 2),
                 sidx0=1000, car_phase=0, band=0):
        self.sig = sig
        self.chan, self.gen, self.band = chan, gen, band
        self.rng = rng
        self.num_fingers = num_fingers
        self.fsel = fsel
        self.car_fw = car_fw & MASK32
        self.code_step = code_step
        self.car_phase = car_phase & MASK32
        self.sidx = sidx0
        self.epoch = 0
        self.sig_phase = sig.phase0  # signal carrier phase at the epoch start (turns)
        self.nco_turns = car_phase / 2.0 ** 32  # unwrapped NCO phase (turns)
        self.tau = sig.tau0
        self.t = 0.0
        self.cp_frac = 0
        self.sec_idx = 0
        self.hist = []

    def sig_freq(self, t):
        """Signal carrier frequency in turns per sample at time t (s)."""
        s = self.sig
        return (s.f_if + s.f_dopp + s.f_rate * max(0.0, t - s.rate_t0)) / s.fs

    def next_close(self):
        s = self.sig
        step = self.code_step / 2.0 ** 32
        n = int(round(s.epoch_chips / step))
        fw = s32(self.car_fw) / 2.0 ** 32
        f0 = self.sig_freq(self.t)
        f1 = self.sig_freq(self.t + n / s.fs)
        df = 0.5 * (f0 + f1) - fw  # residual, turns per sample (mean over the epoch)
        err0 = self.sig_phase - self.nco_turns
        x = math.pi * df
        gain = n if abs(df) < 1e-12 else math.sin(x * n) / math.sin(x)
        mid = err0 + df * (n - 1) / 2.0
        bit = 1 if s.bits is None else s.bits[self.epoch % len(s.bits)]
        # code: signal code rate in chips per sample, with code Doppler
        f_mid = s.f_dopp + s.f_rate * max(0.0, self.t + n / (2 * s.fs) - s.rate_t0)
        code_rate = s.chip_rate / s.fs * (1.0 + f_mid / s.f_carrier)
        tau_mid = self.tau + (code_rate - step) * n / 2.0
        sigma = s.amp / math.sqrt(2.0 * 10 ** (s.cn0_dbhz / 10.0) * n / s.fs)
        amp = s.amp * gain / n
        offs = {self.fsel[0]: 0.0, self.fsel[1]: -s.spacing, self.fsel[2]: s.spacing}
        acc = []
        for f in range(MAX_FINGERS):
            if f < self.num_fingers:
                o = offs.get(f, 1.5 + 0.25 * f)
                r = max(0.0, 1.0 - abs(tau_mid + o))
                z = amp * r * complex(math.cos(2 * math.pi * mid), math.sin(2 * math.pi * mid))
                nz = complex(self.rng.normal(0, sigma), self.rng.normal(0, sigma))
                v = bit * (z + nz) if s.sym_noise else bit * z + nz
                acc.append([int(max(-(2 ** 31 - 1), min(2 ** 31 - 1, round(v.real)))),
                            int(max(-(2 ** 31 - 1), min(2 ** 31 - 1, round(v.imag))))])
            else:
                acc.append([0, 0])
        # boundary state
        self.sidx += n
        self.car_phase = (self.car_phase + n * self.car_fw) & MASK32
        self.nco_turns += n * fw
        self.sig_phase += n * 0.5 * (f0 + f1)
        self.tau += (code_rate - step) * n
        self.t += n / s.fs
        self.cp_frac = (self.cp_frac + n * self.code_step) & MASK32
        msg = dict(acc=acc, sat=0, tag_sidx=self.sidx, tag_cp_frac=self.cp_frac,
                   tag_cp_idx=0, tag_sec_idx=self.sec_idx, tag_car_phase=self.car_phase,
                   car_fw=self.car_fw, code_step=self.code_step, epoch_cnt=self.epoch,
                   chan=self.chan, gen=self.gen, band=self.band, first=int(self.epoch == 0),
                   resume=0, overrun=0, cfg_err=0)
        self.hist.append(dict(epoch=self.epoch, phase_err=mid, freq_err_hz=df * s.fs,
                              tau=tau_mid, bit=bit))
        return msg

    def apply_wb(self, wb, cfg):
        """NCO write-back rule: the new words act from the boundary sample on."""
        self.car_fw = (cfg.carr_fw_host if cfg.ovr_carr else wb["car_fw"]) & MASK32
        self.code_step = (cfg.code_step_host if cfg.ovr_code else wb["code_step"]) & MASK32
        if wb["phase_flip"]:
            self.car_phase = (self.car_phase + (1 << 31)) & MASK32
            self.nco_turns += 0.5
        if wb["sec_reset"]:
            self.sec_idx = 0
        self.epoch += 1


def fw_of_hz(f_hz, fs):
    """Carrier NCO word (2^-32 turn per sample) of a frequency in Hz."""
    return int(round(f_hz / fs * 2 ** 32))


def self_check():
    """Spot checks of the model against figures typed in the specification."""
    assert _ATAN[:3] == [8192, 4836, 2555]
    mag, ph = cordic_vec(0, 0)
    assert mag == 0 and ph == sgn(sum(_ATAN), 16)
    m, s = coef_of(2.4 * (10 / 0.7845) / 4.092e6, 48)
    assert abs(sgn(m, 16) * 2 ** s - 2.104e9) < 2e6, (m, s)
    assert 174309 == round(2 ** 28 / 1540) and 2334221 == round(2 ** 28 / 115)
    assert PROF_RESET[PROF_LOCK_K] == (43647 << 16) | 1619
    rng = np.random.default_rng(5)
    for _ in range(200):
        x, y = (int(v) for v in rng.integers(-(1 << 23), 1 << 23, size=2))
        if abs(x) + abs(y) < (1 << 20):
            continue
        _, ph = cordic_vec(x, y)
        ref = math.atan2(y, x) / (2 * math.pi) * 65536
        assert abs(((ph - ref + 32768) % 65536) - 32768) < 4, (x, y, ph, ref)


# ------------------------------------------------------------------------------------------
# Two-component channels (loop-engine chapter, section Two-component channels): PLL
# discriminator select (Costas, four-quadrant, automatic), the data prompt in the pilot's
# carrier frame (DROT), the non-coherent FLL and DLL combinations, the record TYPE 0x08.
# ------------------------------------------------------------------------------------------
PLL_COSTAS = 0
PLL_4Q = 1
PLL_AUTO = 2
REC_TYPE_EPOCH2 = 0x08
REC_BEATS2 = 9
ISSUE_TO_WB2 = 151  # the build's figure with two-component channels (not the RTL's today)
TRK_II2 = 9  # interval after a two-component issue


@dataclass
class Trk2Cfg:
    """Loop-engine fields of a two-component channel: LOOP_CTRL [30:27], DATA_FSEL, DROT,
    and the pilot's SEC_EN of lane beat 0 (for PLL_DISC = 2)."""

    pll_disc: int = PLL_COSTAS
    fll_src: int = 0
    dll_src: int = 0
    fsel_d: int = 5
    fsel_de: int = 6
    fsel_dl: int = 7
    drot: int = 0
    sec_en: int = 0
    comp2: int = 1  # COMP_MODE = 2; 0: only PLL_DISC acts (one-component channel)


def pll_4q(i_p, q_p):
    """Four-quadrant arctangent of the prompt: -32768 .. 32767, 2^-16 turn."""
    (xn, yn), _ = norm([i_p, q_p], 24)
    if xn == 0 and yn == 0:
        return 0
    return cordic_vec(xn, yn)[1]


def four_quadrant_used(c2):
    """PLL_DISC 1, or 2 with the pilot's secondary code wiped off (SEC_EN); 3 acts as 0."""
    return int(c2.pll_disc == PLL_4Q or (c2.pll_disc == PLL_AUTO and c2.sec_en))


def costas_or_4q(i_p, q_p, c2):
    return pll_4q(i_p, q_p) if four_quadrant_used(c2) else costas(i_p, q_p)


def rotate_data(i_d, q_d, drot):
    """The data prompt in the pilot's carrier frame: (I_D + j Q_D) turned back by DROT
    quarter turns. Exact: the sums are symmetric-saturated, so no negation overflows."""
    return [(i_d, q_d), (q_d, -i_d), (-i_d, -q_d), (-q_d, i_d)][drot & 3]


def cross_dot2(p_prev, p_cur, d_prev, d_cur, fold):
    """Non-coherent FLL combination: one norm_11 over both components' previous and current
    prompts, the pilot pair folded with FLL_FOLD, the data pair always, summed before the
    arctangent."""
    (a, b, c, d, e, f, g, h), _ = norm(list(p_prev) + list(p_cur) + list(d_prev)
                                       + list(d_cur), 11)
    cross_p, dot_p = a * d - c * b, a * c + b * d
    if fold and dot_p < 0:
        cross_p, dot_p = -cross_p, -dot_p
    cross_d, dot_d = e * h - g * f, e * g + f * h
    if dot_d < 0:
        cross_d, dot_d = -cross_d, -dot_d
    cross, dot = cross_p + cross_d, dot_p + dot_d
    assert abs(cross) <= 1 << 22 and abs(dot) <= 1 << 22
    (dn, cn), _ = norm([dot, cross], 24)
    e_f = 0 if (dn == 0 and cn == 0) else cordic_vec(dn, cn)[1]
    return e_f, dict(cross=cross, dot=dot, cross_p=cross_p, dot_p=dot_p, cross_d=cross_d,
                     dot_d=dot_d)


def dll2(e_p, l_p, e_d, l_d):
    """Non-coherent DLL combination: one norm_24 over the eight sums, envelopes of both
    components added, the DLL divider of the formats chapter."""
    (ie, qe, il, ql, je, re_, jl, rl), _ = norm(list(e_p) + list(l_p) + list(e_d)
                                                + list(l_d), 24)
    m_e = cordic_vec(ie, qe)[0] + cordic_vec(je, re_)[0]
    m_l = cordic_vec(il, ql)[0] + cordic_vec(jl, rl)[0]
    assert m_e < 1 << 26 and m_l < 1 << 26
    den = m_e + m_l
    d = 0 if den == 0 else div(m_e - m_l, den, 27, 27, 17, 15)
    return d, m_e, m_l


def disc2(msg, c, c2):
    """The disc argument of pre_lock for a two-component channel."""
    acc = msg["acc"]
    i_p, q_p = acc[c.fsel_p]

    def fn(st, fll_valid):
        e_p = costas_or_4q(i_p, q_p, c2)
        if c2.comp2 and c2.fll_src:
            fll = (cross_dot2((st.prev_i, st.prev_q), (i_p, q_p), (st.prev_di, st.prev_dq),
                              acc[c2.fsel_d], c.fll_fold) if fll_valid else (0, {}))
        else:
            fll = (cross_dot(st.prev_i, st.prev_q, i_p, q_p, c.fll_fold) if fll_valid
                   else (0, {}))
        if c2.comp2 and c2.dll_src:
            dl = dll2(acc[c.fsel_e], acc[c.fsel_l], acc[c2.fsel_de], acc[c2.fsel_dl])
        else:
            dl = dll(*acc[c.fsel_e], *acc[c.fsel_l])
        return e_p, fll, dl

    return fn


def pre_lock2(msg, c, c2, state, prof, pess_lock, num_fingers, sec2_en=0):
    """pre_lock of a two-component channel: the selected discriminators, the rotated data
    prompt, and the lock request with the data-component fields (lock chapter)."""
    pre = pre_lock(msg, c, state, prof, pess_lock, num_fingers, disc=disc2(msg, c, c2))
    i_d, q_d = msg["acc"][c2.fsel_d]
    dp_i, dp_q = rotate_data(i_d, q_d, c2.drot)
    pre.detail.update(dp_i=dp_i, dp_q=dp_q, pll_4q=four_quadrant_used(c2))
    if c2.comp2:
        pre.lock_req.update(comp2=1, i_d=dp_i & MASK32, sec2_en=int(sec2_en),
                            sec2_valid=int(msg.get("tag_sec2_valid", 0)),
                            tag_sec2_idx=int(msg.get("tag_sec2_idx", 0)) & 31,
                            tag_cp0=int(msg["tag_cp_idx"] == 0))
    return pre


REC_LAYOUT2_BEAT8 = [("dp_i", 0, 32), ("dp_q", 32, 32), ("tag_sec2_idx", 64, 5),
                     ("tag_sec2_valid", 69, 1), ("pll_4q", 70, 1), ("fll_src", 71, 1),
                     ("dll_src", 72, 1), ("drot", 73, 2), ("fsel_d", 75, 3)]


def post_lock2(pre, rsp, c2, num_fingers):
    """post_lock of a two-component channel: the previous data prompt in the new loop state
    and the 9-beat record of TYPE 0x08."""
    res = post_lock(pre, rsp, num_fingers)
    i_d, q_d = pre.msg["acc"][c2.fsel_d]
    if res.state is not None:
        res.state.prev_di, res.state.prev_dq = i_d, q_d
    rec = dict(res.rec, dp_i=pre.detail["dp_i"] & MASK32, dp_q=pre.detail["dp_q"] & MASK32,
               tag_sec2_idx=int(pre.msg.get("tag_sec2_idx", 0)) & 31,
               tag_sec2_valid=int(pre.msg.get("tag_sec2_valid", 0)),
               pll_4q=pre.detail["pll_4q"], fll_src=c2.fll_src, dll_src=c2.dll_src,
               drot=c2.drot, fsel_d=c2.fsel_d)
    res.rec = rec
    res.beats = record_beats2(rec)
    return res


def record_beats2(rec):
    """TYPE 0x08: beats 0 .. 7 as TYPE 0x01 (TYPE and LEN_M1 changed), beat 8 the data
    component (formats chapter, Two-component epoch record)."""
    beats = record_beats(rec)
    beats[0] = (beats[0] & ~0xFFF) | REC_TYPE_EPOCH2 | (REC_BEATS2 - 1) << 8
    v = 0
    for name, off, w in REC_LAYOUT2_BEAT8:
        x = int(rec[name])
        assert 0 <= x < (1 << w), f"record field {name} = {x}"
        v |= x << off
    return beats + [v]


def unpack_record2(beats):
    out = unpack_record(beats[:8])
    for name, off, w in REC_LAYOUT2_BEAT8:
        out[name] = (beats[8] >> off) & ((1 << w) - 1)
    out["dp_i"], out["dp_q"] = s32(out["dp_i"]), s32(out["dp_q"])
    return out


DISC_4Q_ERR_MAX = 4  # 2^-16 turn, sums of at least 2^12 (the self-check's bound)


def disc_4q_self_check(n=20000, seed=21):
    """Slow check of the four-quadrant discriminator against numpy's arctan2 over random
    32-bit prompt sums of every magnitude: the largest error, in 2^-16 turn, for sums of at
    least 2^12 and for all sums; and the Costas discriminator's half-plane fold against it.
    Returns (max error for |sums| >= 2^12, max error overall)."""
    rng = np.random.default_rng(seed)
    lim = (1 << 31) - 1
    mags = 2.0 ** rng.uniform(0, 31, size=n)
    ang = rng.uniform(-np.pi, np.pi, size=n)
    iq = np.stack([np.clip(np.round(mags * np.cos(ang)), -lim, lim),
                   np.clip(np.round(mags * np.sin(ang)), -lim, lim)], axis=1).astype(np.int64)
    ref = np.arctan2(iq[:, 1].astype(float), iq[:, 0].astype(float)) / (2 * np.pi) * 65536.0
    err_big, err_all = 0.0, 0.0
    for k in range(n):
        i, q = int(iq[k, 0]), int(iq[k, 1])
        got = pll_4q(i, q)
        assert -32768 <= got <= 32767
        if i == 0 and q == 0:
            assert got == 0
            continue
        e = abs(((got - ref[k] + 32768.0) % 65536.0) - 32768.0)
        err_all = max(err_all, e)
        if max(abs(i), abs(q)) >= 1 << 12:
            err_big = max(err_big, e)
            # Costas: the same angle folded into the right half-plane (a half turn off for
            # I < 0), within the CORDIC's error of each
            cst = costas(i, q)
            ref_c = ref[k] if i >= 0 else ((ref[k] + 65536.0) % 65536.0) - 32768.0
            e_c = abs(((cst - ref_c + 32768.0) % 65536.0) - 32768.0)
            assert e_c <= DISC_4Q_ERR_MAX, (i, q, cst, ref_c)
    return err_big, err_all
