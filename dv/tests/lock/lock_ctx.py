"""Search-context pool: allocation of the lowest free context, a channel waiting while every
context is in use and served when one frees, and release at BIT_SYNC, on a stop (run_i) and
when BS_EN is cleared. BS_CTX channels search (one with a short search that synchronizes, the
others with the reset profile's long search), then, one waiting channel at a time:
1. W1 starts while every context is in use and waits; the short search synchronizes and W1
   takes its context;
2. W2 starts and waits; S1 leaves RUN (run_i low, its requests stop) and W2 takes its context;
3. W3 starts and waits; W1's BS_EN is cleared and W3 takes its context;
4. S1 restarts (run_i high, FIRST of a new generation) and waits; W2 leaves RUN and S1 takes
   its context;
5. W3 leaves RUN; X, out of RUN, sends requests with BS_EN and takes no context (a channel
   takes a context only while in RUN, lock chapter); once X is in RUN it takes the free one.
After each step the requests pause, and BS_BUSY and every channel's CH_LOCK (BS_SEARCH, lock
flags) are read and compared with the model; the step's waiting channel must hold a context
in the model (the plan) and the waits and releases must have happened (cover points). A stop
comes with no request of any channel in the 16 cycles before it (stop_channel)."""

import pyuvm

from acg_env import lock_stim as ls
from acg_env.lock_env import LOCK_LAT, LockTestBase, Stream
from acg_model import lock as lm


class Live:
    """A channel whose requests follow its current settings: a 40 dB-Hz signal with random
    data bits of NB epochs, every detector's enable as set by the test."""

    def __init__(self, test, ch, prof, gen=1):
        self.t = test
        self.ch = ch
        self.prof = prof
        self.gen = gen
        self.bs_en = 1
        self.e = 0
        self.off = 1  # first bit start (no decision on the first epoch of a bit)
        self.bits = {}
        self.stopped = False
        self.stream = Stream(ch, self.make, 1 << 30)

    def make(self, k, prev):
        if self.stopped:
            return None
        nb = self.prof["bs_epochs"]
        b = (self.e - self.off) // nb
        if b not in self.bits:
            self.bits[b] = 1 if self.t.rng.random() < 0.5 else -1
        i_p, q_p = ls.prompt_sums(self.t.rng, 1, 3e5, 40.0, signs=[self.bits[b]])
        r = lm.make_req(self.ch, i_p[0], q_p[0], self.prof, gen=self.gen, first=int(k == 0),
                        bs_en=self.bs_en, cn0_en=1)
        self.e += 1
        return r


@pyuvm.test()
class LockCtx(LockTestBase):
    SEED = 5808

    def start(self, ch, prof, gen=1):
        lv = Live(self, ch, prof, gen)
        self.live[ch] = lv
        self.add_stream(lv.stream)
        return lv

    async def until(self, cond, what, limit=60000):
        t0 = self.cycle
        while not cond():
            if self.cycle - t0 > limit:
                self.error(f"test: {what} not reached within {limit} cycles")
                return
            await self.cycles(1)

    async def pause_and_check(self, step):
        for s in self.streams:
            s.next_at = max(s.next_at, 1 << 40)
        await self.quiet()
        await self.check_reg(lm.R_BS_BUSY, f"BS_BUSY after step {step}")
        await self.check_chan_regs(sorted(self.live))
        for s in self.streams:
            s.next_at = self.cycle + 1
        self.cov(f"step{step}_checked")

    def settled(self, ch):
        """The channel's last request is answered and its next one is not due yet: a stop
        now does not race a request of the channel."""
        t = self.last_req_ch.get(ch)
        return t is not None and LOCK_LAT + 8 <= self.cycle - t <= 130

    def holds(self, ch):
        return self.model.ch[ch].ctx is not None

    async def body(self):
        self.start_loop()
        c = self.BS_CTX
        short = ls.prof(bs_epochs=4, bs_win=3, bs_confirm=1)
        long_ = ls.prof()
        base = 1 if self.NCH <= 8 else 20
        s_ch = [base + k for k in range(c)]
        w1, w2, w3 = base + c, base + c + 1, base + c + 2
        self.live = {}
        self.start(s_ch[0], short)
        for ch in s_ch[1:]:
            self.start(ch, long_)
        await self.until(lambda: all(self.holds(ch) for ch in s_ch[1:]), "contexts taken")
        # 1. W1 waits, the short search synchronizes, W1 takes its context
        self.start(w1, long_)
        await self.until(lambda: self.holds(w1), "W1 served")
        if not self.model.ch[s_ch[0]].bit_sync:
            self.error("test: W1 served before the short search synchronized")
        await self.pause_and_check(1)
        # 2. W2 waits; S1 leaves RUN; W2 takes its context
        self.start(w2, long_)
        await self.until(lambda: any(n == "bsync_ctx_wait" and ch == w2
                                     for ch, n in self.model.events), "W2 waiting")
        s1 = s_ch[1] if c > 1 else s_ch[0]
        await self.until(lambda: self.settled(s1), "S1 settled")
        self.live[s1].stopped = True
        await self.stop_channel(s1)
        self.live[w2].stream.next_at = self.cycle + 2 * LOCK_LAT
        await self.until(lambda: self.holds(w2), "W2 served")
        await self.pause_and_check(2)
        # 3. W3 waits; W1 clears BS_EN; W3 takes its context
        self.start(w3, long_)
        await self.until(lambda: any(n == "bsync_ctx_wait" and ch == w3
                                     for ch, n in self.model.events), "W3 waiting")
        self.live[w1].bs_en = 0
        await self.until(lambda: self.holds(w3), "W3 served")
        await self.pause_and_check(3)
        # 4. S1 restarts and waits; W2 leaves RUN; S1 takes its context
        await self.cycles(2 * LOCK_LAT)
        self.run_set(s1, 1)
        old = self.live[s1].stream
        self.streams.remove(old)
        self.start(s1, long_, gen=2)
        await self.until(lambda: self.live[s1].stream.log and not self.holds(s1),
                         "S1 waiting")
        await self.until(lambda: self.settled(w2), "W2 settled")
        self.live[w2].stopped = True
        await self.stop_channel(w2)
        self.live[s1].stream.next_at = self.cycle + 2 * LOCK_LAT
        await self.until(lambda: self.holds(s1), "S1 served")
        await self.pause_and_check(4)
        # 5. W3 leaves RUN (a context frees); X, out of RUN, sends requests with BS_EN and
        # takes no context; once in RUN it takes the free one
        await self.until(lambda: self.settled(w3), "W3 settled")
        self.live[w3].stopped = True
        await self.stop_channel(w3)
        x = base + c + 3
        self.run_set(x, 0)
        lx = self.start(x, long_)
        await self.until(lambda: len(lx.stream.log) >= 3, "X requests out of RUN")
        if self.holds(x):
            self.error("test: X holds a context out of RUN in the model")
        await self.pause_and_check(5)
        self.run_set(x, 1)
        await self.until(lambda: self.holds(x), "X served in RUN")
        await self.pause_and_check(6)
        for lv in self.live.values():
            lv.stopped = True
        await self.finish()
        self.need_cover(["bsync_ctx_wait", "ctx_release_found", "ctx_release_stop",
                         "ctx_release_bs_en", "bsync_not_in_run", "step6_checked"])
