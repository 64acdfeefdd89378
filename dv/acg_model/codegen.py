"""Code-generator model: code NCO, dual-LFSR and memory primary codes, replica delay line,
BOC(1,1) subcarrier, secondary code and finger-function combiner.

Written from the chapter "Numeric formats and record layouts" (sections Code NCO, Primary
code chips, Replica delay line, Finger functions) and the chapter "Code generator" (window
convention, context fields). All arithmetic is exact integer arithmetic.

The model works on one lane word of L samples at a time (word()), which returns the replica
value R[f][n] of every finger at every sample, the epoch mask, the boundary position r and the
code state after the word. primary_code() gives the whole primary code of a configuration;
code_context() gives the generator's context fields (32-chip window, LFSR states and
short-cycle counters at the generator head) that the specification defines for a prompt chip
index, as the lane writes them back.
"""

from dataclasses import dataclass, field, replace

import numpy as np

MASK32 = (1 << 32) - 1
LFSR_BITS = 14
LFSR_MASK = (1 << LFSR_BITS) - 1
NUM_POS = 16  # delay-line positions; position 8 is the prompt
PROMPT_POS = 8
WIN_CHIPS = 32  # window W[0 .. 31] = chips (P - 8 + j) mod CODE_LEN
WIN_HEAD = 24  # the generator's head is chip (P + 24) mod CODE_LEN

# Finger tap weights (3-bit codes); others are reserved, act as 0 and set CFG_ERR.
WEIGHTS = {0b000: 0, 0b001: 1, 0b010: 2, 0b111: -1, 0b110: -2}
W_CODE = {0: 0b000, 1: 0b001, 2: 0b010, -1: 0b111, -2: 0b110}


def stage_mask(stages):
    """Stage numbers (1 .. 14) to a 14-bit field (bit j - 1 stands for stage j)."""
    m = 0
    for s in stages:
        assert 1 <= s <= LFSR_BITS, f"stage {s} outside 1 .. 14"
        m |= 1 << (s - 1)
    return m


def state_field(bits):
    """Initial state as a list of 0/1, element k for stage k + 1, to a 14-bit field."""
    m = 0
    for k, b in enumerate(bits):
        m |= (int(b) & 1) << k
    return m


def parity(x):
    return bin(x).count("1") & 1


def lfsr_shift(state, fb):
    """One Fibonacci shift: stage 1 takes the XOR of the FB stages, stage j takes stage j-1."""
    return ((state << 1) | parity(state & fb)) & LFSR_MASK


def tap(pos, weight):
    """One finger tap (position 0 .. 15, weight in -2 .. 2 or a raw 3-bit code via raw=)."""
    return (pos, W_CODE[weight])


# Finger functions of the correlator thesis (Eerola, section 4.2.4, Table 9) as taps.
def strobe_taps(kind, d=1):
    if kind == "prompt":
        return [tap(8, 1)]
    if kind == "early":
        return [tap(8 - d, 1)]
    if kind == "late":
        return [tap(8 + d, 1)]
    if kind == "simple":
        return [tap(7, 1), tap(9, -1)]
    if kind == "bipolar":
        return [tap(6, 1), tap(7, -2), tap(9, 2), tap(10, -1)]
    if kind == "asym":
        return [tap(6, 1), tap(7, -2), tap(10, 2), tap(12, -1)]
    raise ValueError(kind)


@dataclass
class CodeCfg:
    """Code fields of the lane configuration (acg_lane_cfg_t)."""

    code_len: int = 1023
    epoch_chips: int = 1023
    sec_len: int = 0  # 0 means 128
    sec_en: int = 0
    sec_code: int = 0  # 128 bits, chip k at bit k
    boc_en: int = 0
    spacing: int = 0  # Delta = 2^-spacing chip; 5 .. 7 act as 4
    code_src: int = 0  # 0 dual LFSR, 1 memory code
    mem_slot: int = 0
    l1_fb: int = 0
    l1_out: int = 0
    l1_init: int = 0
    l1_short: int = 0
    l2_fb: int = 0
    l2_out: int = 0
    l2_init: int = 0
    l2_short: int = 0
    # fingers[f] = list of up to four (pos, weight code) taps; missing taps are unused.
    fingers: list = field(default_factory=list)

    def sec_length(self):
        return 128 if self.sec_len == 0 else self.sec_len

    def spacing_eff(self):
        return min(self.spacing, 4)

    def finger_taps(self, f):
        taps = list(self.fingers[f]) if f < len(self.fingers) else []
        taps += [(0, 0)] * (4 - len(taps))
        return taps[:4]

    def cfg_err(self, num_fingers):
        """A reserved weight configured in one of the first num_fingers fingers."""
        for f in range(num_fingers):
            for _, w in self.finger_taps(f):
                if w not in WEIGHTS:
                    return 1
        return 0


