"""Lock, C/N0 and bit-synchronization unit model: per-channel phase-lock detectors, the
narrowband/wideband C/N0 estimator, false-frequency-lock detection, energy-search bit
synchronization with its pool of search contexts, secondary-code synchronization and symbol
extraction, the acg_lock_rsp_t fields of every request, and the unit's registers.

Written from the lock chapter (function, search contexts, registers) and the chapter "Numeric
formats and record layouts" (sections Lock detectors, C/N0 estimator, False-frequency-lock
detector, Bit synchronization, Secondary-code synchronization, Symbol extraction, Divider
parameters). All arithmetic is exact integer arithmetic; the helpers (div, bitlen, sat, usat)
and the acg_prof_lock_t layout are those of the loop-engine model.

One request is processed whole before the next, in request order: a FIRST request resets the
channel's lock state, then every detector runs in the formats chapter's order (lock
detectors, C/N0, false lock, bit synchronization, secondary synchronization, symbols), each
seeing the state the previous ones left. An OVERRUN request changes nothing and reports the
stored state.

Details the formats chapter leaves open follow the lock chapter's "Details fixed by the
design"; the model's own readings where neither text says more:
- Response fields without their valid flag: BIT_POS is the stored bit position (0 before
  BIT_SYNC), CN0 the stored value (0 until the first update after FIRST), SEC_NEG the stored
  polarity flag (0 until SEC_SYNC), SYM_BIT and SYM_SOFT are 0 unless SYM_VALID, FL_CORR is 0
  unless FALSE_LOCK.
- Bit synchronization takes LI and LQ after this epoch's lock-detector update; the C/N0
  estimator those before it.
- The false-lock window sum and count run in every updating epoch; FL_EN gates only the
  detection. CH_FL takes f_err at every window end; CH_FLCNT saturates at 65535.
- A disabled detector (CN0_EN, SC_EN, SYM_EN = 0) keeps its state. With BS_EN = 0 the
  channel's search context is released; BIT_POS keeps counting once BIT_SYNC is set.
- A synchronization discards the C/N0 block and the symbol in progress. The next C/N0 block
  starts at the first epoch with bit position 0 after the decision epoch; the next symbol at
  the first epoch with bit position 0 (with SEC_IDX 0 after a secondary synchronization), the
  decision epoch included.
- A context is taken at the request of a channel in RUN that needs one, the lowest free, in
  request order; a channel waits while none is free. A context is released when its owner
  leaves RUN. A channel with BS_FAIL does not search again before its next FIRST. A FIRST
  request releases the channel's context before it may take the lowest free one again.
- CHG_MASK compares the flags after the update with those before it, after the FIRST reset.
- SEC_LEN = 0 means 128 (channel configuration, as in the lane configuration).
- FIRST with OVERRUN: the reset state is written and reported, with no update.
- A block, window or symbol ends when its count reaches M, N or SYM_EPOCHS or more.
"""

from dataclasses import dataclass, field

from .trk import PROF_LOCK_LAYOUT, bitlen, div, sat, sgn, unpack_fields, usat

MASK32 = (1 << 32) - 1
MASK128 = (1 << 128) - 1

LOCK_LAT = 96
LOCK_BASE = 0x98000
LOCK_SPAN = 0x8000
BS_CTX_MAIN = 8
BS_CTX_SMALL = 2

# Register offsets (lock chapter, Registers)
R_LOCK_INFO = 0x000
R_CHG_MASK = 0x010  # + 4 j, j = 0 .. 3
R_BS_BUSY = 0x020
R_CH_BASE = 0x100
R_CH_STRIDE = 0x10
R_CH_LOCK = 0x0
R_CH_CN0 = 0x4
R_CH_FL = 0x8
R_CH_FLCNT = 0xC

# LOG2_TAB of the C/N0 estimator (formats chapter), checked against its formula.
LOG2_TAB = [0, 6, 11, 17, 22, 28, 33, 38, 44, 49, 54, 59, 63, 68, 73, 78,
            82, 87, 92, 96, 100, 105, 109, 113, 118, 122, 126, 130, 134, 138, 142, 146,
            150, 154, 157, 161, 165, 169, 172, 176, 179, 183, 186, 190, 193, 197, 200, 203,
            207, 210, 213, 216, 220, 223, 226, 229, 232, 235, 238, 241, 244, 247, 250, 253]

