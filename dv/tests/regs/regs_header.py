"""Top level: the software register header (sw/acg_regs.h) against acg_top, through AXI4-Lite.

The header is parsed here: its block bases, register offsets (with their access types from
the comment after each offset), reset values and field masks. Every register of the header
is read at its address in each instance the test visits and must answer OKAY; a register
with a reset value in the header must read it (config-dependent values from the _MAIN or
_SMALL macro; FREE_MASK from the channel count). Then the read/write behaviour: RW and RW*
registers take patterns and read back the written bits under the union of the header's
field masks (with the specification's clamps and range rules, below), RO registers ignore
writes, W1C registers read 0 after a write of ones when nothing is pending, WO and W1S
registers read 0. Channel-window registers are written in a claimed (IDLE) channel, job
descriptors in an EMPTY entry without VALID. Registers whose write has a side effect
(commands, ring and port enables) are only read; they are listed in NOT_WRITTEN with the
reason.

Instances visited: every port, ring, band, profile 0 and the last, descriptors 0 and the
last, channels 0, 1 and the last, and the first and last index of each indexed register; a
register of the header without an index range here fails the test. The front end's notch
registers are visited for the configuration's notches (INTF_STAT.NOTCHES), and the notch
offsets of the notches it does not have (up to ACG_FE_NOTCH_MAX) must answer SLVERR.
"""

import os
import re
from pathlib import Path

import pyuvm

from acg_env.regs_env import OKAY, SLVERR, RegsTestBase

ROOT = Path(__file__).resolve().parents[3]
HEADER = ROOT / "sw" / "acg_regs.h"

# Figures of the shipped configurations that fix instance counts (register map, unit
# chapters)
CFG_COUNTS = {
    "main": dict(ports=4, chans=128, fingers=8, lanes=2, sections=16, rd_ports=4, tpl=4,
                 nprof=8, jq_depth=16, code_words=64 * 128, fe_taps=16, fe_max_decim=32,
                 fe_notches=2, fe_mon_points=256, small=False),
    "small": dict(ports=1, chans=8, fingers=4, lanes=1, sections=2, rd_ports=3, tpl=2,
                  nprof=4, jq_depth=4, code_words=4 * 128, fe_taps=8, fe_max_decim=32,
                  fe_notches=1, fe_mon_points=64, small=True),
}

# Registers the test reads but does not write, and why
NOT_WRITTEN = {
    "ACG_RING_CTRL": "EN starts the ring (BASE, SIZE, WR_IDX become read-only)",
    "ACG_FE_CMD": "APPLY and CLR_CNT are commands",
    "ACG_CHAN_CMD": "channel commands (CLAIM and RELEASE are used around the window test)",
    "ACG_SCHED_CNT_CLR": "command",
    "ACG_JQ_CANCEL": "command",
    "ACG_JQ_ABORT": "command",
    "ACG_PROF_COMMIT": "command",
    "ACG_TRK_CNT_CLR": "command",
    "ACG_IRQ_SET": "sets interrupt status bits (regs_irq covers it)",
    "ACG_SNAP_CMD": "START and ABORT are commands",
}

