"""NOTCH_STAT through an automatic engage and release and across a stream stop: every notch in
AUTO with TRACK, ENG_CNT = 2, REL_CNT = 3, the monitor on (one capture a group, the shortest
repetition interval R). Stream 1: a strong CW tone in captures 0 .. 2 and 6, noise alone in
captures 3 .. 5; stream 2: the tone in captures 0 .. 3, noise in 4 and 5. While each stream
runs NOTCH_STAT of every notch is read back to back (several reads a block) and each read is
compared with the model's state of the block it falls in: E, MODE, ENGC, RELC and the bin
change together at block boundaries, a decision made at block k_t showing from block
k_t + 1 (front-end chapter, sections 16.2, 16.5 and 17.7). A read within one cycle of a
boundary may show either block. After each stop NOTCH_STAT and NOTCH_THETA keep the last
block's values, also after the host notch registers are written again; from the next stream
start (before its first sample) they show the stream-start state, ENGC = RELC = 0 (section
12.2). Independently of the model, notch 0 follows the chapter's schedule: ENGC 1 from block
R / 32 + 1, engaged from 2 R / 32 + 1, RELC 1 and 2 from 4 R / 32 + 1 and 5 R / 32 + 1,
released at 6 R / 32 + 1 and ENGC 1 in the last block of stream 1 (the value kept after the
stop); engaged with RELC 2 in the last block of stream 2."""

import numpy as np
import pyuvm

from acg_env.fe_intf_env import FeIntfTestBase, default_static, shift_for
from acg_model import fe as fem
from acg_model import fe_intf as fi
from acg_model import signal as sg

F_TONE = -3.1e6
JN_DB = 10.0


