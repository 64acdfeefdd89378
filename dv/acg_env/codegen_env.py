"""Code-generator unit environment (dv/tb/acg_codegen_tb.sv: acg_codegen with acg_code_ram).

CodegenTestBase runs a list of slots through the generator one cycle at a time, the way the
lane drives it: the next context is presented (nxt_valid_i) while the active slot runs, the
first word of a slot enters with swap_i, one word a cycle with adv_i (optional random gaps),
and a slot ends at its word count or at the model's boundary word. Every replica word is
checked against the code-generator model (acg_model.codegen), and the end-of-slot state
(wb_code_o, in the cycle of the slot's last replica word) against the model's state and the
window and LFSR fields that the specification defines for it.

Cycle loop: inputs of a cycle are driven just after the rising edge that starts it, outputs
are read in its read-only phase, a handshake completes when valid and ready are both high.
"""

from dataclasses import dataclass, field

import numpy as np
from cocotb.triggers import ReadOnly, RisingEdge

from acg_env.env_base import PERIOD_CORE_PS, AcgTestBase, RegPortMaster
from acg_model import cfg as acg_cfg
from acg_model import codegen as cg
from acg_model import codes
from acg_model import lane as lm

CODE_RAM_BASE = 0x80000
REP_W = 5
REP_LATENCY = 3  # cycles from adv_i to rep_valid_o
# End-of-slot state of the generator (acg_codegen_pkg::acg_cg_wb_t), least significant first.
CG_WB_LAYOUT = [("cfg_err", 1), ("lfsr2_cnt", 14), ("lfsr1_cnt", 14), ("lfsr2", 14),
                ("lfsr1", 14), ("chip_win", 32), ("ep_chip", 18), ("sec_idx", 7),
                ("cp_idx", 14), ("cp_frac", 32)]


def ca_cfg(prn, **kw):
    """GPS L1 C/A dual-LFSR configuration of a PRN (G2 phase selection typed in codes.py)."""
    c = cg.CodeCfg(code_len=codes.CA_LEN, epoch_chips=codes.CA_LEN,
                   l1_fb=cg.stage_mask(codes.G1_TAPS), l1_out=cg.stage_mask([10]),
                   l1_init=0x3FF, l2_fb=cg.stage_mask(codes.G2_TAPS),
                   l2_out=cg.stage_mask(codes.CA_G2_TAPS[prn]), l2_init=0x3FF)
    for k, v in kw.items():
        setattr(c, k, v)
    return c


def l5_cfg(xb_init, **kw):
    """GPS L5 primary code: XA short-cycled at 8190, XB from its initial state."""
    c = cg.CodeCfg(code_len=codes.L5_LEN, epoch_chips=codes.L5_LEN,
                   l1_fb=cg.stage_mask(codes.L5_XA_TAPS), l1_out=cg.stage_mask([13]),
                   l1_init=0x1FFF, l1_short=codes.L5_XA_SHORT,
                   l2_fb=cg.stage_mask(codes.L5_XB_TAPS), l2_out=cg.stage_mask([13]),
                   l2_init=cg.state_field(xb_init))
    for k, v in kw.items():
        setattr(c, k, v)
    return c


def e5a_cfg(r2_init, **kw):
    """Galileo E5a primary code from its two 14-stage register polynomials."""
    t1 = codes._octal_taps(codes.E5A_R1_OCTAL, 14)
    t2 = codes._octal_taps(codes.E5A_R2_OCTAL, 14)
    c = cg.CodeCfg(code_len=codes.E5A_LEN, epoch_chips=codes.E5A_LEN,
                   l1_fb=cg.stage_mask(t1), l1_out=cg.stage_mask([14]), l1_init=0x3FFF,
                   l2_fb=cg.stage_mask(t2), l2_out=cg.stage_mask([14]),
                   l2_init=cg.state_field(r2_init))
    for k, v in kw.items():
        setattr(c, k, v)
    return c


@dataclass
class Channel:
    """One channel's code configuration and running state in the bench."""

    name: str
    cfg: cg.CodeCfg
    code: np.ndarray
    state: cg.CodeState
    init_pending: int = 1
    lfsr_st: np.ndarray = None
    ref_code: np.ndarray = None  # independent reference chips (finger 0 is the prompt)
    ref_seen: set = field(default_factory=set)  # chip indices checked against ref_code


@dataclass
class Slot:
    chan: Channel
    words: int
    gap: int = 0  # idle cycles before the slot's first word
    adv_gap_prob: float = 0.0
    issued: int = 0
    ended: bool = False


