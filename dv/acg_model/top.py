"""Top-level orchestration of the reference model: "program the block like this, feed these RF
samples, expect these epoch records in ring 0".

It composes the unit models (signal, fe, codegen, lane, trk; the scheduler only sizes slots and
never changes a result) into:
- the register programming of a tracking run as (address, value) writes: front-end port,
  loop profile, scheduler, memory-code slots, ring 0, channel window (shadow bank, state
  registers, commands);
- the band samples of a port (front-end model on the RF codes as sent, no word dropped);
- a closed-loop channel: from the host-written state, epoch after epoch: lane accumulation up
  to the boundary, loop engine (discriminators, filters, record), NCO write-back applied at
  the next epoch start with any host commit captured at that boundary (channel chapter,
  shadow rule and NCO write-back rule), overrun close of a stopped channel.

Written from the chapters "Numeric formats and record layouts", "Channel state", "Channel
scheduler", "Correlator lane", "Code generator", "Tracking-loop engine", "Results DMA" and the
register map. Readings taken where the text leaves a choice (reported with the tests):
- The lock unit's response is that of the lock-unit model (acg_model.lock) of the channel's
  lock requests, and the engine's bank follows the model's pessimistic lock after the
  previous epoch (pess_lock_i). Each ChannelModel has its own lock model unless one is shared
  (lock=): channels whose bit synchronizations compete for the search contexts need the
  shared model and their requests in the block's order, which a per-channel run does not
  give; the tests keep such channels within the BS_CTX contexts.
- GEN after the first START since reset is 1 (STATUS.GEN resets to 0, START adds 1).
- Band sample index 0 is the first sample the front end produces after its enable (the write
  index of a band starts at 0 after reset).
"""

import math
from dataclasses import dataclass, replace

import numpy as np

from . import codegen as cg
from . import fe as fem
from . import lane as lanem
from . import lock as lockm
from . import pwr as pwrm
from . import signal as sg
from . import trk as trkm

MASK32 = (1 << 32) - 1
MASK48 = (1 << 48) - 1

# ------------------------------------------------------------------------------------------
# Register map (register map chapter and unit chapters), byte addresses
# ------------------------------------------------------------------------------------------
FE_BASE = 0x10000
FE_STRIDE = 0x1000
SBUF_BASE = 0x20000
CHAN_BASE = 0x40000
CHAN_STRIDE = 0x100
SCHED_BASE = 0x60000
CODE_RAM_BASE = 0x80000
TRK_BASE = trkm.TRK_BASE
TRK_GLB = trkm.GLB_BASE
IRQ_STATUS = 0x00100
IRQ_ENABLE = 0x00104
IRQ_LINES = 0x00110
IRQB_RING_THRESH = 4
IRQB_RING_ERR = 16
IRQB_CHAN_OVERRUN = 24
IRQB_SBUF_OVERRUN = 25
IRQB_REC_DROP = 26
IRQ_LINE_ERROR = 3

# Channel window offsets (channel chapter, host window)
CH_CMD = 0x000
CH_CTRL = 0x004
CH_STATUS = 0x008
CH_EPOCH_CNT = 0x00C
CH_LAST_TAG_LO = 0x010
CH_LAST_TAG_HI = 0x014
CH_CODE_CFG = 0x040
CH_CODE_LEN = 0x044
CH_EPOCH_CHIPS = 0x048
CH_EPOCH_SAMPLES = 0x04C
CH_L1_TAPS = 0x050
CH_L1_INIT = 0x054
CH_L2_TAPS = 0x058
CH_L2_INIT = 0x05C
CH_SEC_CODE = 0x060
CH_FINGER = 0x070
CH_LOOP_CTRL = 0x090
CH_CODE_STEP_NOM = 0x094
CH_CAR_AID = 0x098
CH_IF_FW = 0x09C
CH_AID_FW = 0x0A0
CH_AID_DFW = 0x0A4
CH_CARR_FW_HOST = 0x0A8
CH_CODE_STEP_HOST = 0x0AC
CH_NEXT_SIDX_LO = 0x0C0
CH_NEXT_SIDX_HI = 0x0C4
CH_CP_FRAC = 0x0C8
CH_CP_POS = 0x0CC
CH_EP_CHIP = 0x0D0
CH_CAR_PHASE = 0x0D4
CH_CAR_FW = 0x0D8
CH_CODE_STEP = 0x0DC