@dataclass
class CodeState:
    """Code NCO fields of the dynamic context (acg_lane_state_t)."""

    cp_frac: int = 0
    cp_idx: int = 0
    sec_idx: int = 0
    ep_chip: int = 0
    code_step: int = 0x4000_0000


def lfsr_states(cfg, count):
    """States S_1(i), S_2(i) for i = 0 .. count - 1 (i below CODE_LEN), per the formula
    S_k(i) = shift^(i mod SHORT_k)(INIT_k), or shift^i(INIT_k) for SHORT_k = 0."""
    regs = [(cfg.l1_fb, cfg.l1_init, cfg.l1_short), (cfg.l2_fb, cfg.l2_init, cfg.l2_short)]
    out = np.zeros((2, count), dtype=np.int64)
    for k, (fb, init, short) in enumerate(regs):
        s = init & LFSR_MASK
        run = 0
        for i in range(count):
            if short and run == short:
                s = init & LFSR_MASK
                run = 0
            out[k, i] = s
            s = lfsr_shift(s, fb)
            run += 1
    return out


def primary_code(cfg, mem=None):
    """Primary code p[0 .. CODE_LEN - 1] (0 = +1, 1 = -1) of a configuration. mem maps a
    memory-code slot to an array of its code_chips chips."""
    n = cfg.code_len
    if cfg.code_src == 1:
        chips = np.asarray(mem[cfg.mem_slot], dtype=np.int8)
        return chips[:n].copy()
    st = lfsr_states(cfg, n)
    p = np.zeros(n, dtype=np.int8)
    for i in range(n):
        p[i] = parity(int(st[0, i]) & cfg.l1_out) ^ parity(int(st[1, i]) & cfg.l2_out)
    return p


def code_context(cfg, cp_idx, code, lfsr_st=None):
    """Generator context fields for prompt chip index cp_idx: dict with chip_win (W[j] = chip
    (P - 8 + j) mod CODE_LEN at bit j), lfsr1, lfsr2 (register states at the head, chip
    (P + 24) mod CODE_LEN) and lfsr1_cnt, lfsr2_cnt (chips since the register's last restart:
    head mod SHORT, or the head index for SHORT = 0). The LFSR fields are those of the dual-LFSR
    source; lfsr_st is lfsr_states(cfg, CODE_LEN) when already computed."""
    n = cfg.code_len
    win = 0
    for j in range(WIN_CHIPS):
        win |= int(code[(cp_idx - 8 + j) % n]) << j
    head = (cp_idx + WIN_HEAD) % n
    if lfsr_st is None:
        lfsr_st = lfsr_states(cfg, n)
    c1 = head % cfg.l1_short if cfg.l1_short else head
    c2 = head % cfg.l2_short if cfg.l2_short else head
    return dict(chip_win=win, lfsr1=int(lfsr_st[0, head]), lfsr2=int(lfsr_st[1, head]),
                lfsr1_cnt=c1, lfsr2_cnt=c2)


@dataclass
class WordOut:
    rep: np.ndarray  # [F][L] finger values R[f][n], -8 .. 8
    pos: np.ndarray  # [16][L] position chips r[k][n] (0 = +1, 1 = -1)
    mask: list  # [L] 1 for a sample of the current epoch
    close: int  # the word is the epoch's boundary word
    bpos: int  # r (1 .. L) for a boundary word, else L
    c: list  # [L + 1] whole-chip advance c[n]
    state: CodeState  # code state after the word (after r samples for a boundary word)
    wrap: int  # CP_IDX wrapped past CODE_LEN within the advance


