"""FIRST and OVERRUN requests. Channels with every detector enabled (fast lock, C/N0 every 8
epochs, a false lock every 4 epochs, bit synchronization of 4-epoch bits, symbols of 4 epochs)
get OVERRUN requests in the middle of their run (while searching with a context, after the
bit synchronization, in a C/N0 block and a false-lock window), then a FIRST request that
starts a new generation, then more OVERRUN requests, then a FIRST request that is also an
OVERRUN (a third generation) and ordinary requests after it. Checked besides the bit-exact
comparison, by model runs independent of the unit:
- an OVERRUN response reports the state of the previous response (lock flags, BIT_SYNC,
  BIT_POS, SEC_SYNC, SEC_NEG, CN0_VALID, CN0) with FALSE_LOCK, FL_CORR, SEC_NEW and SYM_VALID 0;
- the responses to the other requests equal those of a model that never saw the OVERRUN
  requests (an OVERRUN changes nothing);
- the responses after FIRST equal those of a fresh model given the same requests (FIRST
  resets the whole lock state, BIT_SYNC and CN0_VALID included);
- FIRST with OVERRUN reports the reset state and writes it (lock chapter, Details fixed by the
  design): the requests after it behave as after FIRST;
- an OVERRUN sets no CHG_MASK bit and raises no lock_evt_o pulse (the lock_evt_o check)."""

import numpy as np
import pyuvm

from acg_env import lock_stim as ls
from acg_env.lock_env import LockTestBase, seq_stream
from acg_model import lock as lm

STATE_FIELDS = ["opt_lock", "pess_lock", "bit_sync", "bit_pos", "sec_sync", "sec_neg",
                "cn0_valid", "cn0"]
EVENT_FIELDS = ["false_lock", "fl_corr", "sec_new", "sym_valid", "sym_bit", "sym_soft"]


@pyuvm.test()
class LockFirstOverrun(LockTestBase):
    SEED = 5303

    def plan(self, ch, off, n1, n2, n3, ovr1, ovr2):
        """Requests of generations 1 (FIRST at 0), 2 (FIRST at n1) and 3 (FIRST with OVERRUN
        at n1 + n2, then ordinary requests); OVERRUN requests with random fields inserted
        before the epochs listed in ovr1 (generation 1) and ovr2 (generation 2, relative)."""
        rng = self.rng
        p = ls.prof(k1=65535, lo=3, lp=5, cn0_m=4, cn0_log2k=1, fl_log2n=2, fl_ratio=1540,
                    fl_thr=1000, bs_epochs=4, bs_win=2, bs_confirm=2, sym_epochs=4,
                    sym_shift=4)
        n = n1 + n2 + n3
        signs, _ = ls.data_signs(rng, n, 4, off)
        i_p, q_p = ls.prompt_sums(rng, n, 4e5, 45.0, signs=signs, phase=0.01)
        reqs = []
        for e in range(n):
            gen = 1 if e < n1 else 2 if e < n1 + n2 else 3
            cc = int(rng.integers(-60, -20))
            r = lm.make_req(ch, i_p[e], q_p[e], p, gen=gen, first=int(e in (0, n1, n1 + n2)),
                            overrun=int(e == n1 + n2), bs_en=1, fl_en=1, cn0_en=1, sym_en=1,
                            code_corr=cc)
            ovr = ovr1 if e < n1 else [n1 + k for k in ovr2]
            if e in ovr:
                reqs.append(dict(r, overrun=1, first=0, i_p=int(rng.integers(0, 1 << 32)),
                                 code_corr=int(rng.integers(0, 1 << 32))))
            reqs.append(r)
        return reqs, (n1, n1 + n2)

    async def body(self):
        self.start_loop()
        chans = [1, 4] if self.NCH <= 8 else [17, 90]
        plans = {}
        for k, ch in enumerate(chans):
            reqs, starts = self.plan(ch, 1 + 2 * k, 40, 30, 12, [10, 11, 25, 39], [0, 5, 29])
            plans[ch] = starts
            self.add_stream(seq_stream(ch, reqs))
        await self.wait_streams()
        for st in self.streams:
            starts = plans[st.ch]
            ref = lm.LockModel(self.NCH)
            fresh = None
            k_real = 0
            prev = None
            last1 = None
            for cyc, req, rsp in st.log:
                if req["overrun"] and not req["first"]:
                    self.cov("overrun_checked")
                    for f in STATE_FIELDS:
                        if prev is not None and rsp[f] != prev[f]:
                            self.error(f"chan {st.ch}: OVERRUN response {f} = {rsp[f]}, "
                                       f"previous response {prev[f]}")
                    for f in EVENT_FIELDS:
                        if rsp[f]:
                            self.error(f"chan {st.ch}: OVERRUN response {f} = {rsp[f]}")
                    if rsp["changed"]:
                        self.error(f"chan {st.ch}: OVERRUN sets CHG_MASK")
                    continue
                if k_real in starts:
                    fresh = lm.LockModel(self.NCH)
                if k_real == starts[0]:
                    last1 = prev
                r_ref = ref.request(req)
                if fresh is not None:
                    r_fresh = fresh.request(req)
                    if lm.rsp_only(r_fresh) != lm.rsp_only(rsp):
                        self.error(f"chan {st.ch} epoch {k_real}: after FIRST the response "
                                   f"differs from a fresh model's")
                if lm.rsp_only(r_ref) != lm.rsp_only(rsp):
                    self.error(f"chan {st.ch} epoch {k_real}: the OVERRUN requests changed "
                               f"the response")
                if req["first"] and req["overrun"]:
                    self.cov("first_overrun_checked")
                    if any(rsp[f] for f in STATE_FIELDS + EVENT_FIELDS) or rsp["changed"]:
                        self.error(f"chan {st.ch}: FIRST with OVERRUN does not report the "
                                   f"reset state: {lm.rsp_only(rsp)}")
                prev = rsp
                k_real += 1
            if not (last1 and last1["bit_sync"] and last1["cn0_valid"] and last1["pess_lock"]):
                self.error(f"test: chan {st.ch} not synchronized and locked before FIRST")
            if not prev["opt_lock"]:
                self.error(f"test: chan {st.ch} not locked again after FIRST with OVERRUN")
        await self.finish()
        self.need_cover(["overrun_checked", "first_overrun_checked", "overrun", "first",
                         "bsync_found", "false_lock", "cn0_update", "sym_valid"])
