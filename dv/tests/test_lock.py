"""Lock, C/N0 and bit-sync unit (acg_lock) tests: each configuration builds dv/tb/acg_lock_tb.sv
once and runs each cocotb test module of dv/tests/lock/ as its own pytest case on that one
build (fixed seeds, random
initial state, assertions on); every response field, pess_lock_o, lock_evt_o and the registers
are checked bit-exact against the model (acg_model.lock). The rate module prints the request
rate and latency (line LOCK_RATE); the C/N0 module the estimates against the generated C/N0
(line LOCK_CN0).

test_lock_model checks the model alone (no simulation): its C/N0 estimate of signals of known
C/N0 (45 and 35 dB-Hz, 1 ms epochs) lies within 2 dB of the truth once averaged, and the bit
synchronization of the model finds the generated bit boundary (data bits with a transition in
any two bits, so that each short search sees one)."""

import sys
from pathlib import Path

import numpy as np
import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))  # dv/: the model package

from acg_runner import run_tb  # noqa: E402

LOCK_TESTS = [
    "lock.lock_regs",
    "lock.lock_detect",
    "lock.lock_first_overrun",
    "lock.lock_cn0",
    "lock.lock_false",
    "lock.lock_bsync",
    "lock.lock_bsync_fail",
    "lock.lock_ctx",
    "lock.lock_ssync",
    "lock.lock_sym",
    "lock.lock_random",
    "lock.lock_rate",
    "lock.lock_reset",
]


def lock_sources():
    return ["rtl/trk/acg_trk_pkg.sv", "rtl/lock/lock.f", "dv/tb/acg_lock_tb.sv"]


@pytest.mark.parametrize("cfg", ["main", "small"])
@pytest.mark.parametrize("module", LOCK_TESTS)
def test_lock(module, cfg):
    run_tb(module, "acg_lock_tb", lock_sources(), module, cfg=cfg, seed=97)


def test_lock_model():
    from acg_env import lock_stim as ls
    from acg_model import lock as lm

    lm.self_check()
    for cn0, seed in ((45.0, 11), (35.0, 12)):
        rng = np.random.default_rng(seed)
        m = lm.LockModel(8)
        p = ls.prof()  # M = 20, K = 32, CN0_OFS = 30 dB (1 ms epochs)
        n = 20 * 32 * 5
        signs, _ = ls.data_signs(rng, n, 20, 0)
        i_p, q_p = ls.prompt_sums(rng, n, 1.5e5, cn0, signs=signs, phase=0.03)
        est = []
        for e in range(n):
            r = m.request(lm.make_req(3, i_p[e], q_p[e], p, first=int(e == 0), cn0_en=1))
            if (e + 1) % 640 == 0:
                assert r["cn0_valid"]
                est.append(r["cn0"] / 256.0)
        assert len(est) == 5
        assert abs(np.mean(est) - cn0) < 2.0, (cn0, est)
    # bit synchronization finds the generated boundary, and the bit position follows it
    for off in (0, 5, 13):
        rng = np.random.default_rng(40 + off)
        m = lm.LockModel(8)
        p = ls.prof(bs_win=4)
        n = 20 * 5 * 3
        signs, _ = ls.data_signs(rng, n, 20, off, busy=True)
        i_p, q_p = ls.prompt_sums(rng, n, 1.5e5, 40.0, signs=signs)
        found = None
        for e in range(n):
            r = m.request(lm.make_req(1, i_p[e], q_p[e], p, first=int(e == 0), bs_en=1))
            if r["bit_sync"]:
                found = e if found is None else found
                assert r["bit_pos"] == (e - off) % 20, (off, e, r["bit_pos"])
        assert found == 20 * 9 - 2, (off, found)


def dev_run(cfg, modules):
    """Run a subset of the modules (development aid, not collected by pytest)."""
    run_tb("lock", "acg_lock_tb", lock_sources(), ",".join(modules), cfg=cfg, seed=97)
