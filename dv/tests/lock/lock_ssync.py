"""Secondary-code synchronization with each polarity for the codes of Galileo E1-C (CS25, 25
chips), GPS L5 (NH20 on Q5, NH10 on I5), Galileo E5a-Q (a 100-chip memory code of the model's
code package, as the E5a-Q codes are not typed in) and a 128-chip code (SEC_LEN = 0), on
prompt sums of the pilot at 40 dB-Hz (noise-free where chip errors are placed on purpose):
- SC_ERR = 0 and SC_CONFIRM = 2; SC_ERR = 2 with two chips of every code period inverted;
  SC_CONFIRM = 1 and 3; a channel with a non-matching code (no synchronization);
- checked against the generated signal, independently of the model: SEC_SYNC and SEC_NEW
  first in the epoch of the last chip of code period SC_CONFIRM after the history holds
  SEC_LEN epochs, SEC_NEW in that epoch only, SEC_NEG equal to the polarity sent;
- symbols (SYM_EPOCHS 4) on two channels start at the first epoch with SEC_IDX 0 after the
  synchronization (SEC_IDX as a code generator with SEC_EN = 0 counts it: the chip index of
  the epoch, and on one channel offset by 3 chips so that the symbol waits); the prompt of
  these channels carries the polarity only after the synchronization (secondary wipe-off, as
  software enables it), so each symbol's bit is the sign of the polarity sent; one channel has
  SEC_IDX 0 in the epoch of the synchronization (the aligned symbol starts there, lock chapter,
  Details fixed by the design) and one synchronizes in the last epoch of a symbol (discarded);
- every response bit-exact against the model.
In the smallest configuration the channels run in batches of eight."""

import numpy as np
import pyuvm

from acg_env import lock_stim as ls
from acg_env.lock_env import LockTestBase, seq_stream, sig_reqs
from acg_model import codes

# (name, SEC_LEN, polarity, SC_ERR, SC_CONFIRM, chip errors per period, first chip, noise,
#  symbols, SEC_IDX offset)
CASES = [
    ("CS25", 25, +1, 0, 2, 0, 3, 40.0, False, 0),
    ("CS25", 25, -1, 0, 2, 0, 12, 40.0, True, 0),
    ("NH20", 20, +1, 2, 2, 2, 0, None, False, 0),
    ("NH20", 20, -1, 0, 3, 0, 7, 40.0, False, 0),
    ("NH10", 10, +1, 0, 1, 0, 5, 40.0, True, 3),
    ("NH10", 10, -1, 1, 2, 1, 9, None, False, 0),
    ("CS100", 100, +1, 0, 2, 0, 50, 40.0, False, 0),
    ("CS100", 100, -1, 3, 2, 3, 99, None, False, 0),
    ("CS128", 0, -1, 0, 2, 0, 17, 40.0, False, 0),
    ("WRONG", 25, +1, 0, 2, 0, 0, 40.0, False, 0),
    # SEC_IDX 0 in the epoch of the synchronization: the aligned symbol starts there
    ("NH20", 20, +1, 0, 2, 0, 7, 40.0, True, None),
    # synchronization in the last epoch of a symbol: that symbol is discarded
    ("NH10", 10, -1, 0, 1, 0, 4, 40.0, True, 3),
]


def code_of(name):
    """Secondary code as an integer, chip k at bit k (1 = -1)."""
    if name == "NH20":
        bits = codes.bits_from_string(codes.NH20)
    elif name == "NH10":
        bits = codes.bits_from_string(codes.NH10)
    elif name in ("CS25", "WRONG"):
        bits = codes.bits_from_hex(*codes.E1C_SEC_HEX)
    elif name == "CS100":
        bits = codes.memory_code(100, 7)
    else:
        bits = codes.memory_code(128, 9)
    return sum(int(b) << k for k, b in enumerate(bits))


def sync_epoch(n_len, first_chip, confirm):
    """Epoch of the last chip of code period 'confirm' after the history holds n_len epochs."""
    e0 = next(e for e in range(n_len - 1, 3 * n_len) if (first_chip + e) % n_len == n_len - 1)
    return e0 + (max(confirm, 1) - 1) * n_len


