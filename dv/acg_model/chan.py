"""Channel-unit model: channel windows and shadow fields, active and shadow configuration
banks, state RAM image, NCO shadow, the shadow rule (UPD_PENDING, boundary capture, APPLY,
apply at the next context load), the NCO write-back rule at an epoch start, START and the
configuration check, and the ownership arbiter (claim, release, start, stop, update,
handover from a template to the lowest free channel, generation).

Written from the chapter "Channel state" (function, storage, channel states, ownership
arbiter, start, shadow rule, NCO write-back and epoch start, handover, host window, global
block) with the bit layouts of acg_lane_state_t and acg_lane_cfg_t from the chapter
"Correlator lane" (acg_model.lane STATE_LAYOUT and CFG_LAYOUT) and acg_trk_cfg_t from the
chapter "Tracking-loop engine". A configuration bank is one 896-bit integer: beats 0 .. 4
the lane configuration, beats 5 .. 6 the loop configuration (beat b = bits 128 b + 127 ..
128 b).

Readings taken where the chapter leaves a choice (reported):
- START in OVERRUN is allowed like IDLE; the state flags that INIT sets are the ones listed
  under Start; other state fields keep what the host wrote.
- A host window read of the shadow fields returns the register layout of the field (the
  LFSR registers carry their two 14-bit fields at [13:0] and [29:16]); reserved register
  bits read 0.
"""

from dataclasses import dataclass, field

from .lane import CFG_LAYOUT, STATE_LAYOUT

MASK32 = (1 << 32) - 1
BEAT_W = 128
BANK_BEATS = 7
BANK_W = BANK_BEATS * BEAT_W
WIN_BASE = 0x40000
GLOBAL_BASE = 0x48000

# Channel states (STATUS [4:2]) and owners (STATUS [1:0])
FREE, IDLE, INIT, RUN, STOPPING, OVERRUN = range(6)
ST_NAMES = ["FREE", "IDLE", "INIT", "RUN", "STOPPING", "OVERRUN"]
OWN_NONE, OWN_HOST, OWN_HW = 0, 1, 2

# CMD bits
CMD_CLAIM, CMD_RELEASE, CMD_START, CMD_STOP, CMD_UPDATE = (1 << k for k in range(5))

# Window offsets
R_CMD, R_CTRL, R_STATUS, R_EPOCH_CNT = 0x000, 0x004, 0x008, 0x00C
R_LAST_TAG_LO, R_LAST_TAG_HI = 0x010, 0x014
R_NEXT_SIDX_LO, R_NEXT_SIDX_HI, R_CP_FRAC, R_CP_POS = 0x0C0, 0x0C4, 0x0C8, 0x0CC
R_EP_CHIP, R_CAR_PHASE, R_CAR_FW, R_CODE_STEP = 0x0D0, 0x0D4, 0x0D8, 0x0DC
# Global block offsets
G_CHAN_INFO, G_HO_CTRL, G_FREE_MASK, G_RUN_MASK = 0x000, 0x004, 0x010, 0x020
G_HO_COUNT, G_HO_FAIL, G_TEMPLATE = 0x030, 0x034, 0x100

# STATUS sticky bits
ST_START_ERR, ST_SHADOW_ERR, ST_CFG_ERR, ST_OVERRUN = (1 << 16), (1 << 17), (1 << 18), (1 << 19)


def _offsets(layout):
    out = {}
    off = 0
    for name, w in layout:
        out[name] = (off, w)
        off += w
    return out


LANE_CFG = _offsets(CFG_LAYOUT)
STATE = _offsets(STATE_LAYOUT)
# acg_trk_cfg_t from its least significant field (bank bits 640 ..)
TRK_LAYOUT = [
    ("profile", 4), ("pll_en", 1), ("fll_en", 1), ("dll_en", 1), ("fll_fold", 1),
    ("bank_mode", 2), ("ovr_carr", 1), ("ovr_code", 1), ("aid_en", 1), ("bs_en", 1),
    ("sc_en", 1), ("fl_en", 1), ("cn0_en", 1), ("sym_en", 1), ("fsel_p", 3), ("fsel_e", 3),
    ("fsel_l", 3), ("rsvd0", 5), ("code_step_nom", 32), ("car_aid", 24), ("rsvd1", 8),
    ("if_fw", 32), ("aid_fw", 32), ("aid_dfw", 32), ("carr_fw_host", 32),
    ("code_step_host", 32),
]
TRK = {k: (640 + o, w) for k, (o, w) in _offsets(TRK_LAYOUT).items()}