def word(cfg, st, lane_smp, code, num_fingers):
    """One lane word: replicas of every finger at every sample, epoch mask and boundary, and
    the code state after the word (formats chapter, sections Code NCO to Finger functions)."""
    L = lane_smp
    n_len = cfg.code_len
    step = st.code_step
    a = [st.cp_frac + n * step for n in range(L + 1)]
    c = [x >> 32 for x in a]
    frac = [x & MASK32 for x in a]
    r = None
    for n in range(1, L + 1):
        if st.ep_chip + c[n] >= cfg.epoch_chips:
            r = n
            break
    close = r is not None
    m = r if close else L
    mask = [1 if (n < m) else 0 for n in range(L)]
    sp = cfg.spacing_eff()
    slen = cfg.sec_length()
    pos = np.zeros((NUM_POS, L), dtype=np.int8)
    for n in range(L):
        s_n = st.sec_idx
        if st.cp_idx + c[n] >= n_len:
            s_n = 0 if st.sec_idx + 1 == slen else st.sec_idx + 1
        sec = (cfg.sec_code >> s_n) & 1 if cfg.sec_en else 0
        for k in range(NUM_POS):
            b = frac[n] + (PROMPT_POS - k) * (1 << (32 - sp))
            o = b >> 32
            h = (b >> 31) & 1
            i = (st.cp_idx + c[n] + o) % n_len
            boc = h if cfg.boc_en else 0
            pos[k, n] = int(code[i]) ^ sec ^ boc
    rep = np.zeros((num_fingers, L), dtype=np.int64)
    for f in range(num_fingers):
        for p_k, w in cfg.finger_taps(f):
            wv = WEIGHTS.get(w, 0)
            if wv:
                rep[f] += wv * (1 - 2 * pos[p_k].astype(np.int64))
    a_m = st.cp_frac + m * step
    c_m = a_m >> 32
    wrap = int(st.cp_idx + c_m >= n_len)
    cp_idx = st.cp_idx + c_m - n_len if wrap else st.cp_idx + c_m
    sec_idx = st.sec_idx
    if wrap:
        sec_idx = 0 if st.sec_idx + 1 == slen else st.sec_idx + 1
    new = replace(st, cp_frac=a_m & MASK32, cp_idx=cp_idx, sec_idx=sec_idx,
                  ep_chip=0 if close else st.ep_chip + c_m)
    return WordOut(rep=rep, pos=pos, mask=mask, close=int(close), bpos=m, c=c, state=new,
                   wrap=wrap)



# ------------------------------------------------------------------------------------------
# Two-component channels (code generator chapter, section Two-component channels): the data
# component D beside the pilot P (the CodeCfg fields above). Both share the code NCO,
# CODE_LEN, EPOCH_CHIPS and SPACING; D has its own primary code (LFSR pair L1B, L2B or
# memory slot MEM_SLOT2), secondary code (SEC2_CODE, SEC2_LEN, 0 means 32), secondary index
# SEC2_IDX with its valid flag, and BOC2_EN. FCOMP bit f puts finger f on D.
# ------------------------------------------------------------------------------------------
COMP_ONE = 0
COMP_PD = 2
SEC2_LEN_MAX = 32


@dataclass
class Code2Cfg:
    """Data-component fields of a two-component channel's configuration."""

    comp_mode: int = COMP_PD
    code2_src: int = 0  # 0 dual LFSR (L1B, L2B), 1 memory code
    mem_slot2: int = 0
    boc2_en: int = 0
    sec2_en: int = 0
    sec2_len: int = 0  # 0 means 32
    sec2_code: int = 0  # 32 bits, chip k at bit k
    sec2_ofs: int = 0
    drot: int = 0  # D carrier ahead of P, quarter turns
    fcomp: int = 0  # bit f: finger f on D
    l1b_fb: int = 0
    l1b_out: int = 0
    l1b_init: int = 0
    l1b_short: int = 0
    l2b_fb: int = 0
    l2b_out: int = 0
    l2b_init: int = 0
    l2b_short: int = 0

    def sec2_length(self):
        return SEC2_LEN_MAX if self.sec2_len == 0 else self.sec2_len

    def as_code_cfg(self, cfg, sec_active):
        """The D code as a CodeCfg of the shared code NCO: D's source, LFSR or memory fields,
        BOC and secondary code (applied only when SEC2_EN and SEC2_VALID: sec_active)."""
        return replace(cfg, code_src=self.code2_src, mem_slot=self.mem_slot2,
                       l1_fb=self.l1b_fb, l1_out=self.l1b_out, l1_init=self.l1b_init,
                       l1_short=self.l1b_short, l2_fb=self.l2b_fb, l2_out=self.l2b_out,
                       l2_init=self.l2b_init, l2_short=self.l2b_short, boc_en=self.boc2_en,
                       sec_en=int(bool(self.sec2_en and sec_active)),
                       sec_len=self.sec2_length(), sec_code=self.sec2_code, fingers=[])