# Writable bits of registers without field macros of their own in the header
SHARED_MASKS = {
    "ACG_IRQ_ENABLE": "ACG_IRQ_DEFINED_MASK",
    "ACG_CHAN_L1_TAPS": ("ACG_CHAN_LFSR_TAPS_FB_MASK", "ACG_CHAN_LFSR_TAPS_OUT_MASK"),
    "ACG_CHAN_L2_TAPS": ("ACG_CHAN_LFSR_TAPS_FB_MASK", "ACG_CHAN_LFSR_TAPS_OUT_MASK"),
    "ACG_CHAN_L1_INIT": ("ACG_CHAN_LFSR_INIT_INIT_MASK", "ACG_CHAN_LFSR_INIT_SHORT_MASK"),
    "ACG_CHAN_L2_INIT": ("ACG_CHAN_LFSR_INIT_INIT_MASK", "ACG_CHAN_LFSR_INIT_SHORT_MASK"),
    "ACG_JQ_DESC_L1_TAPS": ("ACG_CHAN_LFSR_TAPS_FB_MASK", "ACG_CHAN_LFSR_TAPS_OUT_MASK"),
    "ACG_JQ_DESC_L2_TAPS": ("ACG_CHAN_LFSR_TAPS_FB_MASK", "ACG_CHAN_LFSR_TAPS_OUT_MASK"),
    "ACG_JQ_DESC_L1_INIT": ("ACG_CHAN_LFSR_INIT_INIT_MASK", "ACG_CHAN_LFSR_INIT_SHORT_MASK"),
    "ACG_JQ_DESC_L2_INIT": ("ACG_CHAN_LFSR_INIT_INIT_MASK", "ACG_CHAN_LFSR_INIT_SHORT_MASK"),
    "ACG_CHAN_FINGER": "ACG_CHAN_FINGER_MASK",
    "ACG_FE_COEF": "ACG_FE_COEF_VALUE_MASK",
    "ACG_CHAN_NEXT_SIDX_HI": "ACG_CHAN_NEXT_SIDX_HI_SIDX_MASK",
    "ACG_JQ_DESC_START_HI": "ACG_JQ_DESC_START_HI_SIDX_MASK",
}

PATTERNS = (0xFFFF_FFFF, 0xA5A5_A5A5, 0x5A5A_5A5A)


# ------------------------------------------------------------------------------ header parse
def c_expr(text, args=(), vals=()):
    """Value of a header macro body: integer constants, casts, + - * / % and parentheses."""
    e = re.sub(r"\(uint32_t\)", "", text)
    e = re.sub(r"\b(0x[0-9A-Fa-f]+|\d+)u\b", r"\1", e)
    for a, v in zip(args, vals):
        e = re.sub(rf"\b{a}\b", str(v), e)
    e = e.replace("/", "//")
    if not re.fullmatch(r"[0-9A-Fa-fx+\-*/%() ]+", e):
        raise ValueError(f"cannot evaluate '{text}'")
    return eval(e)  # noqa: S307 - digits and operators only (checked above)


class Header:
    """Blocks, registers, reset values and masks of sw/acg_regs.h."""

    REG_RE = re.compile(r"#define (ACG_\w+?)(?:\(([\w, ]+)\))?\s+(.+?)\s*/\* "
                        r"(RW\*|RW|RO/W1C|RO|WO|W1C|W1S)(?=[\s(])[^*]*\*/\s*$")
    BASE_RE = re.compile(r"#define (ACG_\w+_BASE)(?:\((\w+)\))?\s+(.+?)\s*$")
    VAL_RE = re.compile(r"#define (ACG_\w+)\s+(0x[0-9A-Fa-f]+|\d+)u\s*(?:/\*.*)?$")

    def __init__(self, path):
        text = path.read_text().replace("\\\n", " ")
        self.regs = {}  # name -> (args, expr, access)
        self.bases = {}  # prefix -> (args, expr)
        self.vals = {}
        for line in text.splitlines():
            m = self.REG_RE.match(line)
            if m:
                args = tuple(a.strip() for a in m.group(2).split(",")) if m.group(2) else ()
                self.regs[m.group(1)] = (args, m.group(3), m.group(4))
                continue
            m = self.BASE_RE.match(line)
            if m:
                self.bases[m.group(1)[:-4]] = ((m.group(2),) if m.group(2) else (), m.group(3))
                continue
            m = self.VAL_RE.match(line)
            if m:
                self.vals[m.group(1)] = int(m.group(2), 0)

    def block(self, name):
        """The base prefix of a register: the longest block prefix the name starts with."""
        pre = [p for p in self.bases if name.startswith(p)]
        if not pre:
            raise KeyError(f"register {name} has no block base in the header")
        return max(pre, key=len)

    def base(self, prefix, inst):
        args, expr = self.bases[prefix]
        return c_expr(expr, args, (inst,) if args else ())

    def offset(self, name, idx):
        args, expr, _ = self.regs[name]
        return c_expr(expr, args, idx)

    def reset(self, name, cfg):
        for key in (f"{name}_RESET_{cfg.upper()}", f"{name}_RESET"):
            if key in self.vals:
                return self.vals[key]
        return None

    def mask(self, name):
        """Writable bits: the union of the register's field masks (or the shared masks)."""
        if name in SHARED_MASKS:
            names = SHARED_MASKS[name]
            names = (names,) if isinstance(names, str) else names
            m = 0
            for n in names:
                m |= self.vals[n]
            return m
        return self.field_masks().get(name, 0) or 0xFFFF_FFFF

    def field_masks(self):
        """Register -> union of the <REG>_<FIELD>_MASK values; a mask belongs to the longest
        register name it starts with (ACG_CHAN_CODE_STEP_NOM_... is not ACG_CHAN_CODE_STEP)."""
        if not hasattr(self, "_masks"):
            self._masks = {}
            for k, v in self.vals.items():
                if not k.endswith("_MASK"):
                    continue
                owners = [r for r in self.regs if k.startswith(r + "_")]
                if owners:
                    r = max(owners, key=len)
                    self._masks[r] = self._masks.get(r, 0) | v
        return self._masks