def shadow_map():
    """Window offset -> list of (register bit, bank bit, width) of the shadow fields."""
    m = {0x040: [(0, 0, 21)],
         0x044: [(0, LANE_CFG["code_len"][0], 14)],
         0x048: [(0, LANE_CFG["epoch_chips"][0], 18)],
         0x04C: [(0, LANE_CFG["epoch_samples"][0], 24)]}
    for k, (lo, hi) in enumerate((("l1_fb", "l1_out"), ("l1_init", "l1_short"),
                                  ("l2_fb", "l2_out"), ("l2_init", "l2_short"))):
        m[0x050 + 4 * k] = [(0, LANE_CFG[lo][0], 14), (16, LANE_CFG[hi][0], 14)]
    for k in range(4):
        m[0x060 + 4 * k] = [(0, LANE_CFG["sec_code"][0] + 32 * k, 32)]
    for f in range(8):
        m[0x070 + 4 * f] = [(0, LANE_CFG["finger"][0] + 28 * f, 28)]
    m[0x090] = [(0, TRK["profile"][0], 27)]
    m[0x094] = [(0, TRK["code_step_nom"][0], 32)]
    m[0x098] = [(0, TRK["car_aid"][0], 24)]
    for off, name in ((0x09C, "if_fw"), (0x0A0, "aid_fw"), (0x0A4, "aid_dfw"),
                      (0x0A8, "carr_fw_host"), (0x0AC, "code_step_host")):
        m[off] = [(0, TRK[name][0], 32)]
    return m


SHADOW = shadow_map()