@dataclass
class Code2State:
    """Data-component fields of the dynamic context (acg_lane_state2_t)."""

    sec2_idx: int = 0
    sec2_valid: int = 0
    chip_win2: int = 0
    lfsr1b: int = 0
    lfsr2b: int = 0
    lfsr1b_cnt: int = 0
    lfsr2b_cnt: int = 0


def primary_code2(cfg, c2, mem=None):
    """D primary code p2[0 .. CODE_LEN - 1] (0 = +1, 1 = -1)."""
    return primary_code(c2.as_code_cfg(cfg, 0), mem)


def code2_context(cfg, c2, cp_idx, code2, lfsr_st=None):
    """D generator context for prompt chip index cp_idx: chip_win2, lfsr1b, lfsr2b and their
    counters, defined as code_context() for the D code."""
    f = code_context(c2.as_code_cfg(cfg, 0), cp_idx, code2, lfsr_st)
    return dict(chip_win2=f["chip_win"], lfsr1b=f["lfsr1"], lfsr2b=f["lfsr2"],
                lfsr1b_cnt=f["lfsr1_cnt"], lfsr2b_cnt=f["lfsr2_cnt"])


@dataclass
class WordOut2:
    rep: np.ndarray  # [F][L] finger values, each finger from its component
    pos: np.ndarray  # [16][L] P position chips r[k][n]
    pos2: np.ndarray  # [16][L] D position chips r2[k][n]
    mask: list
    close: int
    bpos: int
    c: list
    state: CodeState  # shared code state after the word (SEC_IDX is P's)
    sec2_idx: int  # SEC2_IDX after the word
    wrap: int


def word2(cfg, c2, st, st2, lane_smp, code, code2, num_fingers):
    """One lane word of a two-component channel: P positions from cfg and code, D positions
    from c2 and code2 at the same code NCO phases, fingers combined from their component
    (FCOMP), the shared code state and SEC2_IDX after the word."""
    wp = word(cfg, st, lane_smp, code, num_fingers)
    cfg_d = c2.as_code_cfg(cfg, st2.sec2_valid)
    wd = word(cfg_d, replace(st, sec_idx=st2.sec2_idx), lane_smp, code2, 0)
    assert wd.bpos == wp.bpos and wd.close == wp.close and wd.c == wp.c
    rep = np.zeros((num_fingers, lane_smp), dtype=np.int64)
    for f in range(num_fingers):
        pos = wd.pos if (c2.fcomp >> f) & 1 else wp.pos
        for p_k, w in cfg.finger_taps(f):
            wv = WEIGHTS.get(w, 0)
            if wv:
                rep[f] += wv * (1 - 2 * pos[p_k].astype(np.int64))
    return WordOut2(rep=rep, pos=wp.pos, pos2=wd.pos, mask=wp.mask, close=wp.close,
                    bpos=wp.bpos, c=wp.c, state=wp.state, sec2_idx=wd.state.sec_idx,
                    wrap=wp.wrap)


def dual_fingers(num_fingers, d=1):
    """Reset finger assignment of a two-component channel (lane chapter): (fingers, fcomp,
    fsel) with fsel = dict(p, e, l, d, de, dl). Main (8 fingers): pilot P, E, L, VE, VL on
    0 .. 4, data P, E, L on 5 .. 7; smallest (4): pilot P, E, L on 0 .. 2, data P on 3."""
    if num_fingers >= 8:
        fingers = [strobe_taps("prompt"), strobe_taps("early", d), strobe_taps("late", d),
                   strobe_taps("early", 2 * d), strobe_taps("late", 2 * d),
                   strobe_taps("prompt"), strobe_taps("early", d), strobe_taps("late", d)]
        return fingers, 0xE0, dict(p=0, e=1, l=2, d=5, de=6, dl=7)
    fingers = [strobe_taps("prompt"), strobe_taps("early", d), strobe_taps("late", d),
               strobe_taps("prompt")]
    return fingers, 0x08, dict(p=0, e=1, l=2, d=3, de=0, dl=0)


# Settings per signal (code generator chapter, table "Settings per signal"): BOC of both,
# DROT, the secondary codes by name (pilot, data) and the epoch length in primary periods.
DUAL_SETTINGS = {
    "E1": dict(boc=1, drot=2, sec_p="CS25", sec_d=None, code_len=4092),
    "L5": dict(boc=0, drot=3, sec_p="NH20", sec_d="NH10", code_len=10230),
    "E5A": dict(boc=0, drot=3, sec_p="E5AQ", sec_d="CS20", code_len=10230),
}


def dual_settings(signal):
    return dict(DUAL_SETTINGS[signal])
