"""Bit synchronization (energy search over the NB bit-start hypotheses) on prompt sums with
random data bits (with a transition in any two bits, so that each short search sees one)
at 38 to 45 dB-Hz, each channel with its own bit phase, the C/N0 estimator
and symbol extraction enabled:
- NB = 20 (GPS L1 C/A), BS_WIN = 3, BS_CONFIRM = 2, 3 and 1; NB = 4; NB = 31 (the largest);
  a channel whose first epoch is a few LSB (shift 0) and whose later prompts saturate I' and Q'
  (ssat_16);
- checked against the generated signal, independently of the model: BIT_SYNC first reported
  at the last window of search BS_CONFIRM (epoch NB - 2 + BS_CONFIRM NB BS_WIN from the
  context start), BIT_POS equal to the true position in the bit from then on, the search
  context released (BS_BUSY at the end), the C/N0 blocks restarted at the first bit start
  after the decision (cover point), and the symbols (SYM_EPOCHS = NB, or 1) from the first bit
  start at or after the decision equal to the data bits sent;
- every response bit-exact against the model.
Two cases place the decision on the corners of the lock chapter's "Details fixed by the
design": in the first epoch of a bit (the aligned symbol starts in the decision epoch, the C/N0
block at the next bit start) and in the last epoch of a one-epoch symbol (discarded). In the
smallest configuration the channels run two at a time (two search contexts)."""

import numpy as np
import pyuvm

from acg_env import lock_stim as ls
from acg_env.lock_env import LockTestBase, seq_stream, sig_reqs

# (NB, BS_WIN, BS_CONFIRM, first bit start, C/N0, epochs, style, SYM_EPOCHS)
CASES = [
    (20, 3, 2, 0, 40.0, 240, "plain", 20),
    (20, 3, 3, 7, 38.0, 260, "plain", 20),
    (20, 3, 1, 13, 42.0, 160, "plain", 20),
    (4, 5, 2, 3, 45.0, 90, "plain", 4),
    (31, 2, 2, 30, 45.0, 260, "plain", 31),
    (10, 2, 2, 4, 45.0, 110, "scale", 10),
    # decision in the first epoch of a bit: the symbol starts there, the C/N0 block a bit later
    (20, 3, 2, 18, 42.0, 200, "plain", 20),
    # decision in the last epoch of a symbol (one-epoch symbols): that symbol is discarded
    (10, 2, 2, 4, 45.0, 90, "plain", 1),
]


def decision_epoch(nb, win, confirm):
    return nb - 2 + max(confirm, 1) * nb * win


@pyuvm.test()
class LockBsync(LockTestBase):
    SEED = 5606

    async def body(self):
        self.start_loop()
        rng = self.rng
        chans = list(range(0, 8)) if self.NCH <= 8 else [3, 20, 44, 67, 88, 111, 120, 9]
        group = self.BS_CTX
        self.plan = {}
        for g0 in range(0, len(CASES), group):
            self.streams = [s for s in self.streams if not s.done]
            for ch, case in list(zip(chans, CASES))[g0:g0 + group]:
                nb, win, conf, off, cn0, n, style, n_sym = case
                signs, bits = ls.data_signs(rng, n, nb, off, busy=True)
                amp = 3e5 if style == "plain" else 1e7
                i_p, q_p = ls.prompt_sums(rng, n, amp, cn0, signs=signs, phase=0.02)
                if style == "scale":
                    i_p[0], q_p[0] = 3, -2
                p = ls.prof(bs_epochs=nb, bs_win=win, bs_confirm=conf, bs_max=8, cn0_m=nb,
                            cn0_log2k=1, sym_epochs=n_sym, sym_shift=8)
                reqs = sig_reqs(ch, i_p, q_p, p, gen=ch % 16, bs_en=1, cn0_en=1, sym_en=1)
                self.plan[ch] = (case, signs)
                self.add_stream(seq_stream(ch, reqs))
            while any(not s.done for s in self.streams):
                await self.cycles(50)
            self.all_streams = getattr(self, "all_streams", []) + self.streams
        await self.wait_streams()
        for st in self.all_streams:
            (nb, win, conf, off, cn0, n, style, n_sym), signs = self.plan[st.ch]
            rsps = [r for _, _, r in st.log]
            dec = decision_epoch(nb, win, conf)
            first = next((e for e, r in enumerate(rsps) if r["bit_sync"]), None)
            if first != dec:
                self.error(f"chan {st.ch} (NB {nb}): BIT_SYNC first at epoch {first}, expected "
                           f"{dec}")
                continue
            bad = [e for e in range(dec, n) if rsps[e]["bit_pos"] != (e - off) % nb]
            if bad:
                self.error(f"chan {st.ch}: BIT_POS wrong at epochs {bad[:5]}")
            # the aligned symbols start at the first bit start from the decision epoch on
            sym = [(e, r["sym_bit"]) for e, r in enumerate(rsps) if r["sym_valid"] and e >= dec]
            start = next(e for e in range(dec, n) if (e - off) % nb == 0)
            exp_sym = [(e, int(signs[e] < 0)) for e in range(start + n_sym - 1, n, n_sym)]
            if sym != exp_sym:
                self.error(f"chan {st.ch}: symbols after the decision {sym[:6]}, data bits "
                           f"{exp_sym[:6]}")
            self.cov("bsync_checked")
        self.streams = self.all_streams
        await self.finish()
        if self.model.busy():
            self.error(f"test: search contexts still busy 0x{self.model.busy():x}")
        self.need_cover(["bsync_checked", "bsync_found", "cn0_block_realign",
                         "sym_boundary_bsync", "corner_bsync_at_pos0",
                         "corner_sync_at_symbol_end"])
