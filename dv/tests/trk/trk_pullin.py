"""Closed carrier and code loops of the model, with the engine checked bit-exact on every epoch:
channel simulators (acg_model.trk.ChannelSim: 4.092 Msps, 1 ms epochs, GPS L1 C/A code rate, 45
dB-Hz, early and late at +-0.5 chip) start with a carrier frequency error (+40 Hz, -60 Hz, +25
Hz), a phase error and a code error; the loop is the FLL-assisted second-order PLL (bank 0: PLL
25 Hz, FLL 5 Hz) with the carrier-aided DLL (1 Hz), and bank 1 (PLL 12 Hz, no FLL) is taken
automatically once the lock detectors of the formats chapter report the pessimistic lock
(profile LP = 100). Data bits of 20 epochs change sign at epochs 20 and 60 and then at random;
the change at epoch 60 falls in the PLL pull-in (frequency already pulled in, phase not yet
locked; checked). Checks: pull-in within 200 epochs of 360 and tracking after it (phase error
within 0.08 turn of a Costas lock point at every later epoch, RMS below 0.03 turn and mean
frequency error below 0.5 Hz over the last 100 epochs); no Costas slip across the data-bit
change (no wrap of E_P from 5 epochs before it, and the lock point at the change is the final
one); the bank switch happened; and data insensitivity: a channel whose data bits flip (noise
taken with the data sign) stays within 0.5 Hz of an identical channel without data bits and ends
at the same lock point (the floor shifts of the normalizations keep them from being bit-
identical). Prints TRK_PULLIN."""

import numpy as np
import pyuvm

from acg_env.trk_env import TrkTestBase
from acg_model import trk as tm

FS = 4.092e6
T = 1e-3
EPOCHS = 360
FLIP = 60


def bits_pattern(rng, n_bits):
    b = [1, -1, -1, 1]  # changes at epochs 20 and 60
    while len(b) < n_bits:
        b.append(b[-1] if rng.random() < 0.5 else -b[-1])
    out = []
    for x in b:
        out += [x] * 20
    return out