@pyuvm.test()
class LockSsync(LockTestBase):
    SEED = 5909

    async def body(self):
        self.start_loop()
        rng = self.rng
        chans = list(range(self.NCH)) if self.NCH <= 8 else [4 + 10 * k for k in range(12)]
        batch = 8 if self.NCH <= 8 else len(CASES)
        self.plan = {}
        self.idx_off = {}
        done = []
        for b0 in range(0, len(CASES), batch):
            for k in range(b0, min(b0 + batch, len(CASES))):
                ch = chans[k % len(chans)]
                name, slen, pol, err, conf, nerr, fc, cn0, sym, idx_off = CASES[k]
                n_len = slen or 128
                code = code_of(name)
                n = sync_epoch(n_len, fc, conf) + 30
                if idx_off is None:
                    idx_off = (-(fc + sync_epoch(n_len, fc, conf))) % n_len
                self.idx_off[k] = idx_off
                signs = ls.sec_signs(code, n_len, n, fc, pol)
                if name == "WRONG":
                    signs = ls.sec_signs(code ^ 0x0F0F0F, n_len, n, fc, pol)
                if nerr:
                    for e in range(n):
                        if (fc + e) % n_len in range(5, 5 + 2 * nerr, 2):
                            signs[e] = -signs[e]
                if sym:
                    # secondary wipe-off from the epoch after the synchronization on: the
                    # prompt then carries the polarity only
                    for e in range(sync_epoch(n_len, fc, conf) + 1, n):
                        signs[e] = pol
                i_p, q_p = ls.prompt_sums(rng, n, 2e5, cn0, signs=signs, phase=0.01)
                p = ls.prof(sc_err=err, sc_confirm=conf, sym_epochs=4, sym_shift=6)
                reqs = sig_reqs(ch, i_p, q_p, p, gen=k % 16, sc_en=1, sym_en=int(sym),
                                sec_len=slen, sec_code=code,
                                sec_idx=lambda e, f=fc, m=n_len, o=idx_off: (f + e + o) % m)
                self.plan[ch] = (CASES[k], signs)
                st = self.add_stream(seq_stream(ch, reqs))
                done.append((k, st))
            while any(not s.done for s in self.streams):
                await self.cycles(50)
        await self.wait_streams()
        for k, st in done:
            name, slen, pol, err, conf, nerr, fc, cn0, sym, _ = CASES[k]
            idx_off = self.idx_off[k]
            n_len = slen or 128
            rsps = [r for _, _, r in st.log]
            first = next((e for e, r in enumerate(rsps) if r["sec_sync"]), None)
            news = [e for e, r in enumerate(rsps) if r["sec_new"]]
            if name == "WRONG":
                if first is not None:
                    self.error(f"chan {st.ch}: SEC_SYNC on a code that does not match")
                continue
            exp = sync_epoch(n_len, fc, conf)
            if first != exp or news != [exp]:
                self.error(f"case {k} {name} pol {pol}: SEC_SYNC first at {first}, SEC_NEW at "
                           f"{news}, expected {exp}")
                continue
            if rsps[exp]["sec_neg"] != int(pol < 0):
                self.error(f"case {k} {name}: SEC_NEG {rsps[exp]['sec_neg']}, polarity {pol}")
            self.cov(f"ssync_checked_{n_len}_{'neg' if pol < 0 else 'pos'}")
            if sym:
                # the aligned symbol starts at the first epoch with SEC_IDX 0 from the epoch
                # of the synchronization on
                start = next(e for e in range(exp, len(rsps))
                             if (fc + e + idx_off) % n_len == 0)
                got = [e for e, r in enumerate(rsps) if r["sym_valid"] and e >= exp]
                want = list(range(start + 3, len(rsps), 4))
                if got != want:
                    self.error(f"case {k}: symbols after SEC_SYNC at {got}, expected {want}")
                bits = {rsps[e]["sym_bit"] for e in got}
                if bits != {int(pol < 0)}:
                    self.error(f"case {k}: symbol bits {bits} with polarity {pol}")
                self.cov("sym_after_ssync_checked")
        self.streams = [s for _, s in done]
        await self.finish()
        names = [f"ssync_len_{n}" for n in (25, 20, 10, 100)]
        self.need_cover(names + ["ssync_pos", "ssync_neg", "sym_after_ssync_checked",
                                 "ssync_checked_100_neg", "ssync_checked_10_pos",
                                 "corner_ssync_at_idx0", "corner_sync_at_symbol_end"])
