"""Power-control model: the state propagation of a parked channel across an idle gap (duty-cycled
tracking idle and quiesce exit), the duty-cycle schedule of the RESUME epochs, and the
register fields of the core-domain power controller.

Written from the chapter "Power control" (sections Duty-cycled tracking idle and Quiesce) and
the chapter "Numeric formats and record layouts" (RESUME in the loop update and the epoch
record). The closed-loop channel of acg_model.top applies it through ChannelModel.run(...,
gaps=...): before the first epoch after a gap the parked state (EP_START = 1, EP_CHIP = 0, the
epoch that closed at the park boundary written back) is advanced by N samples, and that epoch's
close message carries RESUME = 1, so that the loop engine model makes no filter update for it
and the lock unit model takes it as a request without update.

Readings taken where the text leaves a choice (reported with the tests):
- The propagation uses the CAR_FW and CODE_STEP held in the channel state during the gap (the
  words of the epoch that closed at the park boundary); the loop write-back of that epoch is
  applied afterwards, at the first context load after the resume, by the NCO write-back rule
  (channel chapter), like every epoch start. PROP_NCO_WB selects the other reading (the
  written-back words used for the gap) for a comparison run.
- N = G * EPOCH_SAMPLES of the reference channel is the same N for every running channel.
- The R epochs of a period count the partial RESUME epoch as the first of them.
"""

from dataclasses import replace

from . import codegen as cg

MASK32 = (1 << 32) - 1
SIDX_MASK = (1 << 48) - 1

# Core-domain power controller (power chapter: proposed at 0x61000, in the scheduler range).
PWR_BASE = 0x61000
PWR_CTRL = 0x000
PWR_CTRL_EN = 1 << 0
PWR_R_SHIFT = 8
PWR_G_SHIFT = 20
PWR_R_W = 12
PWR_G_W = 12

PROP_NCO_STATE = "state"
PROP_NCO_WB = "wb"


def pwr_ctrl(en, r, g):
    """PWR_CTRL image: EN, R (run epochs) and G (idle epochs). The field positions follow the
    power chapter when it fixes them (pwr_fields() overrides)."""
    assert 0 < r < (1 << PWR_R_W) and 0 < g < (1 << PWR_G_W)
    return (PWR_CTRL_EN if en else 0) | r << PWR_R_SHIFT | g << PWR_G_SHIFT


def propagate(st, cfg, n, g, car_fw=None, code_step=None):
    """State of a parked channel after an idle gap of n band samples standing for g epochs
    (power chapter, step 4; g None for a quiesce gap of measured length). st: lanem.LaneState
    at the park boundary (EP_START = 1, EP_CHIP = 0); cfg: its lanem.LaneCfg. car_fw /
    code_step: the NCO words used for the gap (default: those of the state). Returns a new
    LaneState; raises ValueError when the chapter's precondition (EPOCH_CHIPS a multiple of
    CODE_LEN) or |d| < EPOCH_CHIPS fails."""
    c = cfg.code
    if c.epoch_chips % c.code_len:
        raise ValueError(f"EPOCH_CHIPS {c.epoch_chips} is not a multiple of CODE_LEN "
                         f"{c.code_len}: the gap cannot be propagated")
    if st.code.ep_chip != 0 or not st.ep_start:
        raise ValueError("the channel is not parked at a boundary (EP_START = 1, EP_CHIP = 0)")
    fw = (st.car_fw if car_fw is None else car_fw) & MASK32
    step = (st.code.code_step if code_step is None else code_step) & MASK32
    out = st.copy()
    out.car_phase = (st.car_phase + n * fw) & MASK32
    a = st.code.cp_frac + n * step  # 56-bit for n below 2^24
    chips = a >> 32
    if g is None:
        # A quiesce gap of measured length: any G gives the same state while |d| is below
        # one epoch (G x EPOCH_CHIPS is a multiple of CODE_LEN); take d in [0, EPOCH_CHIPS).
        g = chips // c.epoch_chips
    d = chips - g * c.epoch_chips
    if abs(d) >= c.epoch_chips:
        raise ValueError(f"gap of {n} samples advances {chips} chips, {d} from {g} epochs: "
                         f"beyond one epoch")
    cp_idx = st.code.cp_idx + d
    if cp_idx >= c.code_len:
        cp_idx -= c.code_len
    elif cp_idx < 0:
        cp_idx += c.code_len
    out.code = replace(st.code, cp_frac=a & MASK32, cp_idx=cp_idx,
                       ep_chip=d if d >= 0 else c.epoch_chips + d)
    out.next_sidx = (st.next_sidx + n) & SIDX_MASK
    out.init_pending = 1
    return out