def listed_offsets(num_fingers):
    """Shadow offsets the host window (and a template) lists for a configuration: FINGER f
    only for f < num_fingers."""
    return {off for off in SHADOW
            if not 0x070 <= off <= 0x08C or (off - 0x070) // 4 < num_fingers}
SHADOW_RESET = {0x044: 0x3FF, 0x048: 0x3FF, 0x04C: 0xFFC, 0x090: 0x70, 0x094: 0x4000_0000,
                0x098: 0x0002_A8E5, 0x0AC: 0x4000_0000}


def get(v, pos, w):
    return (v >> pos) & ((1 << w) - 1)


def put(v, pos, w, x):
    mask = ((1 << w) - 1) << pos
    return (v & ~mask) | ((x << pos) & mask)


def reg_mask(off):
    m = 0
    for rb, _, w in SHADOW[off]:
        m |= ((1 << w) - 1) << rb
    return m


def bank_write(bank, off, val):
    for rb, bb, w in SHADOW[off]:
        bank = put(bank, bb, w, get(val, rb, w))
    return bank


def bank_read(bank, off):
    v = 0
    for rb, bb, w in SHADOW[off]:
        v |= get(bank, bb, w) << rb
    return v


def bank_reset():
    b = 0
    for off, val in SHADOW_RESET.items():
        b = bank_write(b, off, val)
    return b


def lane_cfg(bank, name):
    return get(bank, *LANE_CFG[name])


def trk_cfg(bank, name):
    return get(bank, *TRK[name])


def cfg_valid(bank, hw):
    """The configuration check of START and of a commit."""
    if lane_cfg(bank, "code_len") < 32 or lane_cfg(bank, "epoch_chips") < 32:
        return False
    if lane_cfg(bank, "code_src") == 1 and (lane_cfg(bank, "code_len") > hw["code_chips"] or
                                            lane_cfg(bank, "mem_slot") >= hw["code_slots"]):
        return False
    if trk_cfg(bank, "ovr_code") and trk_cfg(bank, "code_step_host") == 0:
        return False
    if lane_cfg(bank, "band") >= hw["num_ports"]:
        return False
    return all(trk_cfg(bank, k) < hw["num_fingers"] for k in ("fsel_p", "fsel_e", "fsel_l"))


def st_get(st, name):
    return get(st, *STATE[name])


def st_put(st, name, x):
    return put(st, *STATE[name], x)


@dataclass
class NcoShadow:
    valid: bool = False
    car_fw: int = 0
    code_step: int = 0
    flip: int = 0
    sec_reset: int = 0
    gen: int = 0


@dataclass
class Chan:
    st: int = FREE
    owner: int = OWN_NONE
    gen: int = 0
    upd_pending: bool = False
    apply: bool = False
    sticky: int = 0
    ctrl: int = 0
    shadow: int = field(default_factory=bank_reset)
    active: int = field(default_factory=bank_reset)
    state: int = 0  # acg_lane_state_t as written (host writes, INIT, lane write-backs)
    nco: NcoShadow = field(default_factory=NcoShadow)
    release: bool = False  # a STOPPING channel becomes FREE (release), else IDLE (stop)


class ChanModel:
    def __init__(self, hw):
        self.hw = hw
        self.nch = hw["num_chan"]
        self.tpl = 4 if self.nch >= 64 else 2
        self.ch = [Chan() for _ in range(self.nch)]
        self.templates = [bank_reset() for _ in range(self.tpl)]
        self.listed = listed_offsets(hw["num_fingers"])
        self.ho_count = 0
        self.ho_fail = 0

    # ---------------------------------------------------------------- ownership
    def lowest_free(self):
        for c in range(self.nch):
            if self.ch[c].st == FREE:
                return c
        return None

    def cmd(self, c, bit):
        """Host command; returns err. START's INIT and a stop's completion are done at once
        here (the test waits for them)."""
        ch = self.ch[c]
        if bit == CMD_CLAIM:
            if ch.st != FREE:
                return 1
            ch.st, ch.owner = IDLE, OWN_HOST
            return 0
        if bit == CMD_RELEASE:
            if ch.st in (IDLE, OVERRUN):
                ch.st, ch.owner = FREE, OWN_NONE
            elif ch.st == RUN:
                ch.st = STOPPING
                ch.release = True
            return 0
        if bit == CMD_START:
            if ch.st not in (IDLE, OVERRUN) or not cfg_valid(ch.shadow, self.hw):
                ch.sticky |= ST_START_ERR
                if ch.st in (IDLE, OVERRUN):
                    ch.sticky |= ST_CFG_ERR
                return 1
            ch.active = ch.shadow
            ch.gen = (ch.gen + 1) % 16
            st = ch.state
            st = st_put(st, "acc", 0)
            st = st_put(st, "acc_sat", 0)
            st = st_put(st, "epoch_cnt", 0)
            st = st_put(st, "first", 1)
            st = st_put(st, "init_pending", 1)
            st = st_put(st, "ep_start", 0)
            st = st_put(st, "gen", ch.gen)
            ch.state = st
            ch.upd_pending = False
            ch.apply = False
            ch.nco = NcoShadow()
            ch.st = RUN
            return 0
        if bit == CMD_STOP:
            if ch.st == RUN:
                ch.st = STOPPING
                ch.release = False
            return 0
        if bit == CMD_UPDATE:
            if ch.st == RUN:
                ch.upd_pending = True
            elif ch.st in (IDLE, OVERRUN):
                ch.active = ch.shadow
            return 0
        return 1

    def stop_done(self, c):
        """STOPPING -> IDLE (stop) or FREE (release) once the scheduler is idle."""
        ch = self.ch[c]
        if ch.st == STOPPING:
            if ch.release:
                ch.st, ch.owner = FREE, OWN_NONE
            else:
                ch.st = IDLE

    def handover(self, req):
        """Returns (ok, chan, gen)."""
        c = self.lowest_free()
        if c is None:
            self.ho_fail += 1
            return 0, 0, 0
        ch = self.ch[c]
        b = self.templates[req["tpl"]]
        for name in ("code_src", "boc_en", "mem_slot", "code_len", "band", "l1_fb", "l1_out",
                     "l1_init", "l1_short", "l2_fb", "l2_out", "l2_init", "l2_short"):
            b = put(b, *LANE_CFG[name], req[name])
        ch.active = ch.shadow = b
        ch.gen = (ch.gen + 1) % 16
        st = 0
        st = st_put(st, "next_sidx", req["start"])
        st = st_put(st, "cp_frac", req["cp_frac"])
        st = st_put(st, "car_fw", req["car_fw"])
        st = st_put(st, "code_step", req["code_step"])
        st = st_put(st, "first", 1)
        st = st_put(st, "init_pending", 1)
        st = st_put(st, "gen", ch.gen)
        ch.state = st
        ch.st, ch.owner = RUN, OWN_HW
        ch.upd_pending = ch.apply = False
        ch.nco = NcoShadow()
        self.ho_count += 1
        return 1, c, ch.gen

    # ---------------------------------------------------------------- host window
    def shadow_write(self, c, off, val):
        """Host write of a shadow offset; returns err. An offset not listed answers err and
        writes nothing (no sticky bit)."""
        ch = self.ch[c]
        if off not in self.listed:
            return 1
        if ch.upd_pending:
            ch.sticky |= ST_SHADOW_ERR
            return 1
        ch.shadow = bank_write(ch.shadow, off, val)
        return 0

    def shadow_read(self, c, off):
        """Host read of a shadow offset: (rdata, err); the active bank with CTRL.RD_ACTIVE.
        An offset not listed answers err with rdata 0."""
        if off not in self.listed:
            return 0, 1
        ch = self.ch[c]
        return bank_read(ch.active if ch.ctrl & 1 else ch.shadow, off), 0

    def template_write(self, t, off, val):
        """Write of template t at a window offset; returns err (an offset not listed: err,
        nothing written)."""
        if off not in self.listed:
            return 1
        self.templates[t] = bank_write(self.templates[t], off, val)
        return 0

    def template_read(self, t, off):
        """Read of template t at a window offset: (rdata, err)."""
        if off not in self.listed:
            return 0, 1
        return bank_read(self.templates[t], off), 0

    def status(self, c):
        ch = self.ch[c]
        return (ch.owner | (ch.st << 2) | (int(ch.upd_pending) << 5) | (int(ch.apply) << 6) |
                (ch.gen << 8) | ch.sticky)

    # ---------------------------------------------------------------- context traffic
    def boundary_capture(self, c):
        """First write-back beat with closed = 1 accepted: APPLY = UPD_PENDING."""
        ch = self.ch[c]
        ch.apply = ch.upd_pending

    def write_back(self, c, gen, state):
        ch = self.ch[c]
        if gen != ch.gen or ch.st not in (RUN, STOPPING, OVERRUN):
            return False
        ch.state = state
        return True

    def nco_wb(self, c, gen, car_fw, code_step, flip, sec_reset, no_update):
        ch = self.ch[c]
        if gen != ch.gen or no_update:
            return False
        ch.nco = NcoShadow(True, car_fw, code_step, flip, sec_reset, gen)
        return True

    def load(self, c):
        """Context load: (state, lane configuration) sent to the lane; applies the commit
        and the NCO shadow at an epoch start. Returns (state, lane_cfg, commit_applied,
        commit_refused)."""
        ch = self.ch[c]
        st = ch.state
        applied = refused = False
        if st_get(st, "ep_start"):
            if ch.apply:
                if cfg_valid(ch.shadow, self.hw):
                    ch.active = ch.shadow
                    applied = True
                else:
                    ch.sticky |= ST_CFG_ERR
                    refused = True
                ch.apply = False
                ch.upd_pending = False
            if ch.nco.valid:
                fw = ch.nco.car_fw
                step = ch.nco.code_step
                if trk_cfg(ch.active, "ovr_carr"):
                    fw = trk_cfg(ch.active, "carr_fw_host")
                if trk_cfg(ch.active, "ovr_code"):
                    step = trk_cfg(ch.active, "code_step_host")
                st = st_put(st, "car_fw", fw)
                st = st_put(st, "code_step", step)
                if ch.nco.flip:
                    st = st_put(st, "car_phase", (st_get(st, "car_phase") + (1 << 31)) & MASK32)
                if ch.nco.sec_reset:
                    st = st_put(st, "sec_idx", 0)
                ch.nco.valid = False
            st = st_put(st, "ep_start", 0)
        return st, ch.active & ((1 << 640) - 1), applied, refused

    def engine_read(self, c):
        """Loop engine configuration read: the active bank's words 0, 1 (lane) and 5, 6
        (loop), as beats 8, 9, 13 and 14."""
        act = self.ch[c].active
        return [get(act, BEAT_W * w, BEAT_W) for w in (0, 1, 5, 6)]
