"""Channel-scheduler model: per-channel scheduling state, read pointer START, boundary
estimate BEST, deadline key, eligibility, earliest-deadline-first choice and slot length.

Written from the chapter "Channel scheduler" (per-channel registers, state transitions,
deadline key, eligibility, selection and grant, overrun, registers) and the slot types of the
chapter "Correlator lane". The model is transaction level: it decides what a grant must be
for given writer indices; the test decides which writer indices the design may have used
(the refresh age is bounded, not fixed).

Readings of the chapter that the model takes where the text leaves a choice (reported):
- ST encoding in CHAN_ST [2:0]: the order of the table, OFF = 0 .. STOPPED = 5.
- avail = W - START is a signed difference: a START above W (a start in the future) gives a
  negative avail, not eligible and not OVR.
- OVR channels in READY win against every non-OVR candidate; among OVR candidates the
  smallest key wins, then the lowest index (the scheduler chapter's selection rule).
- The words of an OVERRUN grant are not specified and not checked.
- ELIG also needs one whole word available (avail >= 8): with the boundary in the buffer and
  avail < 8 the slot-length formula gives 0 words, which a NORMAL grant may not have.
- Continuation (grant field cont): 1 for a NORMAL grant whose START is the channel's last
  slot end's next_sidx (a slot end of its generation was applied since its last CHEV_START
  or CHEV_PROP), 0 for the first slot after a CHEV_START (new generation, also a handover)
  or a CHEV_PROP (the propagated START skips the gap's samples), and 0 for an OVERRUN grant
  (no stream).
"""

from dataclasses import dataclass, field

MASK32 = (1 << 32) - 1
MASK48 = (1 << 48) - 1

# Deadline key (chapter "Channel scheduler", Deadline key): the deadline in units of
# 2^KEY_SHIFT sample-clock cycles, modulo 2^KEY_W; compared by the wrapping difference.
KEY_W = 16
KEY_SHIFT = 8
KEY_MASK = (1 << KEY_W) - 1

# Scheduling states (CHAN_ST [2:0])
OFF, READY, ACTIVE, WB_WAIT, STOPPING, STOPPED = range(6)
ST_NAMES = ["OFF", "READY", "ACTIVE", "WB_WAIT", "STOPPING", "STOPPED"]

# Slot kinds (acg_slot_kind_e) and channel events (acg_chan_ev_e)
SLOT_NORMAL, SLOT_OVERRUN = 0, 1
CHEV_START, CHEV_STOP, CHEV_EPS, CHEV_PROP = 0, 1, 2, 3

# Register offsets (base 0x60000)
R_SCHED_INFO = 0x000
R_SLOT_MIN = 0x004
R_SLOT_MAX = 0x008
R_OVR_MARGIN = 0x00C
R_BND_MARGIN = 0x010
R_BAND_DECIM = 0x020  # + 8 b
R_BAND_T0 = 0x024  # + 8 b
R_CYCLE_LO = 0x040
R_CYCLE_HI = 0x044
R_BUSY_LO = 0x048  # + 0x10 l
R_BUSY_HI = 0x04C
R_WORDS_LO = 0x050
R_WORDS_HI = 0x054
R_CNT_CLR = 0x080
R_OVR_MASK = 0x090  # + 4 j
R_GRANTS = 0x0A0
R_OVERRUNS = 0x0A4
R_CHAN_ST = 0x100  # + 4 c
R_CHAN_PTR = 0x400  # + 0x10 c

RESET_VALUES = {R_SLOT_MIN: 0x100, R_SLOT_MAX: 0x400, R_OVR_MARGIN: 0x40, R_BND_MARGIN: 0x1}


def s_key(x):
    """Signed KEY_W-bit value of a key difference (the relative deadline)."""
    x &= KEY_MASK
    return x - (1 << KEY_W) if x >> (KEY_W - 1) else x


def refresh_width(num_chan):
    """Channels refreshed a cycle (chapter, Eligibility): num_chan / 32 from 32 channels up
    (a refresh round of 32 cycles), else 1 (a round of num_chan cycles)."""
    return num_chan // 32 if num_chan >= 32 else 1


def refresh_round(num_chan):
    """Cycles in which every channel is refreshed once."""
    return num_chan // refresh_width(num_chan)


def sched_info(num_chan, num_lanes):
    """SCHED_INFO: [7:0] num_chan - 1, [9:8] num_lanes - 1, [15:12] refresh width log2 (2 for
    128 channels, 0 for 8), [23:16] tree latency (log2(num_chan) register levels plus two: 9
    for 128 channels)."""
    levels = (num_chan - 1).bit_length()
    ew = refresh_width(num_chan).bit_length() - 1
    return (num_chan - 1) | ((num_lanes - 1) << 8) | (ew << 12) | ((levels + 2) << 16)


@dataclass
class Params:
    slot_min: int = 0x100
    slot_max: int = 0x400
    ovr_margin: int = 0x40
    bnd_margin: int = 1
    decim: list = field(default_factory=lambda: [1, 1, 1, 1])
    t0: list = field(default_factory=lambda: [0, 0, 0, 0])


@dataclass
class Chan:
    st: int = OFF
    gen: int = 0
    band: int = 0
    start: int = 0
    best: int = 0
    eps: int = 0
    cont: bool = False  # START is the last slot end's next_sidx


@dataclass
class Elig:
    avail: int
    bnd_in: bool
    ovr: bool
    elig: bool