@pyuvm.test()
class TrkPullin(TrkTestBase):
    SEED = 4303
    WATCHDOG_CYCLES = 200000
    PESS_FOLLOWS_RSP = True

    async def body(self):
        prof = tm.Profile()
        prof.bank = [tm.design_bank(25, 5, 1.0, T, FS, 0), tm.design_bank(12, 0, 1.0, T, FS, 0)]
        prof.order3 = 0
        prof.lock_l = (100 << 8) | 50  # LP = 100: bank 1 after 101 good epochs
        await self.load_profile(0, prof)
        self.rsp_policy = self.lockdet_rsp
        cfg = tm.TrkCfg(profile=0, fsel_p=0, fsel_e=1, fsel_l=2, bank_mode=0)
        rng = self.rng
        cases = [("A", 40.0, None), ("B", -60.0, None), ("C", 25.0, "flip"), ("D", 25.0, "none")]
        sims = {}
        for k, (name, fd, sym) in enumerate(cases):
            bits = bits_pattern(np.random.default_rng(77 + k), EPOCHS // 20 + 1)
            if sym == "none":
                bits = None
            sig = tm.SimSignal(f_dopp=fd, phase0=0.3 + 0.1 * min(k, 2), tau0=0.2, bits=bits,
                               cn0_dbhz=45.0, sym_noise=sym is not None)
            seed = 900 if sym is not None else 500 + k
            sim = tm.ChannelSim(sig, chan=k + 1, gen=2, car_fw=0, code_step=0x4000_0000,
                                rng=np.random.default_rng(seed), num_fingers=self.F,
                                sidx0=int(rng.integers(0, 1 << 30)))
            sims[name] = sim
            self.start_loop(sim, lambda e, c=cfg: c, EPOCHS, lane=k % self.NL)
        # cycle limit per epoch of the four closed loops: the pipelined engine takes each
        # epoch's four messages 8 cycles apart, the iterative one 96 cycles apart
        await self.run(limit=EPOCHS * (4 * 96 + 40 if self.iterative else 200))
        n = {name: len(self.loops[s.chan]["closes"]) for name, s in sims.items()}
        if any(v != EPOCHS for v in n.values()):
            self.error(f"epochs closed {n}, expected {EPOCHS} each")
            return
        figs = {}
        for name in ("A", "B", "C"):
            figs[name] = self.check_loop(name, self.loops[sims[name].chan]["closes"],
                                         sims[name].hist)
        # data insensitivity: C (data bits flip, noise taken with the data sign) and D (no
        # data, same noise) differ only by the rounding of the floor shifts in the block
        # normalizations: their carrier words stay within 0.5 Hz, their lock points agree
        fc = [tm.s32(c.post.wb["car_fw"]) for c in self.loops[sims["C"].chan]["closes"]]
        fdd = [tm.s32(c.post.wb["car_fw"]) for c in self.loops[sims["D"].chan]["closes"]]
        dmax = max(abs(a - b) for a, b in zip(fc, fdd)) / (2 ** 32 / FS)
        pc = np.round(np.array([h["phase_err"] for h in sims["C"].hist]) / 0.5) * 0.5
        pd = np.round(np.array([h["phase_err"] for h in sims["D"].hist]) / 0.5) * 0.5
        if dmax > 0.5 or pc[-1] != pd[-1]:
            self.error(f"data-bit sign changes altered the loop: carrier words up to "
                       f"{dmax:.3f} Hz apart, lock points {pc[-1]} and {pd[-1]}")
        self.logger.info(f"TRK_PULLIN cfg={self.cfg_name} " + " ".join(
            f"{k}:lock_epoch={v[0]},rms={v[1]:.4f}turn,mean_f={v[2]:.2f}Hz,bank1_from={v[3]}"
            for k, v in figs.items()) + f" C/D max_fw_diff={dmax:.3f}Hz")

    def check_loop(self, name, closes, hist):
        ph = np.array([h["phase_err"] for h in hist])
        f = np.array([h["freq_err_hz"] for h in hist])
        eps = [tm.sgn(c.post.rec["e_p"], 16) for c in closes]
        lockp = np.round(ph / 0.5) * 0.5
        res = np.abs(ph - lockp)
        lock_ep = next((k for k in range(EPOCHS) if (res[k:] < 0.08).all()), None)
        banks = [c.pre.bank for c in closes]
        bank1 = next((k for k, b in enumerate(banks) if b == 1), None)
        rms = float(np.sqrt(np.mean(res[-100:] ** 2)))
        mean_f = float(np.mean(f[-100:]))
        if lock_ep is None or lock_ep > 200:
            self.error(f"{name}: no pull-in within 200 epochs of 360 (lock epoch {lock_ep})")
        if rms >= 0.03 or abs(mean_f) >= 0.5:
            self.error(f"{name}: tracking RMS {rms:.4f} turn, mean frequency error "
                       f"{mean_f:.2f} Hz")
        if bank1 is None:
            self.error(f"{name}: bank 1 never used")
        if name == "A":
            if not (lock_ep is not None and lock_ep > FLIP and res[FLIP] > 0.05
                    and abs(f[FLIP]) < 15):
                self.error(f"A: the data-bit change at epoch {FLIP} is not in the PLL pull-in "
                           f"(lock epoch {lock_ep}, residual {res[FLIP]:.3f}, "
                           f"frequency error {f[FLIP]:.1f} Hz)")
            if hist[FLIP]["bit"] == hist[FLIP - 1]["bit"]:
                self.error("A: no data-bit change at the planned epoch")
            wraps = [k for k in range(FLIP - 5, EPOCHS) if abs(eps[k] - eps[k - 1]) > 20000]
            if wraps:
                self.error(f"A: Costas wrap at epochs {wraps} after the data-bit change")
            if lockp[FLIP] != lockp[-1]:
                self.error(f"A: lock point moved from {lockp[FLIP]} to {lockp[-1]} turns")
        return lock_ep, rms, mean_f, bank1
