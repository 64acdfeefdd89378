"""Correlator-lane model: sample levels, code wipe-off, pre-integration over the word, carrier
NCO with the 64-entry sin/cos table, mixing, rounding, saturating per-finger accumulators,
epoch rollover inside a word, slot processing, the epoch-close message and the context
write-back.

Written from the chapter "Numeric formats and record layouts" (sections Sample levels, Code
NCO, Lane accumulation) and the chapter "Correlator lane" (slot sequence, next sample index,
write-back, proposed shared types). The packers at the end give the bit layouts of the
proposed acg_lane_state_t, acg_lane_cfg_t, acg_epoch_close_t and the 128-bit RAM beats
(beat b holds bits [128 b + 127 : 128 b]).
"""

import math
from dataclasses import dataclass, field, replace

import numpy as np

from . import codegen as cg
from .smp import level_from_code

MASK32 = (1 << 32) - 1
ACC_MAX = (1 << 31) - 1
BEAT_W = 128
STATE_BEATS = 7
LANE_CFG_BEATS = 5
MAX_FINGERS = 8

# COS[0 .. 63] as typed in the formats chapter; checked against its formula in self_check().
COS_TAB = [
    127, 126, 123, 120, 115, 109, 102, 94, 85, 76, 65, 54, 43, 31, 19, 6,
    -6, -19, -31, -43, -54, -65, -76, -85, -94, -102, -109, -115, -120, -123, -126, -127,
    -127, -126, -123, -120, -115, -109, -102, -94, -85, -76, -65, -54, -43, -31, -19, -6,
    6, 19, 31, 43, 54, 65, 76, 85, 94, 102, 109, 115, 120, 123, 126, 127,
]
SIN_TAB = [COS_TAB[(k + 48) % 64] for k in range(64)]


def s32(x):
    """32-bit field to a signed value."""
    x &= MASK32
    return x - (1 << 32) if x >> 31 else x


def ssat32(x):
    return max(-ACC_MAX, min(ACC_MAX, x)), int(x > ACC_MAX or x < -ACC_MAX)


def rhu(x, s):
    return (x + (1 << (s - 1))) >> s


def self_check():
    for k in range(64):
        c = math.floor(127 * math.cos(2 * math.pi * (k + 0.5) / 64) + 0.5)
        s = math.floor(127 * math.sin(2 * math.pi * (k + 0.5) / 64) + 0.5)
        assert COS_TAB[k] == c and SIN_TAB[k] == s, f"sin/cos table entry {k}"
    assert max(abs(COS_TAB[k]) + abs(SIN_TAB[k]) for k in range(64)) == 179


@dataclass
class LaneState:
    """Dynamic context (acg_lane_state_t) with the code fields in a CodeState."""

    code: cg.CodeState = field(default_factory=cg.CodeState)
    next_sidx: int = 0
    car_phase: int = 0
    car_fw: int = 0  # 32-bit field, signed value
    gen: int = 0
    ep_start: int = 0
    init_pending: int = 1
    first: int = 1
    cfg_err: int = 0
    resume: int = 0  # first epoch after an idle gap (power chapter)
    epoch_cnt: int = 0
    chip_win: int = 0
    lfsr1: int = 0
    lfsr2: int = 0
    lfsr1_cnt: int = 0
    lfsr2_cnt: int = 0
    acc: list = field(default_factory=lambda: [[0, 0] for _ in range(MAX_FINGERS)])
    acc_sat: int = 0

    def copy(self):
        return replace(self, code=replace(self.code), acc=[list(a) for a in self.acc])


@dataclass
class LaneCfg:
    """Lane configuration (acg_lane_cfg_t)."""

    code: cg.CodeCfg = field(default_factory=cg.CodeCfg)
    band: int = 0
    epoch_samples: int = 0


def levels(codes, smp_bits):
    return [int(v) for v in level_from_code(np.asarray(codes), smp_bits)]