class SchedModel:
    """Scheduler state of every channel and the decision rules."""

    def __init__(self, num_chan, sbuf_words, params=None):
        self.nch = num_chan
        self.n = sbuf_words
        self.p = params or Params()
        self.ch = [Chan() for _ in range(num_chan)]
        self.ovr_mask = 0

    # ---------------------------------------------------------------- keys and eligibility
    def key(self, c):
        ch = self.ch[c]
        t = ((ch.best & MASK32) * self.p.decim[ch.band] + self.p.t0[ch.band]) & MASK32
        return (t >> KEY_SHIFT) & KEY_MASK

    def elig(self, c, w):
        """Eligibility terms of channel c for write index w of its band."""
        ch = self.ch[c]
        p = self.p
        avail = w - ch.start
        bnd_in = w >= ch.best + 8 * (1 + p.bnd_margin)
        ovr = avail > 8 * (self.n - p.ovr_margin)
        ok = ch.st == READY and not ovr and (avail >= 8 * p.slot_min or bnd_in) and avail >= 8
        return Elig(avail, bnd_in, ovr, ok)

    def candidate(self, c, w):
        """The channel takes part in the EDF choice (READY and eligible or OVR)."""
        e = self.elig(c, w)
        return self.ch[c].st == READY and (e.elig or e.ovr), e

    def earlier(self, a, ea, b, eb):
        """Channel a (terms ea) wins against channel b (terms eb): OVR first, then the
        relative deadline (signed KEY_W-bit key difference), then the lower index."""
        if ea.ovr != eb.ovr:
            return ea.ovr
        d = s_key(self.key(a) - self.key(b))
        if d != 0:
            return d < 0
        return a < b

    def choose(self, wr):
        """EDF winner for write indices wr[band], or None."""
        best = None
        for c in range(self.nch):
            ok, e = self.candidate(c, wr[self.ch[c].band])
            if ok and (best is None or self.earlier(c, e, best[0], best[1])):
                best = (c, e)
        return None if best is None else best[0]

    def slot(self, c, w):
        """(kind, words) of a grant to c decided with write index w."""
        ch = self.ch[c]
        p = self.p
        e = self.elig(c, w)
        if e.ovr:
            return SLOT_OVERRUN, None
        wa = e.avail >> 3
        if ch.best < ch.start:
            wb = p.slot_max
        else:
            wb = ((ch.best - ch.start) >> 3) + 1 + p.bnd_margin
        words = min(p.slot_max, wa, max(wb, 1) if e.bnd_in else p.slot_max)
        return SLOT_NORMAL, words

    # ---------------------------------------------------------------- transitions
    def ev_start(self, c, gen, band, start, eps):
        ch = self.ch[c]
        ch.st, ch.gen, ch.band, ch.start, ch.eps = READY, gen, band, start, eps
        ch.best = (start + eps) & MASK48
        ch.cont = False

    def ev_prop(self, c, gen, start, eps):
        """Propagation across an idle gap (CHEV_PROP): START = ESTART = start for a channel of
        the event's generation that is not OFF or STOPPED. Returns True when applied."""
        ch = self.ch[c]
        if gen != ch.gen or ch.st in (OFF, STOPPED):
            return False
        ch.start = start
        ch.eps = eps
        ch.best = (start + eps) & MASK48
        ch.cont = False
        return True

    def ev_stop(self, c):
        ch = self.ch[c]
        if ch.st in (READY, STOPPED):
            ch.st = OFF
        elif ch.st in (ACTIVE, WB_WAIT):
            ch.st = STOPPING

    def ev_eps(self, c, gen, band, eps):
        """Configuration event: EPOCH_SAMPLES (and BAND) for the following boundary
        estimates."""
        ch = self.ch[c]
        if gen == ch.gen:
            ch.eps = eps
            ch.band = band

    def grant(self, c):
        assert self.ch[c].st == READY
        self.ch[c].st = ACTIVE

    def grant_cont(self, c, kind):
        """The cont bit of a grant of kind 'kind' to channel c."""
        return int(kind == SLOT_NORMAL and self.ch[c].cont)

    def slot_end(self, c, gen, next_sidx, closed, overrun):
        """Returns True when the slot end was applied (matching state and generation)."""
        ch = self.ch[c]
        if gen != ch.gen:
            return False
        if ch.st in (ACTIVE, STOPPING):
            ch.cont = True  # START = next_sidx: the next slot continues this one
        if ch.st == ACTIVE:
            if overrun:
                ch.st = STOPPED
                self.ovr_mask |= 1 << c
            elif closed:
                ch.st = WB_WAIT
                ch.start = next_sidx
                ch.best = (next_sidx + ch.eps) & MASK48
            else:
                ch.st = READY
                ch.start = next_sidx
            return True
        if ch.st == STOPPING:
            if not closed or overrun:
                ch.st = OFF
            return True
        return False

    def nco_wb(self, c, gen):
        ch = self.ch[c]
        if gen != ch.gen:
            return False
        if ch.st == WB_WAIT:
            ch.st = READY
            return True
        if ch.st == STOPPING:
            ch.st = OFF
            return True
        return False

    def idle(self, c):
        return self.ch[c].st in (OFF, READY, STOPPED)

    def chan_st_reg(self, c, elig=None, ovr=None):
        """CHAN_ST value without the refreshed ELIG and OVR bits (those are given when the
        caller knows them)."""
        ch = self.ch[c]
        v = ch.st | (ch.gen << 3) | (ch.band << 7)
        if elig is not None:
            v |= int(elig) << 9
        if ovr is not None:
            v |= int(ovr) << 10
        return v