CMD_CLAIM = 1 << 0
CMD_RELEASE = 1 << 1
CMD_START = 1 << 2
CMD_STOP = 1 << 3
CMD_UPDATE = 1 << 4

# STATUS fields
ST_FREE, ST_IDLE, ST_INIT, ST_RUN, ST_STOPPING, ST_OVERRUN = range(6)
STATUS_UPD_PENDING = 1 << 5
STATUS_APPLY = 1 << 6
STATUS_START_ERR = 1 << 16
STATUS_SHADOW_ERR = 1 << 17
STATUS_CFG_ERR = 1 << 18
STATUS_OVERRUN = 1 << 19


def status_state(v):
    return (v >> 2) & 7


def status_gen(v):
    return (v >> 8) & 0xF


def chan_addr(c, off):
    return CHAN_BASE + CHAN_STRIDE * c + off


# ------------------------------------------------------------------------------------------
# Setup of a run
# ------------------------------------------------------------------------------------------
@dataclass
class PortSetup:
    """One front-end port: static and dynamic settings (front-end chapter)."""

    port: int
    static: fem.FeStatic
    dyn: fem.FeDynamic

    @property
    def fs(self):
        return sg.FS_PORT / self.static.decim


@dataclass
class ChanSetup:
    """One channel: shadow configuration written before START, and the state registers."""

    chan: int
    lane: lanem.LaneCfg
    trk: trkm.TrkCfg
    next_sidx: int
    cp_frac: int = 0
    cp_idx: int = 0
    sec_idx: int = 0
    ep_chip: int = 0
    car_phase: int = 0
    car_fw: int = 0
    code_step: int = 0x4000_0000
    gen: int = 1


@dataclass
class HostUpdate:
    """A shadow commit of a running channel: the new configuration (None keeps the bank's
    value) and the first epoch processed with it (the commit is applied at the boundary that
    starts that epoch). The test fixes 'epoch' from the cycle of the CMD.UPDATE answer and of
    the boundary capture by the shadow rule."""

    lane: lanem.LaneCfg = None
    trk: trkm.TrkCfg = None
    epoch: int = None


def shadow_writes(lane, trk, num_fingers):
    """(offset, value) of the shadow bank 0x040 .. 0x0AC for a lane and loop configuration;
    FINGER f for f < num_fingers only (the others are not listed: err)."""
    c = lane.code
    code_cfg = (lane.band | c.code_src << 2 | c.boc_en << 3 | c.sec_en << 4 | c.spacing << 5
                | c.mem_slot << 8 | (c.sec_len & 0x7F) << 14)
    out = [(CH_CODE_CFG, code_cfg), (CH_CODE_LEN, c.code_len), (CH_EPOCH_CHIPS, c.epoch_chips),
           (CH_EPOCH_SAMPLES, lane.epoch_samples),
           (CH_L1_TAPS, c.l1_fb | c.l1_out << 16), (CH_L1_INIT, c.l1_init | c.l1_short << 16),
           (CH_L2_TAPS, c.l2_fb | c.l2_out << 16), (CH_L2_INIT, c.l2_init | c.l2_short << 16)]
    for k in range(4):
        out.append((CH_SEC_CODE + 4 * k, (c.sec_code >> (32 * k)) & MASK32))
    for f in range(num_fingers):
        out.append((CH_FINGER + 4 * f, lanem.pack_finger(c.finger_taps(f))))
    out += [(CH_LOOP_CTRL, trkm.loop_ctrl(trk)), (CH_CODE_STEP_NOM, trk.code_step_nom & MASK32),
            (CH_CAR_AID, trk.car_aid & 0xFFFFFF), (CH_IF_FW, trk.if_fw & MASK32),
            (CH_AID_FW, trk.aid_fw & MASK32), (CH_AID_DFW, trk.aid_dfw & MASK32),
            (CH_CARR_FW_HOST, trk.carr_fw_host & MASK32),
            (CH_CODE_STEP_HOST, trk.code_step_host & MASK32)]
    return out