@dataclass
class WordAcc:
    si: list
    sq: list
    k: int
    vi: list
    vq: list
    cw: cg.WordOut


def lane_word(st, cfg, code, smp_i, smp_q, hw, cw=None):
    """One lane word of L samples (component codes smp_i[n], smp_q[n]) applied to the state
    st in place: accumulators, SAT flags, carrier phase and code state. Returns a WordAcc with
    the intermediate values. hw = dict(lane_smp, num_fingers, smp_bits). cw: the code
    generator's word when already formed (two-component channels, lane_word2)."""
    L = hw["lane_smp"]
    F = hw["num_fingers"]
    if cw is None:
        cw = cg.word(cfg.code, st.code, L, code, F)
    xi = levels(smp_i, hw["smp_bits"])
    xq = levels(smp_q, hw["smp_bits"])
    fw = s32(st.car_fw)
    pc = (2 * st.car_phase + (L - 1) * fw) % (1 << 33)
    k = pc >> 27
    si, sq, vi, vq = [], [], [], []
    for f in range(F):
        a = sum(cw.mask[n] * xi[n] * int(cw.rep[f][n]) for n in range(L))
        b = sum(cw.mask[n] * xq[n] * int(cw.rep[f][n]) for n in range(L))
        mi = a * COS_TAB[k] + b * SIN_TAB[k]
        mq = b * COS_TAB[k] - a * SIN_TAB[k]
        v_i, v_q = rhu(mi, 7), rhu(mq, 7)
        acc_i, sat_i = ssat32(st.acc[f][0] + v_i)
        acc_q, sat_q = ssat32(st.acc[f][1] + v_q)
        st.acc[f] = [acc_i, acc_q]
        if sat_i or sat_q:
            st.acc_sat |= 1 << f
        si.append(a)
        sq.append(b)
        vi.append(v_i)
        vq.append(v_q)
    st.car_phase = (st.car_phase + cw.bpos * fw) % (1 << 32)
    st.code = cw.state
    return WordAcc(si=si, sq=sq, k=k, vi=vi, vq=vq, cw=cw)


@dataclass
class SlotResult:
    words_in: int  # buffer words that entered stage 1 (the last one included)
    lane_words: int  # lane words accumulated
    next_sidx: int
    closed: int
    overrun: int
    close_msg: dict  # epoch-close fields, or None
    wb: LaneState  # state written back
    boundary_pos: int  # r - 1 within the lane word of the boundary (or -1)


def context_fields(cfg, st, code, lfsr_st=None):
    """Fill the generator's window and LFSR fields of st from its CP_IDX (spec definition)."""
    f = cg.code_context(cfg.code, st.code.cp_idx, code, lfsr_st)
    st.chip_win = f["chip_win"]
    st.lfsr1, st.lfsr2 = f["lfsr1"], f["lfsr2"]
    st.lfsr1_cnt, st.lfsr2_cnt = f["lfsr1_cnt"], f["lfsr2_cnt"]


