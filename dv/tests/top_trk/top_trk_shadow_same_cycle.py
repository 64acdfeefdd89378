"""Top level: a host shadow update request answered in the same cycle as the channel's epoch
boundary capture (channel chapter, shadow rule, point 3).

A GPS L1 C/A channel tracks (33-chip epochs). The boundary capture cycle t of epoch j is the
cycle in which the channel unit accepts the first write-back beat with closed = 1 of the
channel (observed at the channel unit's wb_valid_i / wb_ready_o / wb_i); the answer cycle a of
a CMD.UPDATE is the cycle in which the channel unit's register port answers it (reg_rsp_o
ready for the window's CMD write). The test aims CMD.UPDATE writes over AXI4-Lite at t: the
capture follows the buffer write of the word that puts the epoch's estimated boundary and
margin in the buffer (word index from the model's boundary samples and EPOCH_SAMPLES) by a
near-constant number of cycles, measured on the first epochs; each attempt corrects the issue
time by the error (a - t) of the previous one; attempts aim alternately at t and t - 1.

Each update swaps finger 3 between two strobes (simple and bipolar), which changes only that
finger's sums in the records (no loop input), so every commit is visible without changing the
loop. The rule applied to the observed cycles: an update answered in cycle a is applied at the
first boundary capture after a (t > a), that is to the epoch after that boundary; answered in
the capture cycle itself it waits for the next boundary. The model run with the updates at
those epochs must match every record bit for bit; for each hit the other reading (same
cycle: applied one boundary earlier; cycle before: one boundary later) is shown to differ
from the records. Fails if no attempt lands in the capture cycle or in the cycle before.
"""

import math

import cocotb
import pyuvm
from cocotb.triggers import ReadOnly, RisingEdge

from acg_env import top_trk_stim as stim
from acg_env.top_trk_env import TopTrkTestBase
from acg_model import codegen as cg
from acg_model import lane as lanem
from acg_model import signal as sg
from acg_model import top as tm
from acg_model import trk as trkm

CHAN = 4
PRN = 23
N_EPOCHS = {"main": 21, "small": 18}  # main simulates about four times slower
ATTEMPT_EVERY = 3
WB_EL_W = 145  # acg_ctx_wb_t: chan 7, gen 4, idx 3, last, closed, overrun, data 128
REQ_W = 58  # acg_reg_req_t: valid, write, addr 20, wdata 32, wstrb 4
RSP_W = 34  # acg_reg_rsp_t: ready, rdata 32, err