def state_writes(s):
    """(offset, value) of the state registers (channel in IDLE)."""
    return [(CH_NEXT_SIDX_LO, s.next_sidx & MASK32),
            (CH_NEXT_SIDX_HI, (s.next_sidx >> 32) & 0xFFFF),
            (CH_CP_FRAC, s.cp_frac & MASK32), (CH_CP_POS, s.cp_idx | s.sec_idx << 14),
            (CH_EP_CHIP, s.ep_chip), (CH_CAR_PHASE, s.car_phase & MASK32),
            (CH_CAR_FW, s.car_fw & MASK32), (CH_CODE_STEP, s.code_step & MASK32)]


def chan_start_writes(s, num_fingers):
    """Register writes that claim, configure and start a channel: (address, value)."""
    c = s.chan
    out = [(chan_addr(c, CH_CMD), CMD_CLAIM)]
    out += [(chan_addr(c, o), v) for o, v in shadow_writes(s.lane, s.trk, num_fingers)]
    out += [(chan_addr(c, o), v) for o, v in state_writes(s)]
    out.append((chan_addr(c, CH_CMD), CMD_START))
    return out


def fe_writes(p, taps_per_phase):
    """Front-end port programming (enable last): (address, value)."""
    base = FE_BASE + FE_STRIDE * p.port
    st = p.static
    ctrl = (fem.CTRL_FMT2 if st.fmt2 else 0) | (fem.CTRL_MIX_EN if st.mix_en else 0)
    out = [(base + fem.CTRL, ctrl), (base + fem.DECIM, st.decim),
           (base + fem.NCO_FREQ, p.dyn.nco_freq & MASK32), (base + fem.GAIN, p.dyn.gain_reg())]
    for r, row in enumerate(fem.coef_rows(st.coef, st.decim, taps_per_phase)):
        for k, h in enumerate(row):
            out.append((base + fem.COEF + 0x40 * r + 4 * k, h & MASK32))
    return out, (base + fem.CTRL, ctrl | fem.CTRL_EN)


def profile_writes(p, prof):
    """Loop profile p: staging registers then COMMIT."""
    base = TRK_BASE + trkm.PROF_STRIDE * p
    return [(base + o, v) for o, v in prof.reg_writes()] + [(base + trkm.PROF_COMMIT, 1)]


def code_ram_writes(slot, chips, code_chips):
    """Memory-code slot through the code-RAM window: register 4 v holds chips 32 v .. +31."""
    words = code_chips // 32
    out = []
    c = np.zeros(code_chips, dtype=np.int64)
    c[:len(chips)] = np.asarray(chips, dtype=np.int64) & 1
    for w in range(words):
        v = 0
        for b in range(32):
            v |= int(c[32 * w + b]) << b
        out.append((CODE_RAM_BASE + 4 * (slot * words + w), v))
    return out


@dataclass
class RingSetup:
    """Ring 0 of the results DMA (chapter Results DMA, section 15)."""

    base: int = 0x1_0000_0000
    size_log2: int = 16
    burst_len: int = 16
    burst_tmo: int = 0
    irq_count: int = 1
    irq_tmo: int = 0


def ring0_writes(r, dma_base=0x01000):
    blk = dma_base + 0x100
    return [(blk + 0x08, r.base & 0xFFFF_F000), (blk + 0x0C, (r.base >> 32) & 0xFF),
            (blk + 0x10, r.size_log2), (blk + 0x14, 0), (blk + 0x18, 0),
            (blk + 0x1C, (r.burst_len & 0x1F) | (r.burst_tmo & 0xFFFF) << 16),
            (blk + 0x20, r.irq_count), (blk + 0x24, r.irq_tmo), (blk + 0x00, 1)]