RSP_FIELDS = ["opt_lock", "pess_lock", "false_lock", "fl_corr", "bit_sync", "bit_pos",
              "sec_sync", "sec_new", "sec_neg", "cn0_valid", "cn0", "sym_valid", "sym_bit",
              "sym_soft"]
RSP_WIDTH = dict(opt_lock=1, pess_lock=1, false_lock=1, fl_corr=32, bit_sync=1, bit_pos=5,
                 sec_sync=1, sec_new=1, sec_neg=1, cn0_valid=1, cn0=16, sym_valid=1,
                 sym_bit=1, sym_soft=16)
REQ_FIELDS = ["chan", "gen", "first", "overrun", "bs_en", "sc_en", "fl_en", "cn0_en",
              "sym_en", "i_p", "q_p", "code_corr", "sec_len", "sec_code", "sec_idx", "prof"]
REQ_WIDTH = dict(chan=7, gen=4, first=1, overrun=1, bs_en=1, sc_en=1, fl_en=1, cn0_en=1,
                 sym_en=1, i_p=32, q_p=32, code_corr=32, sec_len=7, sec_code=128, sec_idx=7,
                 prof=154)


def bs_ctx_of(num_chan):
    """Search contexts: 8 in the main configuration (128 channels), 2 in the smallest."""
    return BS_CTX_MAIN if num_chan >= 64 else BS_CTX_SMALL


def ssat(x, w):
    """Symmetric clamp to [-(2^(w-1) - 1), 2^(w-1) - 1]."""
    m = (1 << (w - 1)) - 1
    return max(-m, min(m, x))


def wrap(x, w):
    return sgn(x & ((1 << w) - 1), w)


def log2_tab_formula():
    import math
    return [math.floor(256 * math.log2(1 + j / 64) + 0.5) for j in range(64)]


def cn0_of_mu(mu, m, cn0_ofs):
    """cn0(mu) of the formats chapter: 1/256 dB-Hz, 16-bit unsigned."""
    if mu <= 1024:
        return 0
    if mu >= m * 1024:
        return 65535
    r = div(mu - 1024, m * 1024 - mu, 17, 16, 33, 16)
    assert r >= 2, (mu, m, r)
    e = bitlen(r) - 1
    m6 = ((r >> (e - 6)) if e >= 6 else (r << (6 - e))) & 63
    l8 = (e - 16) * 256 + LOG2_TAB[m6]
    db = (l8 * 197283 + 32768) >> 16
    return usat(db + sgn(cn0_ofs, 16), 16)


def prof_fields(prof):
    """acg_prof_lock_t (packed integer) or a dict of its fields -> dict of fields."""
    if isinstance(prof, dict):
        return dict(prof)
    return unpack_fields(PROF_LOCK_LAYOUT, prof)


# ------------------------------------------------------------------------------------------
# State
# ------------------------------------------------------------------------------------------
@dataclass
class ChanState:
    """Lock state of one channel (the lock state RAM word), all 0 at reset and at FIRST."""

    # phase lock
    li: int = 0
    lq: int = 0
    c_opt: int = 0
    c_pess: int = 0
    opt: int = 0
    pess: int = 0
    # C/N0
    cn0_pos: int = 0
    cn0_s: int = 0
    si: int = 0
    sq: int = 0
    wb: int = 0
    mu_sum: int = 0
    mu_cnt: int = 0
    cn0: int = 0
    cn0_valid: int = 0
    cn0_wait: int = 0  # block realignment pending (bit synchronization declared)
    # false lock
    fl_sum: int = 0
    fl_cnt: int = 0
    fl_last: int = 0  # last f_err (CH_FL)
    fl_count: int = 0  # false locks corrected (CH_FLCNT)
    # bit synchronization
    bit_sync: int = 0
    bs_fail: int = 0
    bit_pos: int = 0
    ctx: int = None  # search context held
    # secondary synchronization
    sh: int = 0
    fill: int = 0
    sc_count: int = 0
    sc_pol: int = 0  # 1: negative
    sc_age: int = 0
    sec_sync: int = 0
    sec_neg: int = 0
    # symbols
    sym_sum: int = 0
    sym_cnt: int = 0
    sym_wait: str = None  # "bit" or "sec": waiting for the first symbol boundary
    # data symbols of a two-component channel (lock chapter, Two-component channels)
    d_full: int = 0  # a symbol boundary has passed since the alignment
    d_sync: int = 0  # reported as BIT_SYNC: aligned and d_full
    d_pos: int = 0  # reported as BIT_POS: the epoch's position in its symbol

    def flags(self):
        return (self.opt, self.pess, self.bit_sync, self.bs_fail, self.sec_sync)


