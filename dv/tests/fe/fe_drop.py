"""Full core-side FIFO: the core clock is stopped (the FIFO read side cannot be stalled through
word_ready_i, which must stay high), so the four-word FIFO fills and every later word is
dropped; drop_evt_o pulses once per dropped word, CNT_DROP and CNT_WORD count, STATUS.FIFO_FULL
reads 1 during the stall, and the first word after the gap carries disc = 1. Every delivered
word is bit-exact with the model; exactly four words written after the stop are delivered
before the gap.
"""

import numpy as np
import pyuvm
from cocotb.triggers import RisingEdge
from cocotb.utils import get_sim_time

from acg_env.fe_env import FeTestBase, default_static, shift_for
from acg_model import fe as fem
from acg_model import signal as sg


@pyuvm.test()
class FeFifoDrop(FeTestBase):
    SEED = 707
    WATCHDOG_CYCLES = 80000

    async def body(self):
        decim = 4
        st = default_static(self.cfg_name, decim, seed=4)
        gain, shift = shift_for(self.cfg_name, st, 2.0)
        dyn = fem.FeDynamic(gain=gain, shift=shift)
        await self.program(st, dyn)
        await self.wr(fem.CMD, fem.CMD_CLR_CNT)
        n_words = 40
        sig = sg.composite([sg.gps_l1ca(3, cn0_dbhz=50)], n_words * 8 * decim + 20,
                           bits=self.smp_bits, seed=12)
        self.send(sig)
        await self.sample_cycles(20)
        en_edge = await self.enable(st)
        t_en = self.fe_reg.last_ready_edge_ps
        # Let a few words through, then stop the core clock right after a word was seen.
        while len(self.words_since(t_en)) < 6:
            await RisingEdge(self.dut.clk_smp)
        await RisingEdge(self.dut.clk_core)
        self.clocks["clk_core"].stop()
        t_stop = get_sim_time("ps")
        stop_edge = self.edge_of(t_stop)
        await self.sample_cycles(8 * decim * 10)
        status = await self.rd(fem.STATUS)
        if not status & fem.STATUS_FIFO_FULL:
            self.error(f"STATUS 0x{status:08x}: FIFO_FULL not set while the FIFO is full")
        await self.sample_cycles(8 * decim * 2)
        self.clocks["clk_core"].start()
        t_restart = get_sim_time("ps")
        restart_edge = self.edge_of(t_restart)
        await self.drain_driver(60)
        edges, _, _ = self.accepted(en_edge)
        res = self.model(st, dyn, en_edge, int(edges[-1]) + 1)
        cnt = await self.read_counters()
        await self.disable(st)
        got = self.words_since(t_en)
        # Which model words were written: match by time tag.
        tags = [w.ttag for w in res.words]
        written = [False] * len(res.words)
        for w, _ in got:
            if w.ttag in tags:
                written[tags.index(w.ttag)] = True
            else:
                self.error(f"received word with unknown time tag {w.ttag}")
        exp = fem.apply_drops(res.words, written)
        self.check_words(exp, got, "FIFO drop")
        dropped = written.count(False)
        # FIFO write edges of the model words (completing sample + 10 cycles).
        wr_edges = res.edges[res.word_sample + 7 * decim] + fem.PIPE_TO_FIFO
        after_stop = [k for k in range(len(res.words)) if stop_edge < wr_edges[k]]
        first_drop = written.index(False) if dropped else None
        if not dropped:
            self.error("no word was dropped while the core clock was stopped")
        elif after_stop[:fem.FIFO_WORDS] != list(range(after_stop[0],
                                                      after_stop[0] + fem.FIFO_WORDS)) or \
                first_drop != after_stop[0] + fem.FIFO_WORDS:
            self.error(f"first dropped word {first_drop}, expected {after_stop[0] + 4} "
                       f"(the fifth written after the stop)")
        if first_drop is not None and wr_edges[first_drop] > restart_edge:
            self.error("the first dropped word was written after the core clock restarted")
        if any(not w for w, e in zip(written, wr_edges) if e > restart_edge + 20):
            self.error("words dropped long after the core clock restarted")
        if cnt["CNT_DROP"] != dropped:
            self.error(f"CNT_DROP {cnt['CNT_DROP']}, expected {dropped}")
        if cnt["CNT_WORD"] != len(got):
            self.error(f"CNT_WORD {cnt['CNT_WORD']}, expected {len(got)}")
        if len(self.dmon.times) != dropped:
            self.error(f"{len(self.dmon.times)} drop_evt_o pulses, expected {dropped}")
        for t, k in zip(self.dmon.times, [k for k, w in enumerate(written) if not w]):
            e = self.edge_of(t)
            if abs(e - wr_edges[k]) > 1:
                self.error(f"drop_evt_o at edge {e}, the dropped word {k} was offered at edge "
                           f"{wr_edges[k]}")
        self.logger.info(f"{len(got)} words delivered, {dropped} dropped "
                         f"(first dropped: word {first_drop})")
        if np.any(np.diff([w.ttag for w, _ in got]) <= 0):
            self.error("time tags not increasing")
