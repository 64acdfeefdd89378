"""Power-control model: the state propagation of a parked channel across an idle gap (duty-cycled
tracking idle and quiesce exit), the duty-cycle schedule of the RESUME epochs, and the
register fields of the core-domain power controller.

Written from the chapter "Power control" (sections Duty-cycled tracking idle and Quiesce) and
the chapter "Numeric formats and record layouts" (RESUME in the loop update and the epoch
record). The closed-loop channel of acg_model.top applies it through ChannelModel.run(...,
gaps=...): before the first epoch after a gap the parked state (EP_START = 1, EP_CHIP = 0, the
epoch that closed at the park boundary written back) is advanced by N samples, and that epoch's
close message carries RESUME = 1, so that the loop engine model makes no filter update for it
and the lock unit model takes it as a request without update (an OVERRUN request).

The chapter fixes the points a model needs: the gap uses the CAR_FW and CODE_STEP held in
the state (the loop write-back of the park epoch is applied at the first load after the
resume, as at every epoch start); N = G x EPS with each channel's own EPOCH_SAMPLES; the R
closes of a period are counted from the release, so the RESUME epoch is the first of them; a
quiesce exit propagates by G = k reference epochs of the measured gap (PWR_GAP); RESUME is
set only for a channel that had closed an epoch (RESUME = !FIRST).
"""

from dataclasses import replace

from . import codegen as cg

MASK32 = (1 << 32) - 1
SIDX_MASK = (1 << 48) - 1

# Core-domain power controller (power chapter: proposed at 0x61000, in the scheduler range).
PWR_BASE = 0x61000
PWR_CTRL = 0x000
PWR_REF = 0x004
PWR_REF_EPS = 0x008
PWR_STATUS = 0x00C
PWR_GAP = 0x010
PWR_PERIODS = 0x014
PWR_PROP_CNT = 0x018
PWR_CTRL_EN = 1 << 0
PWR_R_SHIFT = 8
PWR_G_SHIFT = 16
PWR_R_W = 8
PWR_G_W = 8
PWR_REF_EPS_RESET = 0xFFC
PWR_STATUS_PROP_ERR = 1 << 8
PH_RUN, PH_PARK, PH_IDLE, PH_PROP, PH_RELEASE = range(5)


def pwr_ctrl(en, r, g):
    """PWR_CTRL image: [0] EN, [15:8] R (run epochs), [23:16] G (idle epochs)."""
    assert 0 < r < (1 << PWR_R_W) and 0 < g < (1 << PWR_G_W)
    return (PWR_CTRL_EN if en else 0) | r << PWR_R_SHIFT | g << PWR_G_SHIFT


def pwr_ref(chan, band):
    """PWR_REF image: [6:0] REF_CHAN, [9:8] REF_BAND."""
    return (chan & 0x7F) | (band & 3) << 8


class PropError(ValueError):
    """A propagate request that finds |d| >= CODE_LEN: nothing is written (PROP_ERR)."""


def signed32(x):
    x &= MASK32
    return x - (1 << 32) if x >> 31 else x


def propagate(st, cfg, g, eps=None, car_fw=None, code_step=None):
    """State of a parked channel after an idle gap of g reference epochs (power chapter,
    Duty-cycled tracking idle, step 4): N = g x EPS samples, EPS the channel's own
    EPOCH_SAMPLES (cfg.epoch_samples unless eps is given). st: lanem.LaneState as parked
    (normally at its boundary, EP_START = 1, EP_CHIP = 0; a channel not yet granted at its
    start); cfg: its lanem.LaneCfg. car_fw / code_step: the NCO words used for the gap
    (default, as the chapter fixes: those of the state). Returns a new LaneState; raises
    PropError when |d| >= CODE_LEN (the state is then left as it is)."""
    c = cfg.code
    n = (g * (cfg.epoch_samples if eps is None else eps)) & ((1 << 40) - 1)
    fw = (st.car_fw if car_fw is None else car_fw) & MASK32
    step = (st.code.code_step if code_step is None else code_step) & MASK32
    out = st.copy()
    out.car_phase = (st.car_phase + n * fw) & MASK32
    a = (st.code.cp_frac + n * step) & ((1 << 64) - 1)
    chips = (a >> 32) & MASK32
    d = signed32(chips - g * c.epoch_chips)
    if abs(d) >= c.code_len:
        raise PropError(f"gap of {g} epochs ({n} samples) advances {chips} chips, {d} off the "
                        f"epoch grid (CODE_LEN {c.code_len})")
    i = st.code.cp_idx + d
    sec_len = c.sec_len if c.sec_len else 128
    sec = st.code.sec_idx
    if i < 0:
        i += c.code_len
        sec = (sec - 1) % sec_len
    elif i >= c.code_len:
        i -= c.code_len
        sec = (sec + 1) % sec_len
    e = st.code.ep_chip + d
    if e < 0:
        e += c.epoch_chips
    elif e >= c.epoch_chips:
        e -= c.epoch_chips
    out.code = replace(st.code, cp_frac=a & MASK32, cp_idx=i, sec_idx=sec, ep_chip=e)
    out.next_sidx = (st.next_sidx + n) & SIDX_MASK
    out.init_pending = 1
    if hasattr(out, "resume"):
        out.resume = int(not st.first)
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


def duty_gaps(first_resume, r, g, n_epochs):
    """{epoch: G} of a duty cycle whose first RESUME epoch is first_resume, one every R epochs
    after it (the chapter counts the R closes from the release, so the RESUME epoch is the
    first of them), up to n_epochs."""
    return {k: g for k in range(first_resume, n_epochs, r)}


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
        st.first = 0
        n = g * cfg.epoch_samples
        p = propagate(st, cfg, g)
        ref = propagate_by_steps(st, cfg, n)
        for k, v in ref.items():
            got = p.next_sidx if k == "next_sidx" else (
                p.car_phase if k == "car_phase" else getattr(p.code, k))
            assert got == v, f"propagate {k}: {got} != {v} (step 0x{step:x}, g {g})"
        assert p.init_pending == 1 and p.ep_start == 1
    # a channel not yet granted (EP_CHIP not 0) and the secondary index on a code wrap
    st.code = cg.CodeState(cp_frac=0, cp_idx=30, sec_idx=4, ep_chip=40,
                           code_step=(1 << 31) + 5 * (1 << 24))
    p = propagate(st, cfg, 2)
    ref = propagate_by_steps(st, cfg, 2 * cfg.epoch_samples)
    assert (p.code.cp_idx, p.code.ep_chip) == (ref["cp_idx"], ref["ep_chip"]) == (3, 45)
    assert p.code.sec_idx == 5, "SEC_IDX on a forward code wrap"
    st.code = cg.CodeState(cp_frac=0, cp_idx=1, sec_idx=0, ep_chip=0,
                           code_step=(1 << 31) - 3 * (1 << 24))
    p = propagate(st, cfg, 2)
    assert p.code.cp_idx == propagate_by_steps(st, cfg, 256)["cp_idx"] == 30
    assert p.code.sec_idx == 127, "SEC_IDX on a backward wrap, SEC_LEN 0 counting as 128"
    try:
        propagate(st, cfg, 40)
    except PropError:
        pass
    else:
        raise AssertionError("propagate accepted |d| >= CODE_LEN")
    assert duty_gaps(3, 4, 2, 12) == {3: 2, 7: 2, 11: 2}
    return True