@dataclass
class SearchCtx:
    """One bit-synchronization search context."""

    owner: int
    j: int = 0
    s: int = 0
    hist: list = field(default_factory=list)  # H[k] = (I', Q')
    sx: int = 0
    sy: int = 0
    energy: list = field(default_factory=list)
    win: int = 0  # complete windows in the current search
    searches: int = 0
    confirm: int = 0
    prev_h: int = None
    max_v: int = -1
    max_k: int = 0


# ------------------------------------------------------------------------------------------
# The unit
# ------------------------------------------------------------------------------------------
class LockModel:
    """Per-channel lock state, the search-context pool, CHG_MASK and the registers."""

    def __init__(self, num_chan, bs_ctx=None):
        self.num_chan = num_chan
        self.bs_ctx = bs_ctx if bs_ctx is not None else bs_ctx_of(num_chan)
        self.reset()

    def reset(self):
        self.run = [1] * self.num_chan  # run_i
        self.ch = [ChanState() for _ in range(self.num_chan)]
        self.ctx = [None] * self.bs_ctx
        self.chg_mask = 0
        self.events = []  # (chan, name) of each cover event, in order

    # ------------------------------------------------------------- context pool
    def busy(self):
        return sum(1 << i for i, c in enumerate(self.ctx) if c is not None)

    def release(self, ch, why):
        st = self.ch[ch]
        if st.ctx is not None:
            self.ctx[st.ctx] = None
            st.ctx = None
            self.events.append((ch, f"ctx_release_{why}"))

    def stop(self, ch):
        """The channel left RUN: its search context is released."""
        self.run[ch] = 0
        self.release(ch, "stop")

    def start(self, ch):
        """The channel entered RUN."""
        self.run[ch] = 1

    # ------------------------------------------------------------- one request
    def request(self, req):
        """Process one acg_lock_req_t (dict of REQ_FIELDS, integer fields as on the port).
        Returns the response dict (RSP_FIELDS, unsigned field values) with 'changed' (the
        channel's CHG_MASK bit is set by this request)."""
        ch = int(req["chan"])
        p = prof_fields(req["prof"])
        st = self.ch[ch]
        ev = {"false_lock": 0, "fl_corr": 0, "sec_new": 0, "sym_valid": 0, "sym_bit": 0,
              "sym_soft": 0}
        if req["first"]:
            self.release(ch, "first")
            self.ch[ch] = st = ChanState()
            self.events.append((ch, "first"))
        comp2 = int(req.get("comp2", 0))
        if req["overrun"]:
            self.events.append((ch, "overrun_first" if req["first"] else "overrun"))
            return self._dual_rsp(st, self._rsp(st, ev, changed=0), comp2)
        before = st.flags()
        i_p, q_p = sgn(req["i_p"], 32), sgn(req["q_p"], 32)
        li0, lq0 = st.li, st.lq
        synced_now = {"bit": 0, "sec": 0}
        # bit position of this epoch (counted, no modulo)
        nb = p["bs_epochs"]
        if st.bit_sync:
            st.bit_pos = 0 if st.bit_pos + 1 >= nb else st.bit_pos + 1
        self._phase_lock(ch, st, p, i_p, q_p)
        if req["cn0_en"]:
            self._cn0(ch, st, p, i_p, q_p, li0, lq0)
        self._false_lock(ch, st, p, int(req["fl_en"]), sgn(req["code_corr"], 32), ev)
        sym_open = st.sym_wait is None and st.sym_cnt + 1 >= (p["sym_epochs"] or 32)
        # a two-component channel takes no energy search (BS_EN acts as 0)
        self._bit_sync(ch, st, p, 0 if comp2 else int(req["bs_en"]), i_p, q_p, synced_now)
        if req["sc_en"]:
            self._sec_sync(ch, st, p, i_p, req, ev, synced_now)
        self._note_open_corners(ch, st, req, synced_now, sym_open)
        if req["sym_en"]:
            if comp2:
                self._data_symbol(ch, st, p, req, ev)
            else:
                self._symbol(ch, st, p, i_p, int(req["sec_idx"]), ev, synced_now)
        changed = int(st.flags() != before or ev["false_lock"])
        if changed:
            self.chg_mask |= 1 << ch
        return self._dual_rsp(st, self._rsp(st, ev, changed), comp2)

    def _dual_rsp(self, st, r, comp2):
        """A two-component channel reports its data alignment as BIT_SYNC and BIT_POS."""
        if comp2:
            r["bit_sync"], r["bit_pos"] = st.d_sync, st.d_pos
        return r

    def _data_symbol(self, ch, st, p, req, ev):
        """Data symbols of a two-component channel: the rotated data prompt i_d summed from
        the alignment (the pilot's SEC_SYNC and the lane's SEC2_VALID) to the end of each data
        secondary period (TAG_CP_IDX 0 and TAG_SEC2_IDX 0; without a data secondary code each
        primary period); the first symbol after the alignment is dropped."""
        aligned = st.sec_sync and int(req.get("sec2_valid", 0))
        if not aligned:
            st.sym_sum = st.sym_cnt = st.d_full = st.d_sync = st.d_pos = 0
            return
        st.d_pos = st.sym_cnt & 31
        st.sym_sum += sgn(req["i_d"], 32)
        st.sym_cnt = min(st.sym_cnt + 1, 63)
        end = int(req["tag_cp0"]) and (not int(req["sec2_en"])
                                       or int(req["tag_sec2_idx"]) == 0)
        if end:
            if st.d_full:
                ev["sym_valid"] = 1
                ev["sym_bit"] = int(st.sym_sum < 0)
                ev["sym_soft"] = ssat(st.sym_sum >> p["sym_shift"], 16)
                self.events.append((ch, "dsym_valid"))
            else:
                self.events.append((ch, "dsym_first_dropped"))
            st.sym_sum = 0
            st.sym_cnt = 0
            st.d_full = 1
        st.d_sync = st.d_full

    def _note_open_corners(self, ch, st, req, synced_now, sym_open):
        """Cover events of the decision-epoch corners (lock chapter, Details fixed by the
        design): a synchronization decided in an epoch that is itself the first of a bit (or
        has SEC_IDX 0), or in the last epoch of a symbol in progress."""
        if synced_now["bit"]:
            if st.bit_pos == 0 and (req["sym_en"] or req["cn0_en"]):
                self.events.append((ch, "corner_bsync_at_pos0"))
            if sym_open and req["sym_en"]:
                self.events.append((ch, "corner_sync_at_symbol_end"))
        if synced_now["sec"] and req["sym_en"]:
            if int(req["sec_idx"]) == 0:
                self.events.append((ch, "corner_ssync_at_idx0"))
            if sym_open:
                self.events.append((ch, "corner_sync_at_symbol_end"))

    def _rsp(self, st, ev, changed):
        r = dict(opt_lock=st.opt, pess_lock=st.pess, false_lock=ev["false_lock"],
                 fl_corr=ev["fl_corr"] & MASK32, bit_sync=st.bit_sync, bit_pos=st.bit_pos,
                 sec_sync=st.sec_sync, sec_new=ev["sec_new"], sec_neg=st.sec_neg,
                 cn0_valid=st.cn0_valid, cn0=st.cn0, sym_valid=ev["sym_valid"],
                 sym_bit=ev["sym_bit"], sym_soft=ev["sym_soft"] & 0xFFFF)
        r["changed"] = changed
        return r

    # ------------------------------------------------------------- detectors
    def _phase_lock(self, ch, st, p, i_p, q_p):
        k1, k2 = p["k1"], p["k2"]
        st.li = st.li + ((k1 * ((abs(i_p) << 8) - st.li)) >> 16)
        st.lq = st.lq + ((k1 * ((abs(q_p) << 8) - st.lq)) >> 16)
        assert 0 <= st.li < (1 << 40) and 0 <= st.lq < (1 << 40)
        a = (k2 * st.li) >> 16
        if a > st.lq:
            if not st.opt:
                self.events.append((ch, "opt_lock_set"))
            st.opt, st.c_opt = 1, 0
            st.c_pess = min(st.c_pess + 1, 255)
            if st.c_pess > p["lp"]:
                if not st.pess:
                    self.events.append((ch, "pess_lock_set"))
                st.pess = 1
        else:
            if st.pess:
                self.events.append((ch, "pess_lock_lost"))
            st.pess, st.c_pess = 0, 0
            st.c_opt = min(st.c_opt + 1, 255)
            if st.c_opt > p["lo"]:
                if st.opt:
                    self.events.append((ch, "opt_lock_lost"))
                st.opt = 0

    def _cn0(self, ch, st, p, i_p, q_p, li0, lq0):
        m = p["cn0_m"]
        if st.cn0_wait:
            if not (st.bit_sync and st.bit_pos == 0):
                return
            st.cn0_wait = 0
            st.cn0_pos = 0
            self.events.append((ch, "cn0_block_realign"))
        if st.cn0_pos == 0:
            st.cn0_s = max(0, bitlen(max(li0 >> 8, lq0 >> 8, abs(i_p), abs(q_p))) - 11)
        s = st.cn0_s
        i1, q1 = ssat(i_p >> s, 16), ssat(q_p >> s, 16)
        st.si += i1
        st.sq += q1
        st.wb += i1 * i1 + q1 * q1
        if st.cn0_pos >= m - 1:
            nbp = st.si ** 2 + st.sq ** 2
            t = max(0, bitlen(nbp | st.wb) - 32)
            den = st.wb >> t
            np_ = 0 if den == 0 else div(nbp >> t, den, 33, 32, 17, 10)
            st.mu_sum += np_
            st.mu_cnt += 1
            st.si = st.sq = st.wb = 0
            st.cn0_pos = 0
            if st.mu_cnt >= (1 << p["cn0_log2k"]):
                mu = st.mu_sum >> p["cn0_log2k"]
                st.mu_sum = 0
                st.mu_cnt = 0
                st.cn0 = cn0_of_mu(mu, m, p["cn0_ofs"])
                st.cn0_valid = 1
                if mu <= 1024:
                    self.events.append((ch, "cn0_floor"))
                if mu >= m * 1024:
                    self.events.append((ch, "cn0_ceiling"))
                self.events.append((ch, "cn0_update"))
        else:
            st.cn0_pos += 1

    def _false_lock(self, ch, st, p, fl_en, code_corr, ev):
        st.fl_sum = wrap(st.fl_sum + code_corr, 42)
        st.fl_cnt += 1
        if st.fl_cnt >= (1 << p["fl_log2n"]):
            f_err = sat((st.fl_sum >> p["fl_log2n"]) * p["fl_ratio"], 32)
            st.fl_sum = 0
            st.fl_cnt = 0
            st.fl_last = f_err
            if fl_en and st.opt and abs(f_err) > p["fl_thr"]:
                ev["false_lock"] = 1
                ev["fl_corr"] = f_err
                st.fl_count = min(st.fl_count + 1, 0xFFFF)
                self.events.append((ch, "false_lock"))

    def _bit_sync(self, ch, st, p, bs_en, i_p, q_p, synced_now):
        if not bs_en:
            self.release(ch, "bs_en")
            return
        if st.bit_sync or st.bs_fail:
            return
        nb = p["bs_epochs"]
        assert nb >= 1, "BS_EPOCHS = 0 with BS_EN"
        if st.ctx is None:
            if not self.run[ch]:
                self.events.append((ch, "bsync_not_in_run"))
                return
            free = [k for k, c in enumerate(self.ctx) if c is None]
            if not free:
                self.events.append((ch, "bsync_ctx_wait"))
                return
            st.ctx = free[0]
            self.ctx[st.ctx] = SearchCtx(owner=ch)
            self.events.append((ch, "bsync_ctx_take"))
        c = self.ctx[st.ctx]
        if c.j == 0:
            c.s = max(0, bitlen(max(st.li >> 8, st.lq >> 8, abs(i_p), abs(q_p))) - 10)
            c.hist = [(0, 0)] * 32
            c.energy = [0] * 32
            c.sx = c.sy = 0
        k = c.j % nb
        i1, q1 = ssat(i_p >> c.s, 16), ssat(q_p >> c.s, 16)
        c.sx += i1 - c.hist[k][0]
        c.sy += q1 - c.hist[k][1]
        c.hist[k] = (i1, q1)
        if c.j >= nb - 1:
            c.energy[k] = usat(c.energy[k] + ((c.sx ** 2 + c.sy ** 2) >> 16), 32)
            total = nb * p["bs_win"]
            if c.win == total - nb:
                c.max_v = -1
            if c.win >= total - nb and c.energy[k] > c.max_v:
                c.max_v, c.max_k = c.energy[k], k
            c.win += 1
            if c.win >= total:
                h = c.max_k
                c.searches += 1
                c.confirm = c.confirm + 1 if h == c.prev_h else 1
                c.prev_h = h
                self.events.append((ch, "bsync_search_end"))
                if c.confirm >= p["bs_confirm"]:
                    st.bit_sync = 1
                    st.bit_pos = (c.j - h - 1) % nb
                    # the C/N0 block and the symbol in progress are discarded
                    st.cn0_wait = 1
                    st.si = st.sq = st.wb = 0
                    st.cn0_pos = 0
                    st.sym_wait = "bit"
                    st.sym_sum = 0
                    st.sym_cnt = 0
                    synced_now["bit"] = 1
                    self.events.append((ch, "bsync_found"))
                    self.release(ch, "found")
                    return
                if c.searches == p["bs_max"]:
                    st.bs_fail = 1
                    self.events.append((ch, "bsync_fail"))
                    self.release(ch, "fail")
                    return
                c.energy = [0] * 32
                c.win = 0
        c.j += 1

    def _sec_sync(self, ch, st, p, i_p, req, ev, synced_now):
        n = int(req["sec_len"]) or 128
        code = int(req["sec_code"]) & MASK128
        err = p["sc_err"]
        st.sh = ((st.sh << 1) | int(i_p < 0)) & MASK128
        st.fill = min(st.fill + 1, 128)
        pos = neg = False
        if st.fill >= n:
            mis = 0
            for i in range(n):
                mis += ((st.sh >> i) & 1) ^ ((code >> (n - 1 - i)) & 1)
            pos = mis <= err
            neg = mis >= n - err
        st.sc_age = min(st.sc_age + 1, 255)
        if pos or neg:
            pol = 0 if pos else 1
            if st.sc_count > 0 and st.sc_age == n and pol == st.sc_pol:
                st.sc_count = min(st.sc_count + 1, 255)
            else:
                st.sc_count = 1
                st.sc_pol = pol
            st.sc_age = 0
        elif st.sc_age >= n:
            st.sc_count = 0
        if st.sc_count == p["sc_confirm"] and not st.sec_sync:
            st.sec_sync = 1
            st.sec_neg = st.sc_pol
            ev["sec_new"] = 1
            synced_now["sec"] = 1
            st.sym_wait = "sec"
            st.sym_sum = 0
            st.sym_cnt = 0
            self.events.append((ch, "ssync_neg" if st.sc_pol else "ssync_pos"))
            self.events.append((ch, f"ssync_len_{n}"))

    def _symbol(self, ch, st, p, i_p, sec_idx, ev, synced_now):
        n = p["sym_epochs"] or 32
        if st.sym_wait == "bit":
            if not (st.bit_sync and st.bit_pos == 0):
                return
            st.sym_wait = None
            self.events.append((ch, "sym_boundary_bsync"))
        elif st.sym_wait == "sec":
            if sec_idx != 0:
                return
            st.sym_wait = None
            self.events.append((ch, "sym_boundary_ssync"))
        st.sym_sum += i_p
        st.sym_cnt += 1
        if st.sym_cnt >= n:
            ev["sym_valid"] = 1
            ev["sym_bit"] = int(st.sym_sum < 0)
            ev["sym_soft"] = ssat(st.sym_sum >> p["sym_shift"], 16)
            st.sym_sum = 0
            st.sym_cnt = 0
            self.events.append((ch, "sym_valid"))

    # ------------------------------------------------------------- registers
    def ch_lock_word(self, ch):
        st = self.ch[ch]
        return (st.opt | st.pess << 1 | st.bit_sync << 2 | st.bs_fail << 3
                | int(st.ctx is not None) << 4 | st.sec_sync << 5 | st.sec_neg << 6
                | st.cn0_valid << 7 | (st.bit_pos & 31) << 8 | (st.c_opt & 0xFF) << 16
                | (st.c_pess & 0xFF) << 24)

    def reg_read(self, off):
        """Register read at offset 'off' from the unit's base: (value, err)."""
        if off == R_LOCK_INFO:
            return self.bs_ctx | LOCK_LAT << 8, 0
        if R_CHG_MASK <= off < R_CHG_MASK + 16 and off % 4 == 0:
            j = (off - R_CHG_MASK) // 4
            return (self.chg_mask >> (32 * j)) & MASK32, 0
        if off == R_BS_BUSY:
            return self.busy(), 0
        if off >= R_CH_BASE and off % 4 == 0:
            c, w = divmod(off - R_CH_BASE, R_CH_STRIDE)
            if c < self.num_chan:
                st = self.ch[c]
                if w == R_CH_LOCK:
                    return self.ch_lock_word(c), 0
                if w == R_CH_CN0:
                    return st.cn0, 0
                if w == R_CH_FL:
                    return st.fl_last & MASK32, 0
                if w == R_CH_FLCNT:
                    return st.fl_count, 0
        return 0, 1

    def reg_write(self, off, data, strb=0xF):
        """Register write: CHG_MASK words are write-one-to-clear (per strobed byte)."""
        if R_CHG_MASK <= off < R_CHG_MASK + 16 and off % 4 == 0:
            j = (off - R_CHG_MASK) // 4
            m = 0
            for b in range(4):
                if (strb >> b) & 1:
                    m |= 0xFF << (8 * b)
            self.chg_mask &= ~((data & m) << (32 * j))
            return 0
        _, err = self.reg_read(off)
        return err


