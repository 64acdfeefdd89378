"""Front-end unit environment: output-word and drop-event monitors, the conditioner and time
base register helpers, and the test base class of the acg_fe unit testbench (dv/tb/acg_fe_tb.sv).

Time references: sample-clock edges are numbered from 0 = the first rising edge at which the
sample-domain reset is seen released (the RF monitor's cycle numbers). The time base value
that a sample accepted at edge c sees on time_i is c (the count is 0 until the first edge
after the reset release and counts every edge after that; fe.rst section 13).
"""

import cocotb
import numpy as np
import pyuvm
from cocotb.triggers import ReadOnly, RisingEdge, Timer
from cocotb.utils import get_sim_time

from acg_agents.rf_driver import RfBurst, RfBus
from acg_agents.rf_monitor import RfAgent
from acg_env.env_base import PERIOD_CORE_PS, PERIOD_SAMPLE_PS, AcgTestBase, RegPortMaster
from acg_model import cfg as acg_cfg
from acg_model import fe as fem
from acg_model.smp import SWord

FE_BASE = 0x10000
TB_BASE = 0x18000


class FeWordMonitor(pyuvm.uvm_monitor):
    """Collects the words at the FIFO read side (core clock): (SWord, ps of the core edge
    after which word_valid_o was first high for it)."""

    def build_phase(self):
        self.dut = cocotb.top
        self.words = []

    async def run_phase(self):
        d = self.dut
        while True:
            await RisingEdge(d.clk_core)
            await ReadOnly()
            if not int(d.rst_core_n.value):
                continue
            if int(d.word_valid.value):
                w = SWord(int(d.word_smp.value), int(d.word_ttag.value), int(d.word_disc.value))
                self.words.append((w, get_sim_time("ps")))
                if not int(d.word_ready.value):
                    raise AssertionError("testbench: word_ready low while word_valid high")


class FeDropMonitor(pyuvm.uvm_monitor):
    """Counts drop_evt_o pulses (sample clock) and keeps their edge times (ps)."""

    def build_phase(self):
        self.dut = cocotb.top
        self.times = []

    async def run_phase(self):
        d = self.dut
        while True:
            await RisingEdge(d.clk_smp)
            await ReadOnly()
            if int(d.rst_smp_n.value) and int(d.drop_evt.value):
                self.times.append(get_sim_time("ps"))