def propagate_by_steps(st, cfg, n, car_fw=None, code_step=None):
    """Independent check of propagate(): the code and carrier NCOs stepped one sample at a
    time for n samples with the chip counters wrapping at CODE_LEN and EPOCH_CHIPS (a channel
    that kept running through the gap, without accumulation)."""
    c = cfg.code
    fw = (st.car_fw if car_fw is None else car_fw) & MASK32
    step = (st.code.code_step if code_step is None else code_step) & MASK32
    ph = st.car_phase
    frac, idx, ep = st.code.cp_frac, st.code.cp_idx, st.code.ep_chip
    for _ in range(n):
        ph = (ph + fw) & MASK32
        frac += step
        adv = frac >> 32
        frac &= MASK32
        idx = (idx + adv) % c.code_len
        ep = (ep + adv) % c.epoch_chips
    return dict(car_phase=ph, cp_frac=frac, cp_idx=idx, ep_chip=ep,
                next_sidx=(st.next_sidx + n) & SIDX_MASK)


def duty_gaps(first_resume, r, g, epoch_samples, n_epochs):
    """{epoch: (N, G)} of a duty cycle whose first RESUME epoch is first_resume, one every R
    epochs after it (the RESUME epoch counted as the first of the R), up to n_epochs."""
    out = {}
    k = first_resume
    while k < n_epochs:
        out[k] = (g * epoch_samples, g)
        k += r
    return out


def resume_positions(records_fields):
    """Epoch numbers of the records with RESUME = 1 (records_fields: unpacked records)."""
    return [f["epoch_cnt"] for f in records_fields if f["resume"]]


def self_check():
    """propagate() against the sample-by-sample NCOs for gaps that end before, at and after
    an epoch boundary, with and without a fractional code phase."""
    from . import lane as lanem

    code = cg.CodeCfg(code_len=32, epoch_chips=64, code_src=1)
    cfg = lanem.LaneCfg(code=code, band=0, epoch_samples=128)
    for step, cp_frac, cp_idx, g in ((1 << 31, 0, 5, 3), ((1 << 31) + 4099, 123, 31, 4),
                                     ((1 << 31) - 7771, MASK32, 0, 2), (1 << 31, 1, 17, 1)):
        st = lanem.LaneState()
        st.code = cg.CodeState(cp_frac=cp_frac, cp_idx=cp_idx, sec_idx=3, ep_chip=0,
                               code_step=step)
        st.car_phase = 0x1234_5678
        st.car_fw = 0x0102_0304
        st.next_sidx = 1000
        st.ep_start = 1
        n = g * cfg.epoch_samples
        p = propagate(st, cfg, n, g)
        ref = propagate_by_steps(st, cfg, n)
        for k, v in ref.items():
            got = p.next_sidx if k == "next_sidx" else (
                p.car_phase if k == "car_phase" else getattr(p.code, k))
            assert got == v, f"propagate {k}: {got} != {v} (step 0x{step:x}, g {g})"
        assert p.code.sec_idx == 3 and p.init_pending == 1 and p.ep_start == 1
    code_bad = cg.CodeCfg(code_len=33, epoch_chips=64, code_src=1)
    try:
        propagate(st, lanem.LaneCfg(code=code_bad, epoch_samples=128), 128, 1)
    except ValueError:
        pass
    else:
        raise AssertionError("propagate accepted EPOCH_CHIPS not a multiple of CODE_LEN")
        q = propagate(st, cfg, n + 5, None)
        ref = propagate_by_steps(st, cfg, n + 5)
        assert (q.code.cp_idx, q.code.ep_chip, q.code.cp_frac) == (
            ref["cp_idx"], ref["ep_chip"], ref["cp_frac"]), "propagate with G from the gap"
    assert duty_gaps(3, 4, 2, 64, 12) == {3: (128, 2), 7: (128, 2), 11: (128, 2)}
    return True