# ------------------------------------------------------------------------------------------
# Helpers for tests and the engine model
# ------------------------------------------------------------------------------------------
def make_req(chan, i_p, q_p, prof, gen=0, first=0, overrun=0, bs_en=0, sc_en=0, fl_en=0,
             cn0_en=0, sym_en=0, code_corr=0, sec_len=0, sec_code=0, sec_idx=0, comp2=0,
             i_d=0, sec2_en=0, sec2_valid=0, tag_sec2_idx=0, tag_cp0=0):
    """An acg_lock_req_t as a dict of unsigned field values; prof: packed acg_prof_lock_t or a
    dict of its fields. With comp2 = 1 the two-component fields are added (lock chapter,
    Two-component channels); without it the dict is the one-component request."""
    from .trk import pack_fields
    pk = prof if isinstance(prof, int) else pack_fields(PROF_LOCK_LAYOUT, prof)
    req = dict(chan=chan, gen=gen, first=first, overrun=overrun, bs_en=bs_en, sc_en=sc_en,
               fl_en=fl_en, cn0_en=cn0_en, sym_en=sym_en, i_p=i_p & MASK32, q_p=q_p & MASK32,
               code_corr=code_corr & MASK32, sec_len=sec_len & 0x7F, sec_code=sec_code & MASK128,
               sec_idx=sec_idx & 0x7F, prof=pk)
    if comp2:
        req.update(comp2=1, i_d=i_d & MASK32, sec2_en=sec2_en, sec2_valid=sec2_valid,
                   tag_sec2_idx=tag_sec2_idx & 31, tag_cp0=tag_cp0)
    return req


def rsp_only(r):
    """The response fields without the model's extras."""
    return {k: r[k] for k in RSP_FIELDS}


def self_check():
    """Spot checks against figures typed in the specification."""
    assert LOG2_TAB == log2_tab_formula()
    assert round(0.0247 * 65536) == 1619 and round(0.666 * 65536) == 43647
    # 10 log10(2) = 197283 / 2^16
    import math
    assert round(10 * math.log10(2) * 65536) == 197283
    # cn0(): R = 2^16 (ratio 1) gives 0 dB + CN0_OFS
    m = 20
    mu = (1024 + m * 1024) // 2  # (mu - 1024) / (M * 1024 - mu) = 1
    r = div(mu - 1024, m * 1024 - mu, 17, 16, 33, 16)
    assert r == 1 << 16, r
    assert cn0_of_mu(mu, m, 7680) == 7680
    assert cn0_of_mu(1024, m, 7680) == 0 and cn0_of_mu(m * 1024, m, 7680) == 65535