class FeTestBase(AcgTestBase):
    """Clocks, resets, agents and register helpers of the acg_fe unit testbench."""

    CLOCKS = {"clk_smp": PERIOD_SAMPLE_PS, "clk_core": PERIOD_CORE_PS}
    CLOCK_OFFSETS = {"clk_core": 611}
    RESETS = {"rst_smp_n": "clk_smp", "rst_core_n": "clk_core"}
    WATCHDOG_CLOCK = "clk_smp"

    def build_env(self):
        self.cfg_name, self.cfg = acg_cfg.current()
        self.P = self.cfg["fe_taps_per_phase"]
        self.smp_bits = self.cfg["smp_bits"]
        d = self.dut
        self.rf = RfAgent("rf", self)
        self.rf.bus = RfBus(d.clk_smp, d.rf_valid, d.rf_i, d.rf_q, 1)
        self.rf.rst_n = d.rst_smp_n
        self.rf.seed = self.SEED
        self.wmon = FeWordMonitor("wmon", self)
        self.dmon = FeDropMonitor("dmon", self)
        self.fe_reg = RegPortMaster(d, "fe_reg", d.clk_smp)
        self.tb_reg = RegPortMaster(d, "tb_reg", d.clk_smp)

    async def init_inputs(self):
        d = self.dut
        d.rf_valid.value = 0
        d.rf_i.value = 0
        d.rf_q.value = 0
        d.tcap.value = 0
        d.word_ready.value = 1
        self.fe_reg.idle()
        self.tb_reg.idle()

    # ---------------------------------------------------------------- time references
    def t0(self):
        return self.rf.mon.t0_ps

    def edge_of(self, t_ps):
        """Sample edge number of a sample-clock edge time."""
        return (t_ps - self.t0()) // PERIOD_SAMPLE_PS

    def edge_time(self, edge):
        return self.t0() + edge * PERIOD_SAMPLE_PS

    async def sample_cycles(self, n):
        for _ in range(n):
            await RisingEdge(self.dut.clk_smp)

    # ---------------------------------------------------------------- registers
    async def wr(self, off, val, expect_err=0, wstrb=0xF):
        err = await self.fe_reg.write(FE_BASE + off, val, wstrb)
        if err != expect_err:
            self.error(f"fe write 0x{off:03x} = 0x{val:08x}: err {err}, expected {expect_err}")
        return err

    async def rd(self, off, expect_err=0):
        val, err = await self.fe_reg.read(FE_BASE + off)
        if err != expect_err:
            self.error(f"fe read 0x{off:03x}: err {err}, expected {expect_err}")
        return val

    async def check_reg(self, off, expected, what=None):
        val = await self.rd(off)
        if val != expected & 0xFFFFFFFF:
            self.error(f"{what or hex(off)}: read 0x{val:08x}, expected 0x{expected:08x}")
        return val

    def ctrl_value(self, st, en):
        v = fem.CTRL_EN if en else 0
        if st.fmt2:
            v |= fem.CTRL_FMT2
        if st.mix_en:
            v |= fem.CTRL_MIX_EN
        if st.blank_en:
            v |= fem.CTRL_BLANK_EN
        return v

    async def write_dynamic(self, dyn):
        await self.wr(fem.NCO_FREQ, dyn.nco_freq)
        await self.wr(fem.BLANK_THR, dyn.thr)
        await self.wr(fem.BLANK_EXT, dyn.ext)
        await self.wr(fem.GAIN, dyn.gain_reg())

    async def program(self, st, dyn):
        """Static and dynamic settings with the port disabled; coefficients row by row."""
        await self.wr(fem.CTRL, self.ctrl_value(st, False))
        await self.wr(fem.DECIM, st.decim)
        await self.wr(fem.BLANK_WIN, st.blank_win)
        await self.wr(fem.AGC_IN_WIN, st.agc_in_win)
        await self.wr(fem.AGC_OUT_WIN, st.agc_out_win)
        await self.write_dynamic(dyn)
        rows = fem.coef_rows(st.coef, st.decim, self.P)
        for r, row in enumerate(rows):
            for p, h in enumerate(row):
                await self.wr(fem.COEF + 0x40 * r + 4 * p, h & 0xFFFFFFFF)

    async def check_coef(self, st, rows=None):
        """Read back the coefficient window (sign-extended) for the rows given."""
        allrows = fem.coef_rows(st.coef, st.decim, self.P)
        for r in (range(st.decim) if rows is None else rows):
            for p in range(self.P):
                await self.check_reg(fem.COEF + 0x40 * r + 4 * p, allrows[r][p] & 0xFFFFFFFF,
                                     f"COEF r{r} p{p}")
                if self.fe_reg.last_wait != 2:
                    self.error(f"COEF read answered after {self.fe_reg.last_wait} cycles, "
                               "specified: third cycle")

    async def enable(self, st):
        """CTRL.EN = 1; returns the edge number of the first sample that can be accepted."""
        await self.wr(fem.CTRL, self.ctrl_value(st, True))
        return self.edge_of(self.fe_reg.last_ready_edge_ps)

    async def disable(self, st):
        """CTRL.EN = 0; returns the edge number from which no sample is accepted."""
        await self.wr(fem.CTRL, self.ctrl_value(st, False))
        return self.edge_of(self.fe_reg.last_ready_edge_ps)

    async def apply(self):
        """CMD.APPLY; returns the edge number from which the update can be taken."""
        await self.wr(fem.CMD, fem.CMD_APPLY)
        return self.edge_of(self.fe_reg.last_ready_edge_ps)

    # ---------------------------------------------------------------- stimulus
    def send(self, sig, valid=None):
        """Queue a PortSignal (or (i, q) arrays) on the port."""
        i = sig.i_code if hasattr(sig, "i_code") else sig[0]
        q = sig.q_code if hasattr(sig, "q_code") else sig[1]
        self.rf.drv.push(RfBurst("b", 0, i, q, valid))

    async def drain_driver(self, extra=0):
        while not self.rf.drv.idle():
            await RisingEdge(self.dut.clk_smp)
        await self.sample_cycles(extra)

    def accepted(self, en_edge, stop_edge=None):
        """(edges, i, q) of the samples accepted in [en_edge, stop_edge)."""
        cyc, i, q = self.rf.mon.arrays(0)
        sel = cyc >= en_edge
        if stop_edge is not None:
            sel &= cyc < stop_edge
        return cyc[sel], i[sel], q[sel]

    def model(self, st, dyn, en_edge, stop_edge=None, updates=()):
        edges, i, q = self.accepted(en_edge, stop_edge)
        res = fem.FeModel(self.P, self.smp_bits, st, dyn, updates).run(i, q, edges)
        res.edges = edges
        return res

    # ---------------------------------------------------------------- checks
    def words_since(self, t_ps):
        return [(w, t) for (w, t) in self.wmon.words if t > t_ps]

    def check_words(self, exp, got, what, latency_edges=None):
        """Compare received words (list of (SWord, ps)) with the expected list in order."""
        n = min(len(exp), len(got))
        for k in range(n):
            if got[k][0] != exp[k]:
                self.error(f"{what}: word {k}: got {got[k][0]}, expected {exp[k]}")
        if len(got) != len(exp):
            self.error(f"{what}: {len(got)} words received, {len(exp)} expected")
        if latency_edges is not None:
            self.check_latency(exp[:n], got[:n], latency_edges, what)

    def check_latency(self, exp, got, complete_edges, what):
        """Words appear 2 to 3 core cycles after the FIFO write, which is 10 sample cycles
        after the accepting edge of the word's completing sample (fe.rst sections 10, 14)."""
        lo, hi = 10 ** 9, -1
        for k, ((w, t_ps), edge) in enumerate(zip(got, complete_edges)):
            t_write = self.edge_time(int(edge) + fem.PIPE_TO_FIFO)
            n_core = self.edge_count("clk_core", t_write, t_ps)
            lo, hi = min(lo, n_core), max(hi, n_core)
            if not 2 <= n_core <= 3:
                self.error(f"{what}: word {k} seen {n_core} core edges after its FIFO write "
                           "edge (accept + 10 sample cycles), specified 2 to 3")
        self.logger.info(f"{what}: FIFO write to word_valid_o: {lo} .. {hi} core cycles")

    async def run_stream(self, st, dyn, sig, valid=None, pre=None, during=None, what="",
                         check_latency=True, counters=True):
        """One stream: program (port disabled), clear the counters, queue 'pre' (presented
        before the enable) and 'sig', enable while the driver runs, run 'during' (a coroutine
        function taking the enable edge and returning [(apply_edge, FeDynamic)]), wait for the
        driver, check the AGC state, disable, then check every word and the counters against
        the model. Returns the model result."""
        await self.program(st, dyn)
        await self.wr(fem.CMD, fem.CMD_CLR_CNT)
        sent0 = len(self.rf.mon.cycles[0]) + sum(len(b) for b in self.rf.drv.queues[0])
        n_pre = 0
        if pre is not None:
            self.send(pre)
            n_pre = len(pre.i_code)
        self.send(sig, valid)
        await self.sample_cycles(40)
        en_edge = await self.enable(st)
        t_en = self.fe_reg.last_ready_edge_ps
        if st.agc_in_win > 40 and st.agc_out_win * st.decim > 40:
            # The window counters restart from 0 at the stream start (fe.rst section 11).
            await self.check_reg(fem.AGC_IN_CNT, 0, f"{what} AGC_IN_CNT at the stream start")
            await self.check_reg(fem.AGC_OUT_CNT, 0, f"{what} AGC_OUT_CNT at the stream start")
        applies = await during(en_edge) if during is not None else []
        await self.drain_driver(40)
        edges, _, _ = self.accepted(en_edge)
        updates = []
        for a_edge, a_dyn in applies:
            idx = int(np.searchsorted(edges, a_edge))
            updates.append((idx, a_dyn))
        res = self.model(st, dyn, en_edge, int(edges[-1]) + 1, updates)
        res.updates = updates
        res.en_edge = en_edge
        # accepted sample n is sample n + sig_offset of 'sig'
        res.sig_offset = int(np.searchsorted(self.rf.mon.arrays(0)[0], en_edge)) - sent0 - n_pre
        await self.check_reg(fem.AGC_IN_CNT, len(res.hist_in), f"{what} AGC_IN_CNT")
        await self.check_reg(fem.AGC_OUT_CNT, len(res.hist_out), f"{what} AGC_OUT_CNT")
        if res.hist_in:
            await self.check_hist(fem.HIST_IN, res.hist_in[-1], f"{what} HIST_IN")
        if res.hist_out:
            await self.check_hist(fem.HIST_OUT, res.hist_out[-1], f"{what} HIST_OUT")
        if updates:
            await self.check_reg(fem.APPLY_IDX, updates[-1][0], f"{what} APPLY_IDX")
        st_val = await self.rd(fem.STATUS)
        if st_val & fem.STATUS_APPLY_BUSY:
            self.error(f"{what}: APPLY_BUSY still set at the end of the stream")
        res.stop_edge = await self.disable(st)
        got = self.words_since(t_en)
        lat = res.edges[res.word_sample + 7 * st.decim] if check_latency else None
        self.check_words(res.words, got, what, lat)
        if counters:
            await self.check_counters({"CNT_BLANK": res.cnt_blank, "CNT_SAT_I": res.cnt_sat_i,
                                       "CNT_SAT_Q": res.cnt_sat_q, "CNT_DROP": 0,
                                       "CNT_WORD": len(res.words)})
        self.logger.info(f"{what}: {len(got)} words, {len(res.edges)} samples, "
                         f"{res.cnt_blank} blanked, sat {res.cnt_sat_i}/{res.cnt_sat_q}")
        return res

    async def apply_dyn(self, dyn):
        """Write the dynamic registers and CMD.APPLY; returns (apply edge, dyn)."""
        await self.write_dynamic(dyn)
        return (await self.apply(), dyn)

    async def read_counters(self):
        names = ("CNT_BLANK", "CNT_SAT_I", "CNT_SAT_Q", "CNT_DROP", "CNT_WORD")
        offs = (fem.CNT_BLANK, fem.CNT_SAT_I, fem.CNT_SAT_Q, fem.CNT_DROP, fem.CNT_WORD)
        return {n: await self.rd(o) for n, o in zip(names, offs)}

    async def check_counters(self, expected):
        got = await self.read_counters()
        for k, v in expected.items():
            if got[k] != v & 0xFFFFFFFF:
                self.error(f"{k}: read {got[k]}, expected {v}")
        return got

    async def check_hist(self, base, hist, what):
        """Read the 16 bins of a histogram read bank and compare."""
        for c in range(2):
            for m in range(8):
                await self.check_reg(base + 0x20 * c + 4 * m, int(hist[8 * c + m]),
                                     f"{what} bin c{c} m{m}")