# ------------------------------------------------------------------------------------------
# Signals
# ------------------------------------------------------------------------------------------
class ChunkBitSatellite(sg.Satellite):
    """A satellite whose data bits change every 'bit_chips' chips (instead of every code
    period), so that a short run with short epochs sees data-bit transitions."""

    def __init__(self, base, bit_chips, bits):
        super().__init__(**{k: getattr(base, k) for k in (
            "name", "components", "chip_rate", "carrier_hz", "boc", "code_phase",
            "doppler_hz", "code_doppler_hz", "carrier_phase", "cn0_dbhz")})
        self.bit_chips = bit_chips
        self.bits = np.asarray(bits, dtype=np.float64)

    def baseband(self, t):
        p = self.code_phase_at(t)
        k = np.floor_divide(np.floor(p).astype(np.int64), self.bit_chips)
        return super().baseband(t) * self.bits[np.mod(k, len(self.bits))]


def band_time(o, port, taps_per_phase):
    """Signal time (s) of band sample o: the port sample that completes it, minus the group
    delay of a symmetric filter of P * D taps."""
    d = port.static.decim
    n = o * d + d - 1 - (taps_per_phase * d - 1) / 2.0
    return n / sg.FS_PORT


def aligned_start(sat, port, taps_per_phase, sidx, epoch_chips, code_len, sec_len=0,
                  sec_offset=0):
    """State registers that put the prompt on the satellite's code at band sample sidx:
    (cp_idx, cp_frac, ep_chip, sec_idx, code_step, car_fw, car_phase)."""
    t = band_time(sidx, port, taps_per_phase)
    p = sat.code_phase_at(t)
    chip = math.floor(p)
    cp_idx = chip % code_len
    cp_frac = int((p - chip) * 2 ** 32) & MASK32
    ep_chip = cp_idx % epoch_chips if code_len % epoch_chips == 0 else chip % epoch_chips
    period = chip // code_len
    sec_idx = (period + sec_offset) % sec_len if sec_len else 0
    code_step = int(round(sat.code_rate() / port.fs * 2 ** 32))
    car_fw = int(round(sat.doppler_hz / port.fs * 2 ** 32)) & MASK32
    ph = (sat.carrier_phase / (2 * math.pi) + sat.doppler_hz * t) % 1.0
    return dict(cp_idx=cp_idx, cp_frac=cp_frac, ep_chip=ep_chip, sec_idx=sec_idx,
                code_step=code_step, car_fw=car_fw, car_phase=int(ph * 2 ** 32) & MASK32)


def band_samples(port, i_codes, q_codes, taps_per_phase, stored_bits):
    """Band-buffer sample codes (i, q arrays) of a port stream: the front-end model's output,
    complete words only (what the buffer holds)."""
    res = fem.FeModel(taps_per_phase, stored_bits, port.static, port.dyn).run(
        np.asarray(i_codes), np.asarray(q_codes), np.zeros(len(i_codes), dtype=np.int64))
    n = 8 * len(res.words)
    return np.asarray(res.out_i[:n], dtype=np.int64), np.asarray(res.out_q[:n],
                                                                 dtype=np.int64), res


# ------------------------------------------------------------------------------------------
# Closed-loop channel
# ------------------------------------------------------------------------------------------
@dataclass
class EpochResult:
    epoch: int
    start_sidx: int  # first sample of the epoch
    msg: dict  # epoch-close message
    pre: object
    post: object
    beats: list  # 8 record beats
    lane_cfg: lanem.LaneCfg
    trk_cfg: trkm.TrkCfg
    words_in: int  # buffer words that entered stage 1 in this epoch (all slots)


def quiet_lock(_req):
    """A lock unit that reports nothing (acg_top with LOCK_PRESENT = 0)."""
    return trkm.quiet_rsp()