class CodegenTestBase(AcgTestBase):
    CLOCKS = {"clk_i": PERIOD_CORE_PS}
    RESETS = {"rst_ni": "clk_i"}
    WATCHDOG_CYCLES = 200000

    def build_env(self):
        self.cfg_name, self.hw_cfg = acg_cfg.current()
        self.L = self.hw_cfg["lane_smp"]
        self.F = self.hw_cfg["num_fingers"]
        self.mem = {}
        self.reg = RegPortMaster(self.dut, "reg", self.dut.clk_i)
        self.words_checked = 0
        self.boundaries = set()
        self.slots_done = 0

    async def init_inputs(self):
        d = self.dut
        for s in ("nxt_valid_i", "swap_i", "adv_i"):
            getattr(d, s).value = 0
        d.nxt_state_i.value = 0
        d.nxt_cfg_i.value = 0
        self.reg.idle()

    # ---------------------------------------------------------------- memory codes
    async def load_mem(self, slot, chips):
        """Write a memory-code slot through the host window, 32 chips a register."""
        cc = self.hw_cfg["code_chips"]
        full = np.zeros(cc, dtype=np.int8)
        full[:len(chips)] = chips
        self.mem[slot] = full
        for v in range(cc // 32):
            word = 0
            for b in range(32):
                word |= int(full[32 * v + b]) << b
            addr = CODE_RAM_BASE + 4 * (slot * (cc // 32) + v)
            err = await self.reg.write(addr, word)
            if err:
                self.error(f"code RAM write 0x{addr:05x} answered err")

    def channel(self, name, cfg, state, ref_code=None):
        code = cg.primary_code(cfg, self.mem)
        lst = cg.lfsr_states(cfg, cfg.code_len) if cfg.code_src == 0 else None
        return Channel(name=name, cfg=cfg, code=code, state=state, lfsr_st=lst,
                       ref_code=ref_code)

    # ---------------------------------------------------------------- context packing
    def pack_context(self, ch):
        st = lm.LaneState(code=ch.state, init_pending=ch.init_pending, first=0)
        if ch.init_pending:
            # The generator must rebuild these: give it garbage.
            st.chip_win = int(self.rng.integers(0, 1 << 32))
            st.lfsr1 = int(self.rng.integers(0, 1 << 14))
            st.lfsr2 = int(self.rng.integers(0, 1 << 14))
            st.lfsr1_cnt = int(self.rng.integers(0, 1 << 14))
            st.lfsr2_cnt = int(self.rng.integers(0, 1 << 14))
        else:
            f = cg.code_context(ch.cfg, ch.state.cp_idx, ch.code,
                                ch.lfsr_st if ch.lfsr_st is not None else
                                np.zeros((2, ch.cfg.code_len), dtype=np.int64))
            st.chip_win = f["chip_win"]
            st.lfsr1, st.lfsr2 = f["lfsr1"], f["lfsr2"]
            st.lfsr1_cnt, st.lfsr2_cnt = f["lfsr1_cnt"], f["lfsr2_cnt"]
        return lm.pack_state(st), lm.pack_cfg(lm.LaneCfg(code=ch.cfg))

    # ---------------------------------------------------------------- slot runner
    async def run_slots(self, slots, limit=None):
        """Run the slots back to back (a slot's first word enters as soon as its context is
        ready and the previous slot has issued its last word)."""
        d = self.dut
        expect = []  # (slot, word index, WordOut, last-of-slot)
        active = None
        nxt = None  # slot being presented or loaded
        nxt_loaded = False
        presenting = False
        since_swap = 99
        pend = list(slots)
        gap_left = 0
        cycles = 0
        limit = limit or self.WATCHDOG_CYCLES
        while True:
            await RisingEdge(d.clk_i)
            cycles += 1
            if cycles > limit:
                self.error("run_slots: cycle limit")
                return
            # ----- decide and drive this cycle's inputs
            busy_same = (active is not None and pend and pend[0].chan is active.chan and
                         not active.ended and active.issued < active.words)
            if nxt is None and pend and since_swap >= 2 and not busy_same:
                nxt = pend.pop(0)
                nxt_loaded = False
                presenting = True
                st_v, cfg_v = self.pack_context(nxt.chan)
                d.nxt_state_i.value = st_v
                d.nxt_cfg_i.value = cfg_v
                gap_left = nxt.gap
            d.nxt_valid_i.value = int(presenting)
            swap = adv = 0
            active_left = active is not None and not active.ended and \
                active.issued < active.words
            if active_left:
                adv = int(self.rng.random() >= active.adv_gap_prob)
            elif nxt is not None and nxt_loaded:
                if gap_left > 0:
                    gap_left -= 1
                else:
                    swap = adv = 1
            if swap:
                active = nxt
                nxt = None
                since_swap = 0
                self.logger.debug(f"swap to {active.chan.name}")
            else:
                since_swap += 1
            d.swap_i.value = swap
            d.adv_i.value = adv
            if adv:
                ch = active.chan
                if ch.init_pending:
                    ch.init_pending = 0
                p_idx = ch.state.cp_idx
                w = cg.word(ch.cfg, ch.state, self.L, ch.code, self.F)
                ch.state = w.state
                active.issued += 1
                last = bool(w.close) or active.issued >= active.words
                if w.close:
                    active.ended = True
                    self.boundaries.add(w.bpos - 1)
                expect.append((active, active.issued - 1, w, last, p_idx, cycles))
            # ----- sample outputs of this cycle
            await ReadOnly()
            if presenting and int(d.nxt_ready_o.value):
                presenting = False
                nxt_loaded = True
            if int(d.rep_valid_o.value):
                if not expect:
                    self.error("rep_valid_o without a word")
                else:
                    e = expect.pop(0)
                    if cycles - e[5] != REP_LATENCY:
                        self.error(f"{e[0].chan.name} word {e[1]}: replica {cycles - e[5]} "
                                   f"cycles after adv_i, expected {REP_LATENCY}")
                    self.check_word(*e[:5])
            done = (not pend and nxt is None and active is not None and
                    (active.ended or active.issued >= active.words) and not expect)
            if done:
                break
        await RisingEdge(d.clk_i)
        d.adv_i.value = 0
        d.swap_i.value = 0
        d.nxt_valid_i.value = 0

    def check_word(self, slot, idx, w, last, p_idx):
        d = self.dut
        ch = slot.chan
        tag = f"{ch.name} word {idx}"
        rep = int(d.rep_o.value)
        mask = int(d.mask_o.value)
        emask = sum(b << n for n, b in enumerate(w.mask))
        self.words_checked += 1
        if mask != emask:
            self.error(f"{tag}: mask 0x{mask:x} expected 0x{emask:x}")
        close = int(d.close_o.value)
        if close != w.close:
            self.error(f"{tag}: close {close} expected {w.close}")
        if w.close:
            bpos = int(d.bpos_o.value)
            if bpos != w.bpos:
                self.error(f"{tag}: bpos {bpos} expected {w.bpos}")
        for f in range(self.F):
            for n in range(self.L):
                if not w.mask[n]:
                    continue
                raw = (rep >> (REP_W * (f * self.L + n))) & 0x1F
                got = raw - 32 if raw & 0x10 else raw
                if got != int(w.rep[f][n]):
                    self.error(f"{tag}: R[{f}][{n}] = {got} expected {int(w.rep[f][n])}")
        # Prompt chips against the independent reference code (finger 0 is the prompt, no
        # secondary code or BOC): the DUT's R[0][n] is -1 for chip 1 and +1 for chip 0.
        if ch.ref_code is not None:
            for n in range(self.L):
                if not w.mask[n]:
                    continue
                i = (p_idx + w.c[n]) % ch.cfg.code_len
                raw = (rep >> (REP_W * n)) & 0x1F
                got = 1 if raw == 0x1F else (0 if raw == 1 else None)
                if got != int(ch.ref_code[i]):
                    self.error(f"{tag}: prompt chip {i} = {got} (R = {raw:#x}), reference "
                               f"{int(ch.ref_code[i])}")
                ch.ref_seen.add(i)
        if last:
            self.slots_done += 1
            self.check_wb(slot, w)

    def check_wb(self, slot, w):
        ch = slot.chan
        got = lm._unpack(CG_WB_LAYOUT, int(self.dut.wb_code_o.value))
        st = w.state
        exp = dict(cp_frac=st.cp_frac, cp_idx=st.cp_idx, sec_idx=st.sec_idx,
                   ep_chip=st.ep_chip, cfg_err=ch.cfg.cfg_err(self.F))
        f = cg.code_context(ch.cfg, st.cp_idx, ch.code,
                            ch.lfsr_st if ch.lfsr_st is not None else
                            np.zeros((2, ch.cfg.code_len), dtype=np.int64))
        exp["chip_win"] = f["chip_win"]
        fields = list(exp)
        if ch.cfg.code_src == 0:
            for k in ("lfsr1", "lfsr2", "lfsr1_cnt", "lfsr2_cnt"):
                exp[k] = f[k]
                fields.append(k)
        for k in fields:
            if int(got[k]) != int(exp[k]):
                self.error(f"{ch.name} end of slot: wb {k} = 0x{int(got[k]):x} "
                           f"expected 0x{int(exp[k]):x}")



def round_robin(channels, words_each, rng, min_len=8, max_len=48, adv_gap_prob=0.0,
                gap_max=0, words_of=None):
    """Slots of random length (min_len .. max_len words) that visit the channels in turn
    until each has been given words_each words, or words_of(channel) words where that is
    given (a slot may end early at a boundary, so a channel then gets more slots)."""
    slots = []
    given = {id(c): 0 for c in channels}
    want = {id(c): (words_each if words_of is None else words_of(c)) for c in channels}
    while any(given[id(c)] < want[id(c)] for c in channels):
        for c in channels:
            if given[id(c)] >= want[id(c)]:
                continue
            n = int(rng.integers(min_len, max_len + 1))
            gap = int(rng.integers(0, gap_max + 1)) if gap_max else 0
            slots.append(Slot(chan=c, words=n, gap=gap, adv_gap_prob=adv_gap_prob))
            given[id(c)] += n
    return slots


def prompt_fingers(num_fingers, extra):
    """Finger 0 the prompt, then the given finger tap lists."""
    return ([[cg.tap(8, 1)]] + list(extra))[:num_fingers]