# ------------------------------------------------------------------------------ the test
@pyuvm.test()
class RegsHeader(RegsTestBase):
    SEED = 307
    WATCHDOG_CYCLES = 600000

    def build_env(self):
        super().build_env()
        self.h = Header(HEADER)
        self.n = CFG_COUNTS[os.environ.get("ACG_CFG", "main")]
        self.visits = 0
        self.unanswered = set()

    # instances of the blocks and index ranges of the indexed registers
    def instances(self, prefix):
        n = self.n
        chans = sorted({0, 1, n["chans"] - 1})
        table = {
            "ACG_FE_": range(n["ports"]), "ACG_RING_": range(4),
            "ACG_SBUF_BAND_": range(n["ports"]), "ACG_CHAN_": chans,
            "ACG_PROF_": sorted({0, n["nprof"] - 1}), "ACG_TRK_ST_": chans,
            "ACG_JQ_DESC_": sorted({0, n["jq_depth"] - 1}),
        }
        if prefix in table:
            return list(table[prefix])
        if self.h.bases[prefix][0]:
            raise KeyError(f"block {prefix} has an instance index but no range in this test")
        return [None]

    def indices(self, name):
        n = self.n
        args = self.h.regs[name][0]
        if not args:
            return [()]
        ends = lambda k: sorted({0, k - 1})  # noqa: E731
        chans = sorted({0, 1, n["chans"] - 1})
        # channel bit masks: the words that hold existing channels (32 channels a word)
        words = [(j,) for j in range((n["chans"] + 31) // 32)]
        table = {
            "ACG_FE_HIST_IN": [(c, m) for c in (0, 1) for m in ends(8)],
            "ACG_FE_HIST_OUT": [(c, m) for c in (0, 1) for m in ends(8)],
            "ACG_FE_COEF": [(r, p) for r in ends(n["fe_max_decim"]) for p in ends(n["fe_taps"])],
            "ACG_FE_DET_ENTRY": [(i,) for i in ends(self.h.vals["ACG_FE_DET_ENTRIES"])],
            "ACG_FE_NOTCH_CTRL": [(j,) for j in ends(n["fe_notches"])],
            "ACG_FE_NOTCH_FREQ": [(j,) for j in ends(n["fe_notches"])],
            "ACG_FE_NOTCH_STAT": [(j,) for j in ends(n["fe_notches"])],
            "ACG_FE_NOTCH_THETA": [(j,) for j in ends(n["fe_notches"])],
            "ACG_SBUF_RD_OVR_COUNT": [(r,) for r in range(n["rd_ports"])],
            "ACG_CHAN_SEC_CODE": [(k,) for k in range(4)],
            "ACG_CHAN_FINGER": [(f,) for f in range(n["fingers"])],
            "ACG_CHAN_GLB_FREE_MASK": words,
            "ACG_CHAN_GLB_RUN_MASK": words,
            "ACG_SCHED_BAND_DECIM": [(b,) for b in range(n["ports"])],
            "ACG_SCHED_BAND_T0": [(b,) for b in range(n["ports"])],
            "ACG_SCHED_BUSY_LO": [(x,) for x in range(n["lanes"])],
            "ACG_SCHED_BUSY_HI": [(x,) for x in range(n["lanes"])],
            "ACG_SCHED_WORDS_LO": [(x,) for x in range(n["lanes"])],
            "ACG_SCHED_WORDS_HI": [(x,) for x in range(n["lanes"])],
            "ACG_SCHED_OVR_MASK": words,
            "ACG_SCHED_CHAN_ST": [(c,) for c in chans],
            "ACG_SCHED_CHAN_PTR_START_LO": [(c,) for c in chans],
            "ACG_SCHED_CHAN_PTR_START_HI": [(c,) for c in chans],
            "ACG_SCHED_CHAN_PTR_BEST_LO": [(c,) for c in chans],
            "ACG_SCHED_CHAN_PTR_BEST_HI": [(c,) for c in chans],
            "ACG_ACQ_GRP_L2": [(g,) for g in sorted({1, n["sections"] - 1})],
            "ACG_ACQ_SEC_CODE": [(0,), (3,)],
            "ACG_ACQ_SEC_CODE_G": [(g, w) for g in sorted({0, n["sections"] - 1})
                                   for w in (0, 3)],
            "ACG_ACQ_SEC_CFG": [(g,) for g in sorted({1, n["sections"] - 1})],
            "ACG_PROF_COEF": [(b, j) for b in (0, 1) for j in range(7)],
            "ACG_LOCK_CHG_MASK": words,
            "ACG_LOCK_CH_LOCK": [(c,) for c in chans],
            "ACG_LOCK_CH_CN0": [(c,) for c in chans],
            "ACG_LOCK_CH_FL": [(c,) for c in chans],
            "ACG_LOCK_CH_FLCNT": [(c,) for c in chans],
            "ACG_CODE_WORD": [(v,) for v in sorted({0, 1, n["code_words"] - 128,
                                                     n["code_words"] - 1})],
        }
        if name not in table:
            raise KeyError(f"indexed register {name} has no index range in this test")
        return table[name]

    def addresses(self, name):
        """(address, label) of every visited instance of a register."""
        prefix = self.h.block(name)
        out = []
        for inst in self.instances(prefix):
            for idx in self.indices(name):
                a = self.h.base(prefix, inst) + self.h.offset(name, idx)
                lab = name + (f"[{inst}]" if inst is not None else "") + \
                    (str(idx) if idx else "")
                out.append((a, lab))
        return out

    def expected_reset(self, name, idx):
        if name == "ACG_CHAN_GLB_FREE_MASK":
            free = max(0, min(32, self.n["chans"] - 32 * idx[0]))
            return (1 << free) - 1
        return self.h.reset(name, self.cfg)

    async def read(self, addr, what):
        self.visits += 1
        data, r = await self.axil.read32(addr)
        if r != OKAY:
            self.error(f"{what} (0x{addr:05x}) read answered {r}")
        return data

    async def write(self, addr, value, what, resp=OKAY):
        r = await self.axil.write32(addr, value)
        if r != resp:
            self.error(f"{what} (0x{addr:05x}) write of 0x{value:08x} answered {r}, "
                       f"expected {resp}")

    async def check_resets(self):
        for name in sorted(self.h.regs):
            prefix = self.h.block(name)
            for inst in self.instances(prefix):
                for idx in self.indices(name):
                    addr = self.h.base(prefix, inst) + self.h.offset(name, idx)
                    what = name + (f"[{inst}]" if inst is not None else "") + \
                        (str(idx) if idx else "")
                    errs = len(self.errors)
                    data = await self.read(addr, what)
                    if len(self.errors) > errs:
                        self.unanswered.add(name)
                        continue
                    acc = self.h.regs[name][2]
                    exp = 0 if acc in ("WO", "W1S") else self.expected_reset(name, idx)
                    if exp is not None and data != exp:
                        self.error(f"{what} (0x{addr:05x}) reads 0x{data:08x}, header reset "
                                   f"0x{exp:08x}")

    def readback(self, name, v, size_log2):
        """The value a register reads after a write of v (register rules of the chapters)."""
        m = self.h.mask(name)
        x = v & m
        if name == "ACG_RING_SIZE":
            x = min(max(x, 12), 24)
        elif name in ("ACG_RING_WR_IDX", "ACG_RING_RD_IDX"):
            x &= (1 << size_log2) - 1
        elif name == "ACG_RING_BURST":
            ln = min(max(x & 0x1F, 1), 16)
            x = (x & ~0x1F) | ln
        elif name == "ACG_FE_CTRL" and self.n["small"]:
            x |= self.h.vals["ACG_FE_CTRL_FMT2_MASK"]  # read-only 1 with 2-bit samples
        elif name == "ACG_FE_COEF":
            x = x - (1 << 12) if x >> 11 else x
            x &= 0xFFFF_FFFF
        return x

    def pattern_value(self, name, p):
        """The written value for pattern p; values the unit would refuse are brought into
        their stated range (front end, sections 12.4 and 12.5), and bits with side effects
        are left 0."""
        if name == "ACG_FE_CTRL":
            return p & ~self.h.vals["ACG_FE_CTRL_EN_MASK"]
        if name == "ACG_FE_DECIM":
            return {0xFFFF_FFFF: self.n["fe_max_decim"], 0xA5A5_A5A5: 5,
                    0x5A5A_5A5A: 26}[p]
        if name == "ACG_FE_BLANK_WIN":
            return {0xFFFF_FFFF: 4, 0xA5A5_A5A5: 1, 0x5A5A_5A5A: 2}[p]
        if name in ("ACG_FE_AGC_IN_WIN", "ACG_FE_AGC_OUT_WIN"):
            return p & 0xFFFF
        v = self.h.vals
        if name == "ACG_FE_NOTCH_CFG":
            # K within its range, STEP at most its maximum (front end, section 12.2)
            k = min(max(p & v["ACG_FE_NOTCH_CFG_K_MASK"], v["ACG_FE_NOTCH_CFG_K_MIN"]),
                    v["ACG_FE_NOTCH_CFG_K_MAX"])
            step = min((p & v["ACG_FE_NOTCH_CFG_STEP_MASK"]) >> v["ACG_FE_NOTCH_CFG_STEP_SHIFT"],
                       v["ACG_FE_NOTCH_CFG_STEP_MAX"])
            keep = ~(v["ACG_FE_NOTCH_CFG_K_MASK"] | v["ACG_FE_NOTCH_CFG_STEP_MASK"])
            return (p & keep & 0xFFFF_FFFF) | k | (step << v["ACG_FE_NOTCH_CFG_STEP_SHIFT"])
        if name == "ACG_FE_HYST_CNT":
            x = p
            for f in ("ENG_CNT", "REL_CNT"):
                m = v[f"ACG_FE_HYST_CNT_{f}_MASK"]
                if not x & m:
                    x |= v["ACG_FE_HYST_CNT_CNT_MIN"] << v[f"ACG_FE_HYST_CNT_{f}_SHIFT"]
            return x
        if name == "ACG_FE_MON_CTRL":
            m, sh = v["ACG_FE_MON_CTRL_AVG_MASK"], v["ACG_FE_MON_CTRL_AVG_SHIFT"]
            avg = min((p & m) >> sh, v["ACG_FE_MON_CTRL_AVG_MAX"])
            return (p & ~m & 0xFFFF_FFFF) | (avg << sh)
        if name == "ACG_FE_MON_INT":
            # a multiple of R_STEP within [R_MIN, R_MAX] of this configuration
            m = v["ACG_FE_MON_INT_R_MASK"]
            r = (p & m) & ~(v["ACG_FE_MON_INT_R_STEP"] - 1)
            r_min = v["ACG_FE_MON_INT_R_MIN_SMALL" if self.n["small"] else
                      "ACG_FE_MON_INT_R_MIN_MAIN"]
            r = min(max(r, r_min), v["ACG_FE_MON_INT_R_MAX"])
            return (p & ~m & 0xFFFF_FFFF) | r
        if name == "ACG_FE_MON_IDX":
            m = v["ACG_FE_MON_IDX_K_MASK"]
            return (p & ~m & 0xFFFF_FFFF) | (p & (self.n["fe_mon_points"] - 1))
        if name == "ACG_FE_NOTCH_CTRL":
            m = v["ACG_FE_NOTCH_CTRL_MODE_MASK"]
            mode = min(p & m, v["ACG_FE_NOTCH_CTRL_MODE_AUTO"])  # MODE 3 is reserved
            return (p & ~m & 0xFFFF_FFFF) | mode
        if name == "ACG_JQ_DESC_CTRL":
            return p & ~self.h.vals["ACG_JQ_DESC_CTRL_VALID_MASK"]
        if name == "ACG_PWR_CTRL":
            return p & ~self.h.vals["ACG_PWR_CTRL_EN_MASK"]
        if name == "ACG_PWR_REF":
            # REF_CHAN of an existing channel, REF_BAND of an existing band
            return (p & (self.n["chans"] - 1)) | ((p >> 8) % self.n["ports"]) << 8
        return p

    async def check_rw_one(self, name, addr, what, size_log2=12):
        if name in self.unanswered:
            return  # reported once, at its read after reset
        acc = self.h.regs[name][2]
        rst = self.h.reset(name, self.cfg)
        if acc in ("RW", "RW*"):
            for p in PATTERNS:
                v = self.pattern_value(name, p)
                await self.write(addr, v, what)
                exp = self.readback(name, v, size_log2)
                got = await self.read(addr, what)
                if got != exp:
                    self.error(f"{what} (0x{addr:05x}): wrote 0x{v:08x}, read 0x{got:08x}, "
                               f"expected 0x{exp:08x} (writable 0x{self.h.mask(name):08x})"
                               f"")
            if rst is not None:
                await self.write(addr, rst, f"{what} restore")
        elif acc == "RO" and rst is not None:
            before = await self.read(addr, what)
            await self.write(addr, ~before & 0xFFFF_FFFF, what)
            got = await self.read(addr, what)
            if got != before:
                self.error(f"{what} (0x{addr:05x}) RO changed by a write: 0x{before:08x} "
                           f"to 0x{got:08x}")
        elif acc in ("W1C", "RO/W1C") and rst == 0:
            await self.write(addr, 0xFFFF_FFFF, what)
            got = await self.read(addr, what)
            if got != 0:
                self.error(f"{what} (0x{addr:05x}) reads 0x{got:08x} after a W1C write")

    async def check_rw(self):
        h = self.h
        chan_win = [n for n in h.regs if h.block(n) == "ACG_CHAN_"]
        for name in sorted(h.regs):
            if name in NOT_WRITTEN or name in chan_win:
                continue
            if name == "ACG_GLB_CG_EN":
                continue  # written last: gating a unit blocks its register responses
            addrs = self.addresses(name)
            # first and last instance of multi-instance blocks
            for addr, what in sorted({addrs[0], addrs[-1]}):
                await self.check_rw_one(name, addr, what)
        # channel window: registers are writable in an owned, stopped channel
        c = self.n["chans"] - 1
        base = h.base("ACG_CHAN_", c)
        cmd = base + h.offset("ACG_CHAN_CMD", ())
        await self.write(base + h.offset("ACG_CHAN_CODE_CFG", ()), 0, "CODE_CFG of a FREE "
                         "channel", resp=SLVERR)
        await self.write(cmd, h.vals["ACG_CHAN_CMD_CLAIM_MASK"], f"CLAIM channel {c}")
        st = await self.read(base + h.offset("ACG_CHAN_STATUS", ()), "STATUS after CLAIM")
        if (st >> 2) & 7 != h.vals["ACG_CHAN_STATUS_STATE_IDLE"] or st & 3 != 1:
            self.error(f"channel {c} STATUS 0x{st:08x} after CLAIM: not IDLE, host-owned")
        for name in sorted(chan_win):
            if name in NOT_WRITTEN or h.regs[name][2] not in ("RW", "RW*"):
                continue
            for idx in self.indices(name):
                await self.check_rw_one(name, base + h.offset(name, idx),
                                        f"{name}[{c}]{idx if idx else ''}")
        await self.write(cmd, h.vals["ACG_CHAN_CMD_RELEASE_MASK"], f"RELEASE channel {c}")
        # templates: the shadow fields at the window offsets
        t = self.n["tpl"] - 1
        tbase = h.base("ACG_CHAN_TPL_", t)
        first, last = h.vals["ACG_CHAN_SHADOW_FIRST"], h.vals["ACG_CHAN_SHADOW_LAST"]
        for name in sorted(chan_win):
            for idx in self.indices(name):
                off = h.offset(name, idx)
                if first <= off <= last:
                    what = f"template {t} {name}{idx if idx else ''}"
                    rst = h.reset(name, self.cfg)
                    got = await self.read(tbase + off, what)
                    if rst is not None and got != rst:
                        self.error(f"{what} reads 0x{got:08x}, header reset 0x{rst:08x}")
                    await self.check_rw_one(name, tbase + off, what)
        # clock-gate enables last, restored to all clocks running
        await self.check_rw_one("ACG_GLB_CG_EN", h.base("ACG_GLB_", None)
                                + h.offset("ACG_GLB_CG_EN", ()), "ACG_GLB_CG_EN")

    async def check_absent_notches(self):
        """Notch offsets of notches the configuration does not have answer SLVERR (front end,
        section 12.2), on every port."""
        h = self.h
        for port in self.instances("ACG_FE_"):
            for j in range(self.n["fe_notches"], h.vals["ACG_FE_NOTCH_MAX"]):
                for name in ("ACG_FE_NOTCH_CTRL", "ACG_FE_NOTCH_FREQ", "ACG_FE_NOTCH_STAT",
                             "ACG_FE_NOTCH_THETA"):
                    addr = h.base("ACG_FE_", port) + h.offset(name, (j,))
                    self.visits += 1
                    _, r = await self.axil.read32(addr)
                    if r != SLVERR:
                        self.error(f"{name}[{port}]({j}) (0x{addr:05x}), a notch beyond "
                                   f"the configuration's {self.n['fe_notches']}, read "
                                   f"answered {r}, expected SLVERR")

    async def body(self):
        h = self.h
        if len(h.regs) < 150 or not h.bases:
            self.error(f"header parse found only {len(h.regs)} registers, {len(h.bases)} "
                       f"blocks")
        for name in h.regs:
            h.block(name)  # every register belongs to a block
        await self.check_resets()
        n_reset = self.visits
        await self.check_rw()
        await self.check_absent_notches()
        await self.check_axil_counts()
        for e in self.errors[20:]:
            self.logger.error(e)  # the base class logs the first 20
        self.logger.info(f"header registers {len(h.regs)}, blocks {len(h.bases)}, reads at "
                         f"reset {n_reset}, reads in all {self.visits}")