class ChannelModel:
    """One channel from its START to the last epoch whose boundary is in the given samples.

    hw: dict(lane_smp, num_fingers, smp_bits); profiles: list of trk.Profile (active sets);
    mem: memory-code slots (slot -> chip array); lock: None (a lock-unit model of its own),
    a lock.LockModel (shared), or a function lock_req -> lock_rsp dict (pessimistic lock then
    0)."""

    def __init__(self, setup, hw, profiles, num_chan, mem=None, lock=None):
        self.s = setup
        self.hw = hw
        self.num_chan = num_chan
        self.mem = mem or {}
        if lock is None:
            lock = lockm.LockModel(num_chan)
        self.lockm = lock if isinstance(lock, lockm.LockModel) else None
        self.lock = lock
        self.lock_log = []  # (lock request, lock response) of each epoch
        self.trk = trkm.TrkModel(num_chan, hw["num_fingers"])
        self.trk.prof = [p.copy() for p in profiles]
        self._codes = {}

    def _code(self, cfg):
        key = repr(cfg.code)
        if key not in self._codes:
            code = cg.primary_code(cfg.code, self.mem)
            lst = cg.lfsr_states(cfg.code, cfg.code.code_len)
            self._codes[key] = (code, lst)
        return self._codes[key]

    def initial_state(self):
        s = self.s
        st = lanem.LaneState()
        st.code = cg.CodeState(cp_frac=s.cp_frac & MASK32, cp_idx=s.cp_idx, sec_idx=s.sec_idx,
                               ep_chip=s.ep_chip, code_step=s.code_step & MASK32)
        st.next_sidx = s.next_sidx
        st.car_phase = s.car_phase & MASK32
        st.car_fw = s.car_fw & MASK32
        st.gen = s.gen
        st.ep_start = 0
        st.init_pending = 1
        st.first = 1
        st.epoch_cnt = 0
        st.cfg_err = s.lane.code.cfg_err(self.hw["num_fingers"])
        return st

    def _words(self, smp_i, smp_q, start, n):
        out = []
        for k in range(n):
            a = start + 8 * k
            out.append(list(zip(smp_i[a:a + 8].tolist(), smp_q[a:a + 8].tolist())))
        return out

    def run_epoch(self, st, cfg, smp_i, smp_q, split=None, disc=None):
        """Lane processing of one epoch from st (loaded state) over the available samples.
        split: list of slot lengths in words (the scheduler's choice; the result must not
        depend on it). disc: a segment start (stream discontinuity) at that band sample
        index: the buffer word of the epoch's word grid that holds it comes back as overrun
        (architecture, sample path; also when it is the word at a slot's first sample, which
        continues the channel's read), so the epoch closes as OVERRUN at that word. Returns
        (SlotResult of the closing slot, words_in) or None when the boundary is not in the
        samples."""
        code, lst = self._code(cfg)
        avail_words = (len(smp_i) - st.next_sidx) // 8
        ovr_word = None
        if disc is not None and disc >= st.next_sidx and (disc - st.next_sidx) // 8 < \
                avail_words:
            ovr_word = (disc - st.next_sidx) // 8
            avail_words = ovr_word
        est = cfg.epoch_samples if cfg.epoch_samples else 1 << 20
        need = min(avail_words, est // 8 + 4)
        words_in = 0
        cur = st
        sizes = list(split or [])
        while True:
            left = avail_words - (cur.next_sidx - st.next_sidx) // 8
            if left <= 0:
                if ovr_word is not None:
                    res = lanem.run_slot(cur, cfg, code, [None], cur.next_sidx, self.s.chan,
                                         self.hw, lst)
                    return res, words_in + res.words_in
                return None
            n = min(sizes.pop(0) if sizes else max(need, 1), left)
            res = lanem.run_slot(cur, cfg, code, self._words(smp_i, smp_q, cur.next_sidx, n),
                                 cur.next_sidx, self.s.chan, self.hw, lst)
            words_in += res.words_in
            if res.closed:
                return res, words_in
            cur = res.wb
            if (cur.next_sidx - st.next_sidx) % 8:
                raise AssertionError("a slot without a boundary ended off the word grid")

    def overrun_close(self, st, cfg):
        code, lst = self._code(cfg)
        return lanem.run_slot(st, cfg, code, [None], st.next_sidx, self.s.chan, self.hw, lst)

    def run(self, smp_i, smp_q, max_epochs=10 ** 6, updates=(), overrun_epoch=None,
            split=None, gaps=None, disc=None):
        """Epochs of the channel. updates: HostUpdate list (epoch = first epoch with the new
        configuration). overrun_epoch: the epoch that the scheduler closes as OVERRUN with no
        sample processed (a stalled channel). split(epoch) -> slot sizes (self-check).
        disc: band sample index of a segment start after the channel's start sample (a
        stream restart): the epoch whose words reach it closes as OVERRUN there (run_epoch).
        gaps: {epoch: G}, an idle gap of G reference epochs (duty cycle or quiesce) before
        that epoch: the parked state is propagated by G x EPOCH_SAMPLES samples
        (acg_model.pwr) and the epoch is a RESUME epoch."""
        lane_cfg = replace(self.s.lane, code=replace(self.s.lane.code))
        trk_cfg = self.s.trk.copy()
        st = self.initial_state()
        out = []
        pend = {u.epoch: u for u in updates}
        wb = None
        for k in range(max_epochs):
            gap = (gaps or {}).get(k) if k > 0 else None
            # A gap of 0 epochs (a quiesce shorter than one reference epoch, power chapter)
            # is no propagation and no RESUME.
            if gap:
                # Power chapter: propagation while parked, before the resume's epoch start
                # (the state's NCO words; the write-back applies at the load after it).
                resume = int(not st.first)
                st = pwrm.propagate(st, lane_cfg, gap)
            if k > 0:
                # Epoch start (channel chapter): host commit, then the NCO write-back.
                u = pend.get(k)
                if u is not None:
                    if u.lane is not None:
                        lane_cfg = replace(u.lane, code=replace(u.lane.code))
                    if u.trk is not None:
                        trk_cfg = u.trk.copy()
                st.car_fw = (trk_cfg.carr_fw_host if trk_cfg.ovr_carr else wb["car_fw"]) & MASK32
                st.code.code_step = (trk_cfg.code_step_host if trk_cfg.ovr_code
                                     else wb["code_step"]) & MASK32
                if wb["phase_flip"]:
                    st.car_phase = (st.car_phase + (1 << 31)) & MASK32
                if wb["sec_reset"]:
                    st.code.sec_idx = 0
                st.ep_start = 0
            start = st.next_sidx
            if overrun_epoch is not None and k == overrun_epoch:
                res, words_in = self.overrun_close(st, lane_cfg), 0
            else:
                r = self.run_epoch(st, lane_cfg, smp_i, smp_q, split(k) if split else None,
                                   disc if disc is not None and disc > self.s.next_sidx
                                   else None)
                if r is None:
                    break
                res, words_in = r
            if gap:
                res.close_msg["resume"] = resume
            trk_cfg.sec_len = lane_cfg.code.sec_len
            trk_cfg.sec_code = lane_cfg.code.sec_code
            if self.lockm is not None:
                pess = self.lockm.ch[self.s.chan].pess
                pre = self.trk.pre(res.close_msg, trk_cfg, pess_lock=pess)
                rsp = lockm.rsp_only(self.lockm.request(pre.lock_req))
            else:
                pre = self.trk.pre(res.close_msg, trk_cfg, pess_lock=0)
                rsp = self.lock(pre.lock_req)
            self.lock_log.append((pre.lock_req, rsp))
            post = self.trk.post(pre, rsp)
            out.append(EpochResult(k, start, res.close_msg, pre, post, post.beats,
                                   replace(lane_cfg, code=replace(lane_cfg.code)),
                                   trk_cfg.copy(), words_in))
            if res.overrun:
                if self.lockm is not None:
                    self.lockm.stop(self.s.chan)  # the channel leaves RUN
                break
            st = res.wb
            wb = post.wb
        return out


# ------------------------------------------------------------------------------------------
# Record helpers
# ------------------------------------------------------------------------------------------
def beats_from_bytes(data):
    """128-byte record to 8 beats (little-endian, beat b at byte 16 b)."""
    return [int.from_bytes(data[16 * b:16 * b + 16], "little") for b in range(8)]


def record_key(beats):
    """(chan, gen, epoch_cnt) of a record."""
    b0 = beats[0]
    return (b0 >> 16) & 0x7F, (b0 >> 12) & 0xF, (b0 >> 32) & MASK32


def compare_records(exp, got_list, num_fingers, gaps=None):
    """Match records read from ring 0 against the expected epochs of the channels.

    exp: {chan: [EpochResult]}; got_list: beat lists in ring order. Returns (errors, next
    epoch per channel). Each channel's records must be its epochs 0, 1, 2, ... in ring order,
    each bit-exact; gaps[chan] = number of record positions after which a gap of lost
    records is allowed (a ring stopped and restarted), else no gap."""
    errors = []
    nxt = {c: 0 for c in exp}
    seen = {c: 0 for c in exp}
    for n, beats in enumerate(got_list):
        c, gen, ep = record_key(beats)
        if c not in exp:
            errors.append(f"record {n}: channel {c} not running")
            continue
        k = nxt[c]
        if ep != k:
            if gaps and seen[c] in gaps.get(c, ()) and k < ep < len(exp[c]):
                k = ep
            else:
                errors.append(f"record {n}: channel {c} EPOCH_CNT {ep}, epoch {k} expected")
        if k >= len(exp[c]):
            errors.append(f"record {n}: channel {c} epoch {ep} beyond the model's "
                          f"{len(exp[c])} epochs")
            continue
        e = exp[c][k]
        if beats != e.beats:
            diff = trkm.record_diff(e.beats, beats)
            errors.append(f"record {n} (chan {c} epoch {k}): {'; '.join(diff[:6])}")
        nxt[c] = k + 1
        seen[c] += 1
    return errors, nxt


# ------------------------------------------------------------------------------------------
# Self-check of the orchestration (no simulator)
# ------------------------------------------------------------------------------------------
def _l1ca_setup(num_fingers=4):
    from . import codes
    c = cg.CodeCfg(code_len=codes.CA_LEN, epoch_chips=33,
                   l1_fb=cg.stage_mask(codes.G1_TAPS), l1_out=cg.stage_mask([10]),
                   l1_init=0x3FF, l2_fb=cg.stage_mask(codes.G2_TAPS),
                   l2_out=cg.stage_mask(codes.CA_G2_TAPS[5]), l2_init=0x3FF, spacing=1,
                   fingers=[cg.strobe_taps("prompt"), [cg.tap(6, 1)], [cg.tap(10, 1)],
                            cg.strobe_taps("simple")][:num_fingers])
    return c


def self_check():
    """Checks of the composition that need no simulator:
    - the slot division of an epoch does not change any record (the scheduler only sizes
      slots);
    - each record's CAR_FW / CODE_STEP are the previous record's CAR_FW_NEXT /
      CODE_STEP_NEXT (the NCO write-back rule with no override), and TAG_SIDX is monotonic;
    - the shadow-register and state-register images decode back to the configuration;
    - a closed loop on a synthetic L1 C/A signal pulls the carrier phase in (the loop is
      closed through the model's write-back path)."""
    from . import codes
    lanem.self_check()
    trkm.self_check()
    hw = dict(lane_smp=8, num_fingers=4, smp_bits=4)
    P = 16
    st = fem.FeStatic(decim=20, coef=fem.lowpass_coef(P * 20, 20, 1), fmt2=False)
    port = PortSetup(0, st, fem.FeDynamic(gain=128, shift=0))
    gain = 128
    h = np.asarray(st.coef, dtype=np.float64)
    sd = 2.0 * 8 * np.sqrt(np.sum(h * h))
    port.dyn = fem.FeDynamic(gain=gain, shift=int(np.clip(np.round(np.log2(sd / 3 * gain)),
                                                          0, 31)))
    sat = sg.gps_l1ca(5, code_phase=100.3, doppler_hz=1500.0, cn0_dbhz=62)
    n_ep = 24
    n = (n_ep * 132 + 400) * 20 + P * 20
    sig = sg.composite([sat], n, bits=4, seed=3)
    si, sq, _ = band_samples(port, sig.i_code, sig.q_code, P, 4)
    code = _l1ca_setup()
    sidx = 96
    al = aligned_start(sat, port, P, sidx, 33, 1023)
    lane = lanem.LaneCfg(code=code, band=0, epoch_samples=132)
    tc = trkm.TrkCfg(fsel_p=0, fsel_e=1, fsel_l=2, code_step_nom=al["code_step"],
                     fll_fold=1)
    prof = trkm.Profile()
    prof.bank[0] = trkm.design_bank(400.0, 100.0, 20.0, 33 / 1.023e6, port.fs, 1)
    prof.bank[1] = list(prof.bank[0])
    s = ChanSetup(chan=3, lane=lane, trk=tc, next_sidx=sidx, cp_frac=al["cp_frac"],
                  cp_idx=al["cp_idx"], ep_chip=al["ep_chip"], car_phase=al["car_phase"],
                  car_fw=al["car_fw"], code_step=al["code_step"])
    m1 = ChannelModel(s, hw, [prof] * 8, 128).run(si, sq)
    rng = np.random.default_rng(4)
    m2 = ChannelModel(s, hw, [prof] * 8, 128).run(
        si, sq, split=lambda k: [int(x) for x in rng.integers(1, 9, size=8)])
    assert len(m1) >= n_ep - 1 and len(m1) == len(m2), (len(m1), len(m2))
    for a, b in zip(m1, m2):
        assert a.beats == b.beats, f"slot division changed epoch {a.epoch}"
    for a, b in zip(m1, m1[1:]):
        ra, rb = trkm.unpack_record(a.beats), trkm.unpack_record(b.beats)
        assert rb["car_fw"] == ra["car_fw_next"] and rb["code_step"] == ra["code_step_next"]
        assert rb["tag_sidx"] > ra["tag_sidx"] and rb["epoch_cnt"] == ra["epoch_cnt"] + 1
        assert b.start_sidx == ra["tag_sidx"]
    r0 = trkm.unpack_record(m1[0].beats)
    assert r0["first"] == 1 and r0["gen"] == 1 and r0["chan"] == 3
    # Phase pull-in: |E_P| of the last epochs well below a quarter turn on average.
    eps = [abs(trkm.sgn(trkm.unpack_record(e.beats)["e_p"], 16)) for e in m1[-8:]]
    assert np.mean(eps) < 4096, eps
    # Register images
    regs = dict(shadow_writes(lane, tc, hw["num_fingers"]))
    assert regs[CH_CODE_LEN] == 1023 and regs[CH_EPOCH_CHIPS] == 33
    assert regs[CH_LOOP_CTRL] == trkm.loop_ctrl(tc)
    assert (regs[CH_FINGER] & 0x7F) == (1 << 4 | 8)
    sw = dict(state_writes(s))
    assert sw[CH_CP_POS] & 0x3FFF == al["cp_idx"]
    # Update rule: a commit changing CODE_STEP_NOM shows from its epoch on only.
    tc2 = tc.copy()
    tc2.code_step_nom = (tc.code_step_nom + 4096) & MASK32
    m3 = ChannelModel(s, hw, [prof] * 8, 128).run(si, sq, updates=[HostUpdate(trk=tc2,
                                                                              epoch=5)])
    for a, b in zip(m1, m3):
        if a.epoch < 5:
            assert a.beats == b.beats
    assert m1[5].beats != m3[5].beats
    # Memory code source equals the LFSR source for the same chips.
    mem = {0: np.concatenate([codes.gps_ca(5), np.zeros(4096 - 1023, dtype=np.int8)])}
    code_m = replace(code, code_src=1, mem_slot=0)
    s_m = replace(s, lane=lanem.LaneCfg(code=code_m, band=0, epoch_samples=132))
    m4 = ChannelModel(s_m, hw, [prof] * 8, 128, mem=mem).run(si, sq, max_epochs=4)
    for a, b in zip(m1, m4):
        assert a.beats == b.beats, "memory code and LFSR code disagree"
    return dict(epochs=len(m1), e_p_last=eps)