def run_slot(st0, cfg, code, words, start, chan, hw, lfsr_st=None, word_fn=None):
    """One NORMAL slot: 'words' is the list of buffer words (each a list of 8 (i_code,
    q_code) pairs, or None for an overrun word) from sample 'start'. Returns a SlotResult
    with the close message (if an epoch closed) and the write-back state. word_fn(st, smp_i,
    smp_q) replaces lane_word for a two-component slot (run_slot2)."""
    L = hw["lane_smp"]
    st = st0.copy()
    st.init_pending = 0
    st.cfg_err = st0.cfg_err | cfg.code.cfg_err(hw["num_fingers"])
    processed = 0
    closed = overrun = 0
    words_in = 0
    lane_words = 0
    bpos = -1
    for wd in words:
        words_in += 1
        if wd is None:
            overrun = 1
            break
        for half in range(8 // L):
            smp = wd[half * L:(half + 1) * L]
            si_, sq_ = [s[0] for s in smp], [s[1] for s in smp]
            if word_fn is None:
                wa = lane_word(st, cfg, code, si_, sq_, hw)
            else:
                wa = word_fn(st, si_, sq_)
            lane_words += 1
            processed += wa.cw.bpos
            if wa.cw.close:
                closed = 1
                bpos = wa.cw.bpos - 1
                break
        if closed:
            break
    st.next_sidx = start + processed
    msg = None
    if closed or overrun:
        msg = dict(acc=[list(a) for a in st.acc], sat=st.acc_sat, tag_sidx=st.next_sidx,
                   tag_cp_frac=st.code.cp_frac, tag_cp_idx=st.code.cp_idx,
                   tag_sec_idx=st.code.sec_idx, tag_car_phase=st.car_phase,
                   car_fw=st.car_fw & MASK32, code_step=st.code.code_step,
                   epoch_cnt=st.epoch_cnt, chan=chan, gen=st.gen, band=cfg.band,
                   first=st.first, resume=st.resume, overrun=overrun, cfg_err=st.cfg_err)
    wb = st.copy()
    if overrun and lane_words == 0:
        # No word entered (an OVERRUN grant, or an overrun word first): the write-back
        # carries the loaded code state and INIT_PENDING (lane chapter, clarifications).
        wb.init_pending = st0.init_pending
        wb.chip_win = st0.chip_win
        wb.lfsr1, wb.lfsr2 = st0.lfsr1, st0.lfsr2
        wb.lfsr1_cnt, wb.lfsr2_cnt = st0.lfsr1_cnt, st0.lfsr2_cnt
    else:
        context_fields(cfg, wb, code, lfsr_st)
    if closed or overrun:
        wb.acc = [[0, 0] for _ in range(MAX_FINGERS)]
        wb.acc_sat = 0
        wb.epoch_cnt = (st.epoch_cnt + 1) & MASK32
        wb.ep_start = 1
        wb.first = 0
        wb.resume = 0
    return SlotResult(words_in=words_in, lane_words=lane_words, next_sidx=st.next_sidx,
                      closed=closed, overrun=overrun, close_msg=msg, wb=wb,
                      boundary_pos=bpos)


# ------------------------------------------------------------------------------------------
# Bit layouts (proposed shared types of the lane chapter; first declared field is the MSB).
# Each layout lists (name, width) from the least significant bit up.
# ------------------------------------------------------------------------------------------
STATE_LAYOUT = [
    ("next_sidx", 48), ("car_phase", 32), ("car_fw", 32), ("gen", 4), ("ep_start", 1),
    ("init_pending", 1), ("first", 1), ("cfg_err", 1), ("resume", 1), ("rsvd0", 7),
    ("cp_frac", 32), ("code_step", 32), ("cp_idx", 14), ("sec_idx", 7), ("ep_chip", 18),
    ("rsvd1", 25),
    ("epoch_cnt", 32), ("chip_win", 32), ("lfsr1", 14), ("lfsr2", 14), ("lfsr1_cnt", 14),
    ("lfsr2_cnt", 14), ("acc_sat", 8),
    ("acc", 512),
]
STATE_W = 896

CFG_LAYOUT = [
    ("band", 2), ("code_src", 1), ("boc_en", 1), ("sec_en", 1), ("spacing", 3),
    ("mem_slot", 6), ("sec_len", 7), ("code_len", 14), ("epoch_chips", 18),
    ("epoch_samples", 24), ("rsvd0", 51),
    ("sec_code", 128),
    ("l1_fb", 14), ("l1_out", 14), ("l1_init", 14), ("l1_short", 14),
    ("l2_fb", 14), ("l2_out", 14), ("l2_init", 14), ("l2_short", 14), ("rsvd1", 16),
    ("finger", 224), ("rsvd2", 32),
]
CFG_W = 640

CLOSE_LAYOUT = [
    ("cfg_err", 1), ("overrun", 1), ("resume", 1), ("first", 1), ("band", 2), ("gen", 4),
    ("chan", 7),
    ("epoch_cnt", 32), ("code_step", 32), ("car_fw", 32), ("tag_car_phase", 32),
    ("tag_sec_idx", 7), ("tag_cp_idx", 14), ("tag_cp_frac", 32), ("tag_sidx", 48),
    ("sat", 8), ("acc", 512),
]
CLOSE_W = 766


def _pack(layout, vals):
    v = 0
    off = 0
    for name, w in layout:
        x = int(vals.get(name, 0))
        assert 0 <= x < (1 << w), f"{name} = {x} does not fit {w} bits"
        v |= x << off
        off += w
    return v


def _unpack(layout, v):
    out = {}
    off = 0
    for name, w in layout:
        out[name] = (v >> off) & ((1 << w) - 1)
        off += w
    return out


def pack_acc(acc):
    v = 0
    for f in range(MAX_FINGERS):
        for c in range(2):
            v |= (acc[f][c] & MASK32) << (32 * (2 * f + c))
    return v


def unpack_acc(v):
    return [[s32(v >> (32 * (2 * f + c))) for c in range(2)] for f in range(MAX_FINGERS)]


def state_dict(st):
    return dict(next_sidx=st.next_sidx, car_phase=st.car_phase, car_fw=st.car_fw & MASK32,
                gen=st.gen, ep_start=st.ep_start, init_pending=st.init_pending,
                first=st.first, cfg_err=st.cfg_err, resume=st.resume,
                cp_frac=st.code.cp_frac,
                code_step=st.code.code_step, cp_idx=st.code.cp_idx, sec_idx=st.code.sec_idx,
                ep_chip=st.code.ep_chip, epoch_cnt=st.epoch_cnt, chip_win=st.chip_win,
                lfsr1=st.lfsr1, lfsr2=st.lfsr2, lfsr1_cnt=st.lfsr1_cnt,
                lfsr2_cnt=st.lfsr2_cnt, acc_sat=st.acc_sat, acc=pack_acc(st.acc))


def pack_state(st):
    return _pack(STATE_LAYOUT, state_dict(st))


def unpack_state(v):
    d = _unpack(STATE_LAYOUT, v)
    d["acc"] = unpack_acc(d["acc"])
    return d


def pack_finger(taps):
    v = 0
    for t, (pos, w) in enumerate(list(taps) + [(0, 0)] * (4 - len(taps))):
        v |= ((w & 7) << 4 | (pos & 15)) << (7 * t)
    return v


def pack_cfg(cfg):
    c = cfg.code
    fingers = 0
    for f in range(MAX_FINGERS):
        fingers |= pack_finger(c.finger_taps(f)) << (28 * f)
    return _pack(CFG_LAYOUT, dict(
        band=cfg.band, code_src=c.code_src, boc_en=c.boc_en, sec_en=c.sec_en,
        spacing=c.spacing, mem_slot=c.mem_slot, sec_len=c.sec_len, code_len=c.code_len,
        epoch_chips=c.epoch_chips, epoch_samples=cfg.epoch_samples, sec_code=c.sec_code,
        l1_fb=c.l1_fb, l1_out=c.l1_out, l1_init=c.l1_init, l1_short=c.l1_short,
        l2_fb=c.l2_fb, l2_out=c.l2_out, l2_init=c.l2_init, l2_short=c.l2_short,
        finger=fingers))


def unpack_close(v):
    d = _unpack(CLOSE_LAYOUT, v)
    d["acc"] = unpack_acc(d["acc"])
    return d


def beats(value, n):
    return [(value >> (BEAT_W * b)) & ((1 << BEAT_W) - 1) for b in range(n)]


def from_beats(bs):
    v = 0
    for b, x in enumerate(bs):
        v |= x << (BEAT_W * b)
    return v


# Fields of the write-back and the close message compared by the tests; the window and LFSR
# fields only for the dual-LFSR source (their content for a memory code is not specified).
WB_FIELDS = ["next_sidx", "car_phase", "car_fw", "gen", "ep_start", "init_pending", "first",
             "cfg_err", "resume", "cp_frac", "code_step", "cp_idx", "sec_idx", "ep_chip",
             "epoch_cnt", "chip_win", "acc_sat", "acc"]
WB_LFSR_FIELDS = ["lfsr1", "lfsr2", "lfsr1_cnt", "lfsr2_cnt"]
CLOSE_FIELDS = ["acc", "sat", "tag_sidx", "tag_cp_frac", "tag_cp_idx", "tag_sec_idx",
                "tag_car_phase", "car_fw", "code_step", "epoch_cnt", "chan", "gen", "band",
                "first", "resume", "overrun", "cfg_err"]


def compare(exp, got, fields, num_fingers):
    """List of 'field: expected != got' strings (accumulators of the used fingers only, and
    unused fingers expected 0)."""
    out = []
    for name in fields:
        e, g = exp[name], got[name]
        if name == "acc":
            for f in range(MAX_FINGERS):
                ef = e[f] if f < num_fingers else [0, 0]
                if list(ef) != list(g[f]):
                    out.append(f"acc[{f}] exp {ef} got {g[f]}")
        elif int(e) != int(g):
            out.append(f"{name} exp 0x{int(e):x} got 0x{int(g):x}")
    return out


# ------------------------------------------------------------------------------------------
# Two-component channels (lane chapter, section Two-component channels): both replica
# streams formed per word (codegen.word2), each finger on its component (FCOMP), the second
# code's state (acg_lane_state2_t) beside the state, TAG_SEC2_IDX and TAG_SEC2_VALID in the
# epoch-close message, 8 write-back beats.
# ------------------------------------------------------------------------------------------
STATE_BEATS_DUAL = 8


def lane_word2(st, st2, cfg, c2, code, code2, smp_i, smp_q, hw):
    """One lane word of a two-component channel: st (LaneState) and st2 (codegen.Code2State)
    updated in place."""
    cw = cg.word2(cfg.code, c2, st.code, st2, hw["lane_smp"], code, code2, hw["num_fingers"])
    wa = lane_word(st, cfg, code, smp_i, smp_q, hw, cw=cw)
    st2.sec2_idx = cw.sec2_idx
    return wa


def context2_fields(cfg, c2, st, st2, code2, lfsr_st2=None):
    """Fill the D window and LFSR fields of st2 from the shared CP_IDX."""
    f = cg.code2_context(cfg.code, c2, st.code.cp_idx, code2, lfsr_st2)
    for k, v in f.items():
        setattr(st2, k, v)


def run_slot2(st0, st20, cfg, c2, code, code2, words, start, chan, hw):
    """One NORMAL slot of a two-component channel. Returns (SlotResult, state2 written back);
    the close message has tag_sec2_idx and tag_sec2_valid besides the fields of run_slot."""
    st2 = replace(st20)

    def fn(st, si_, sq_):
        return lane_word2(st, st2, cfg, c2, code, code2, si_, sq_, hw)

    res = run_slot(st0, cfg, code, words, start, chan, hw, word_fn=fn)
    if res.close_msg is not None:
        res.close_msg["tag_sec2_idx"] = st2.sec2_idx
        res.close_msg["tag_sec2_valid"] = st2.sec2_valid
    wb2 = replace(st2)
    context2_fields(cfg, c2, res.wb, wb2, code2)
    return res, wb2


def apply_sec_reset2(st2, c2):
    """The write-back's sec_reset on a two-component channel: SEC2_IDX = SEC2_OFS and
    SEC2_VALID = 1 at the epoch start (code generator chapter, Secondary phase of D)."""
    st2.sec2_idx = c2.sec2_ofs
    st2.sec2_valid = 1


# Word layouts of the register chapter, section Two-component channels (least significant
# field first).
CFG0_DUAL_LAYOUT = [("sec2_code", 32), ("sec2_len", 5), ("sec2_ofs", 5), ("sec2_en", 1),
                    ("boc2_en", 1), ("code2_src", 1), ("comp_mode", 2), ("drot", 2),
                    ("rsvd", 2)]  # lane beat 0 [127:77]
CFG0_DUAL_LSB = 77
CFG4_FCOMP_LSB = 96  # lane beat 4 [103:96]
CFG2_LAYOUT = [("l1b_fb", 14), ("l1b_out", 14), ("l1b_init", 14), ("l1b_short", 14),
               ("l2b_fb", 14), ("l2b_out", 14), ("l2b_init", 14), ("l2b_short", 14),
               ("mem_slot2", 6), ("fsel_d", 3), ("fsel_de", 3), ("fsel_dl", 3), ("rsvd", 1)]
STATE2_LAYOUT = [("chip_win2", 32), ("lfsr1b", 14), ("lfsr2b", 14), ("lfsr1b_cnt", 14),
                 ("lfsr2b_cnt", 14), ("sec2_idx", 5), ("sec2_valid", 1), ("rsvd", 34)]


def pack_cfg_dual(cfg, c2):
    """acg_lane_cfg_t of a two-component channel: pack_cfg with the D fields in the reserved
    top of beat 0 and FCOMP in beat 4."""
    v = pack_cfg(cfg)
    fields = {k: getattr(c2, k) for k, _ in CFG0_DUAL_LAYOUT if k != "rsvd"}
    v |= _pack(CFG0_DUAL_LAYOUT, fields) << CFG0_DUAL_LSB
    v |= (c2.fcomp & 0xFF) << (4 * BEAT_W + CFG4_FCOMP_LSB)
    return v


def pack_comp2_cfg(c2, fsel):
    """acg_comp2_cfg_t (configuration word 7): the L1B, L2B fields, MEM_SLOT2 and the data
    finger selects fsel = dict(d, de, dl)."""
    vals = {k: getattr(c2, k) for k, _ in CFG2_LAYOUT[:9]}
    vals.update(fsel_d=fsel["d"], fsel_de=fsel["de"], fsel_dl=fsel["dl"])
    return _pack(CFG2_LAYOUT, vals)


def pack_state2(st2):
    """acg_lane_state2_t (state word 7)."""
    return _pack(STATE2_LAYOUT, {k: getattr(st2, k) for k, _ in STATE2_LAYOUT if k != "rsvd"})


def unpack_state2(v):
    f = _unpack(STATE2_LAYOUT, v)
    f.pop("rsvd")
    return cg.Code2State(**f)


# Channel-window registers of the two-component fields (register chapter, section
# Two-component channels): (field, lsb, width).
COMP_CFG_REG = [("comp_mode", 0, 2), ("code2_src", 2, 1), ("boc2_en", 3, 1), ("sec2_en", 4, 1),
                ("sec2_len", 5, 5), ("sec2_ofs", 10, 5), ("drot", 15, 2), ("mem_slot2", 17, 6),
                ("fcomp", 23, 8)]
DATA_FSEL_REG = [("d", 0, 3), ("de", 3, 3), ("dl", 6, 3)]


def comp_cfg_word(c2):
    """COMP_CFG (channel window 0x0B0) of a Code2Cfg."""
    v = 0
    for name, lsb, w in COMP_CFG_REG:
        x = getattr(c2, name)
        assert 0 <= x < (1 << w), f"{name} = {x}"
        v |= x << lsb
    return v


def data_fsel_word(fsel):
    """DATA_FSEL (channel window 0x0B8) of fsel = dict(d, de, dl)."""
    return sum(fsel[k] << lsb for k, lsb, _ in DATA_FSEL_REG)