@pyuvm.test()
class FeNotchStat(FeIntfTestBase):
    SEED = 1901
    WATCHDOG_CYCLES = 900000

    def setup(self):
        r = fi.mon_int_min(self.npts)
        st = default_static(self.cfg_name, 20, seed=2)
        st.intf = fi.IntfStatic(mon_en=1, avg=0, mon_int=r, det_ratio=0x100)
        gain, shift = shift_for(self.cfg_name, st, 2.0)
        idyn = fi.IntfDynamic(k=8, step=12, eng_ratio=0x200, rel_ratio=0x100, eng_cnt=2,
                              rel_cnt=3, notches=[fi.NotchHost(fi.MODE_AUTO, 1, 0)] * self.nn)
        return r, st, fem.FeDynamic(gain=gain, shift=shift, intf=idyn)

    def signal(self, r, n_cap, spans, seed):
        tones = [sg.Tone(F_TONE, JN_DB, phase=0.2 + a, start=a * r,
                         length=None if b is None else (b - a) * r) for a, b in spans]
        return sg.composite([], n_cap * r + 64, bits=self.smp_bits, seed=seed,
                            interference=tones)

    async def read_stats(self, out):
        for j in range(self.nn):
            v = await self.rd(fi.NOTCH_STAT + fi.NOTCH_STRIDE * j)
            # the value of the request cycle, two edges before the edge that ends the ready
            # cycle (register port: ready in the cycle after the request)
            out.append((j, self.edge_of(self.fe_reg.last_ready_edge_ps) - 2, v))

    def check_reads(self, res, reads, what):
        """Each read against the model's block state: the block whose first sample's
        boundary update (MIX edge, accepting edge + 2) came last before the read's request
        cycle; block 0's state before the first boundary (from the stream start)."""
        starts = np.asarray(res.edges[::fi.BLOCK], dtype=np.int64) + 2
        blocks = res.intf.blocks
        bad = 0
        seen = set()
        for j, a, v in reads:
            ks = {max(int(np.searchsorted(starts, a + d, side="right")) - 1, 0)
                  for d in (-1, 0, 1)}
            exp = {fi.notch_stat(blocks[min(k, len(blocks) - 1)][j], self.lg) for k in ks}
            if len(ks) == 1:
                seen.add(next(iter(ks)))
            if v not in exp:
                if bad < 5:
                    self.error(f"{what}: NOTCH_STAT_{j} read 0x{v:08x} in block(s) "
                               f"{sorted(ks)}, model " + ", ".join(f"0x{x:08x}" for x in exp))
                bad += 1
        if bad:
            self.error(f"{what}: {bad} of {len(reads)} NOTCH_STAT reads differ from the model")
        missing = [k for k in range(len(blocks)) if k not in seen]
        if missing:
            self.error(f"{what}: no NOTCH_STAT read inside block(s) {missing[:8]} "
                       f"({len(missing)} blocks)")
        self.logger.info(f"{what}: {len(reads)} NOTCH_STAT reads over {len(blocks)} blocks")

    def check_schedule(self, res, expect, what):
        """Notch 0's (E, ENGC, RELC) at the chapter's decision blocks."""
        b = res.intf.blocks
        for k, (e, engc, relc) in expect:
            kk = len(b) - 1 if k is None else k
            got = (b[kk][0][0], b[kk][0][3], b[kk][0][4])
            if got != (e, engc, relc):
                self.error(f"{what}: model notch 0 in block {kk}: (E, ENGC, RELC) {got}, "
                           f"{(e, engc, relc)} expected from the chapter")

    async def one(self, r, st, dyn, sig, what, prev=None):
        reads = []
        start = []

        async def at_start():
            # stream started, no sample presented yet
            for j in range(self.nn):
                start.append((j, await self.rd(fi.NOTCH_STAT + fi.NOTCH_STRIDE * j),
                              await self.rd(fi.NOTCH_THETA + fi.NOTCH_STRIDE * j)))

        async def during(en_edge):
            while not self.rf.drv.idle():
                await self.read_stats(reads)
            return []

        if prev is not None:
            # the stopped stream's values, also after the host registers are written again
            await self.program(st, dyn)
            await self.check_intf_regs(prev, f"{what}: previous stream after its stop and "
                                       "new host values", running=False)
        res = await self.run_intf(st, dyn, sig, during=during, at_start=at_start, what=what)
        self.check_reads(res, reads, what)
        for j, stat, th in start:
            s0 = res.intf.blocks[0][j]
            if stat != fi.notch_stat(s0, self.lg) or th != s0[1]:
                self.error(f"{what}: at the stream start NOTCH_STAT_{j} 0x{stat:08x}, "
                           f"NOTCH_THETA_{j} 0x{th:08x}; stream-start state 0x"
                           f"{fi.notch_stat(s0, self.lg):08x}, 0x{s0[1]:08x} expected")
        last = res.intf.blocks[-1]
        self.logger.info(f"{what}: last block {len(res.intf.blocks) - 1}: notch (E, TH, ENGC, "
                         f"RELC) " + ", ".join(f"({s[0]}, 0x{s[1]:08x}, {s[3]}, {s[4]})"
                                               for s in last))
        return res

    async def body(self):
        r, st, dyn = self.setup()
        k = [(c + 1) * r // fi.BLOCK + 1 for c in range(7)]  # block of capture c's decision
        sig1 = self.signal(r, 7, [(0, 3), (6, None)], 43)
        res1 = await self.one(r, st, dyn, sig1, "engage, release, ENGC at the stop")
        self.check_schedule(res1, [(k[0] - 1, (0, 0, 0)), (k[0], (0, 1, 0)),
                                   (k[1] - 1, (0, 1, 0)), (k[1], (1, 0, 0)),
                                   (k[3], (1, 0, 1)), (k[4], (1, 0, 2)),
                                   (k[5] - 1, (1, 0, 2)), (k[5], (0, 0, 0)),
                                   (k[6], (0, 1, 0)), (None, (0, 1, 0))], "stream 1")
        if len(res1.intf.blocks) - 1 != k[6]:
            self.error(f"stream 1: last block {len(res1.intf.blocks) - 1}, {k[6]} expected")
        sig2 = self.signal(r, 6, [(0, 4)], 44)
        res2 = await self.one(r, st, dyn, sig2, "engaged, RELC at the stop", prev=res1)
        self.check_schedule(res2, [(k[1], (1, 0, 0)), (k[4], (1, 0, 1)),
                                   (None, (1, 0, 2))], "stream 2")
        # stream 2's start cleared what stream 1 left: its last check is the stopped one
        await self.program(st, dyn)
        await self.check_intf_regs(res2, "stream 2 after its stop and new host values",
                                   running=False)