def default_static(cfg_name, decim, seed=None, **kw):
    """A static setting with a symmetric low-pass of P * D taps for the configuration."""
    p = acg_cfg.CONFIGS[cfg_name]["fe_taps_per_phase"]
    coef = kw.pop("coef", None)
    if coef is None:
        coef = fem.lowpass_coef(p * decim, decim, seed)
    fmt2 = kw.pop("fmt2", acg_cfg.CONFIGS[cfg_name]["smp_bits"] == 2)
    return fem.FeStatic(decim=decim, coef=coef, fmt2=fmt2, **kw)


def shift_for(cfg_name, st, sigma_levels=2.0, target=None):
    """A (gain, shift) that puts the filter output noise near the quantizer's useful range:
    output noise std ~ sigma_levels * 8 * ||h|| (bypass scale); the step 2**SH / G is set to
    about one third (4-bit) or one (2-bit) of it."""
    h = np.asarray(st.coef, dtype=np.float64)
    sd = sigma_levels * 8 * np.sqrt(np.sum(h * h))
    bits = acg_cfg.CONFIGS[cfg_name]["smp_bits"]
    step = target if target is not None else (sd / 3 if bits == 4 else sd)
    gain = 128
    shift = int(np.clip(np.round(np.log2(step * gain)), 0, 31))
    return gain, shift


async def pulse_tcap(dut, high_ps, low_ps):
    dut.tcap.value = 1
    await Timer(high_ps, unit="ps")
    dut.tcap.value = 0
    await Timer(low_ps, unit="ps")