@pyuvm.test()
class TopTrkShadowSameCycle(TopTrkTestBase):
    SEED = 6301
    WATCHDOG_CYCLES = 250000
    RING = tm.RingSetup(base=0x3_0000_0000, size_log2=14, burst_len=16, burst_tmo=0)

    async def body(self):
        self.require_tracking()
        cfg = self.cfg
        n_ep = N_EPOCHS[self.cfg_name]
        if self.chan_h is None:
            raise AssertionError("channel unit instance not found below u_top")
        widths = (len(self.chan_h.wb_i), len(self.chan_h.reg_req_i), len(self.chan_h.reg_rsp_o))
        if widths != (WB_EL_W * cfg["num_lanes"], REQ_W, RSP_W):
            raise AssertionError(f"channel unit port widths {widths} differ from the "
                                 f"specified types")
        port = stim.make_port(self.cfg_name, cfg, 0, 20, seed=3)
        sat = stim.with_bits(sg.gps_l1ca(PRN, code_phase=901.9, doppler_hz=700.0,
                                         cn0_dbhz=60), 132, 64, seed=5)
        ch = stim.l1ca_channel(CHAN, 0, port, cfg, sat, PRN, 80)
        self.eps = ch.lane.epoch_samples
        sig, si, sq = stim.rf_stream(port, [sat], 80 + (n_ep + 1) * self.eps + 24, cfg,
                                     seed=31)
        prof = stim.profile(port.fs, 33 / sg.CHIP_L1)
        self.plist = [prof] * trkm.nprof(cfg["num_chan"])
        self.ch, self.si, self.sq = ch, si, sq
        base_model = tm.ChannelModel(ch, self.hw, self.plist, cfg["num_chan"]).run(si, sq)
        # Epoch starts do not depend on finger 3: the base model fixes the precursor words.
        self.starts = [e.start_sidx for e in base_model]
        self.cyc = 0
        self.captures = []
        self.answers = []  # (cycle, wdata) of CMD writes answered by the channel unit
        self.calib = []
        self.words = []  # cycle of each buffer write of port 0
        cocotb.start_soon(self.monitor())

        await self.wr(tm.IRQ_ENABLE, 0xFFFF_00F0)
        await self.start_ring0()
        await self.wr_list(tm.profile_writes(0, prof))
        enable = await self.program_port(port)
        await self.start_channel(ch)
        # Calibration of the AXI4-Lite to channel-unit latency: harmless CTRL writes.
        lat = []
        for _ in range(4):
            c0 = self.cyc
            await self.wr(tm.chan_addr(CHAN, tm.CH_CTRL), 0)
            lat.append(self.calib[-1] - c0 if self.calib else None)
        self.logger.info(f"AXI4-Lite write to channel-unit answer: {lat} core cycles")
        await self.wr(*enable)
        self.send(0, sig)

        taps = [cg.strobe_taps("simple"), cg.strobe_taps("bipolar")]
        sel = 0
        attempts = []
        offset = None
        j = 3
        while j < n_ep - 4:
            # Wait for epoch j - 1 to be captured, then derive the offset from the history.
            while len(self.captures) < j:
                await RisingEdge(self.dut.clk_core)
            if offset is None:
                deltas = [self.captures[k] - self.precursor(k) for k in range(1, j)
                          if self.precursor(k) is not None]
                offset = int(round(sum(deltas) / len(deltas))) - max(x for x in lat if x)
                self.logger.info(f"capture after the precursor write: {deltas} cycles")
            st = await self.rd(tm.chan_addr(CHAN, tm.CH_STATUS))
            if st & tm.STATUS_UPD_PENDING:
                j += 1
                continue
            sel ^= 1
            await self.wr(tm.chan_addr(CHAN, tm.CH_FINGER + 4 * 3),
                          lanem.pack_finger(taps[sel]))
            pw = self.precursor_word(j)
            while len(self.words) <= pw:
                await RisingEdge(self.dut.clk_core)
            # Even attempts aim at the capture cycle, odd ones at the cycle before it.
            aim = -(len(attempts) % 2)
            target = self.words[pw] + offset + aim
            if self.cyc >= target:
                self.error(f"epoch {j}: issue cycle already passed (offset {offset})")
                break
            while self.cyc < target:
                await RisingEdge(self.dut.clk_core)
            n_ans = len(self.answers)
            await self.wr(tm.chan_addr(CHAN, tm.CH_CMD), tm.CMD_UPDATE)
            while len(self.answers) <= n_ans:
                await RisingEdge(self.dut.clk_core)
            a = self.answers[n_ans][0]
            while len(self.captures) <= j:
                await RisingEdge(self.dut.clk_core)
            e = a - self.captures[j]
            attempts.append(dict(j=j, a=a, t=self.captures[j], e=e, sel=sel))
            self.logger.info(f"attempt at epoch {j}: answer {a}, capture {self.captures[j]}, "
                             f"a - t = {e} (aimed at {aim})")
            offset -= e - aim
            j += ATTEMPT_EVERY
        await self.drain_driver(40)
        await self.wait_epoch_cnt(CHAN, n_ep - 2)
        await self.wait_dma_idle()
        got, _ = await self.read_ring0()

        # The shadow rule on the observed cycles.
        updates = []
        for at in attempts:
            later = [k for k, t in enumerate(self.captures) if t > at["a"]]
            k = later[0]
            at["applied_epoch"] = k + 1
            code = self.code_cfg(taps[at["sel"]])
            updates.append(tm.HostUpdate(lane=lanem.LaneCfg(code=code, band=0,
                                                            epoch_samples=self.eps),
                                         epoch=k + 1))
        exp = {CHAN: tm.ChannelModel(ch, self.hw, self.plist, cfg["num_chan"])
               .run(si, sq, updates=updates)}
        self.check_records(exp, got, {CHAN: n_ep - 2})
        same = [at for at in attempts if at["e"] == 0]
        before = [at for at in attempts if at["e"] == -1]
        self.logger.info(f"TOP_TRK_SHADOW: attempts {[(a['j'], a['e']) for a in attempts]}; "
                         f"same-cycle hits {len(same)}, one-cycle-before hits {len(before)}")
        if not same:
            self.error("no CMD.UPDATE answered in the boundary capture cycle: the corner case "
                       "was not reached")
        if not before:
            self.error("no CMD.UPDATE answered in the cycle before the boundary capture")
        for at in same + before:
            # The other reading (same cycle: applied at this boundary; cycle before: at the
            # next one) must not match the records.
            shift = -1 if at["e"] == 0 else 1
            alt = [tm.HostUpdate(lane=u.lane, epoch=u.epoch + shift if a is at else u.epoch)
                   for u, a in zip(updates, attempts)]
            m_alt = tm.ChannelModel(ch, self.hw, self.plist, cfg["num_chan"]).run(
                si, sq, updates=alt)
            k = min(at["applied_epoch"], at["applied_epoch"] + shift)
            if k < len(got) and got[k] == m_alt[k].beats:
                self.error(f"attempt at epoch {at['j']}: records do not tell the two readings "
                           f"apart")
        await self.measure(f"shadow {self.cfg_name}")

    def code_cfg(self, finger3):
        c = self.ch.lane.code
        f = list(c.fingers)
        f[3] = finger3
        from dataclasses import replace
        return replace(c, fingers=f)

    def precursor_word(self, k):
        """Buffer word whose write makes epoch k's estimated boundary and margin present:
        W = 8 (w + 1) >= start + EPOCH_SAMPLES + 8 (1 + BND_MARGIN)."""
        return math.ceil((self.starts[k] + self.eps + 16) / 8) - 1

    def precursor(self, k):
        w = self.precursor_word(k)
        return self.words[w] if w < len(self.words) else None

    async def monitor(self):
        top = self.dut.u_top
        chan = self.chan_h
        nl = self.cfg["num_lanes"]
        win = tm.chan_addr(CHAN, 0)
        while True:
            await RisingEdge(self.dut.clk_core)
            await ReadOnly()
            self.cyc += 1
            if int(top.fe_word_valid.value) & 1:
                self.words.append(self.cyc)
            v = int(chan.wb_valid_i.value)
            r = int(chan.wb_ready_o.value)
            if v & r:
                wbs = int(chan.wb_i.value)
                for lane in range(nl):
                    if (v >> lane) & (r >> lane) & 1:
                        el = (wbs >> (WB_EL_W * lane)) & ((1 << WB_EL_W) - 1)
                        c = el >> 138
                        idx = (el >> 131) & 7
                        closed = (el >> 129) & 1
                        if c == CHAN and idx == 0 and closed:
                            self.captures.append(self.cyc)
            rsp = int(chan.reg_rsp_o.value)
            if (rsp >> (RSP_W - 1)) & 1:
                req = int(chan.reg_req_i.value)
                write = (req >> 56) & 1
                addr = (req >> 36) & 0xFFFFF
                wdata = (req >> 4) & 0xFFFF_FFFF
                if write and addr == win + tm.CH_CMD:
                    self.answers.append((self.cyc, wdata))
                elif write and addr == win + tm.CH_CTRL:
                    self.calib.append(self.cyc)
