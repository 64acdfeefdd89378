"""Core-domain power controller (acg_pwr_core) sequencing against the power chapter, with the
scheduler, lanes, band writer, loop engine, job queue and channel unit played by the test:
the writer of band REF_BAND advances 8 samples every 2 cycles (the other bands elsewhere),
the reference channel closes an epoch every REF_EPS samples while the block is not parked
(other channels' slot ends and a non-closing reference slot end in between), the scheduler
answers parked_i a fixed delay after park_o, the channel unit takes propagate requests with
random stalls. Checked: the registers (read back, reserved bits, unmapped offset, PROP_ERR
write-1-to-clear); two duty-cycle periods (park at the R-th reference close counted from EN
and from the release, no propagate request before the write index reaches B + G * REF_EPS,
one request with G for each running channel in index order, release after the channel unit
is idle, PWR_GAP, PWR_PERIODS, PWR_PROP_CNT, PHASE); a quiesce with a job running (start no
new job at once, park, QUIESCE_DONE only once no job runs, gap G = k + 1 measured on the
write index, release on exit); a quiesce withdrawn before the park completes (release, no
request); work_pending. Figure line PWR_SEQ: cycles from the reference close to park_o,
from the idle end to the first request, and from the last request to the release."""

import cocotb
import pyuvm
from cocotb.triggers import ReadOnly, RisingEdge

from acg_env.env_base import PERIOD_CORE_PS, AcgTestBase, RegPortMaster
from acg_model import cfg as acg_cfg

BASE = 0x61000
R_CTRL, R_REF, R_REF_EPS, R_STATUS, R_GAP, R_PERIODS, R_PROP_CNT = (
    0x000, 0x004, 0x008, 0x00C, 0x010, 0x014, 0x018)
SIDX_MASK = (1 << 48) - 1
# acg_slot_done_t and acg_sbuf_wstat_t, least significant field first
DONE_W = 1 + 1 + 48 + 4 + 7 + 1
WSTAT_W = 1 + 48
PARK_DELAY = 40  # cycles from park_o to parked_i (other channels finish their epochs)
REL_MAX = 8  # cycles from the channel unit idle to park_o low


def pack_done(chan, next_sidx, closed, gen=1):
    return (0) | (closed << 1) | (next_sidx << 2) | (gen << 50) | (chan << 54) | (1 << 61)


@pyuvm.test()
class PwrSeq(AcgTestBase):
    CLOCKS = {"clk_i": PERIOD_CORE_PS}
    RESETS = {"rst_ni": "clk_i"}
    SEED = 8101
    WATCHDOG_CYCLES = 60000

    def build_env(self):
        self.cfg_name, self.hw = acg_cfg.current()
        self.nch = self.hw["num_chan"]
        self.nl = self.hw["num_lanes"]
        self.np = self.hw["num_ports"]
        self.reg = RegPortMaster(self.dut, "reg", self.dut.clk_i)
        self.cycle = 0
        self.wr = 1 << 40  # write index of the reference band
        self.ref_bnd = self.wr + 3000
        self.parked_cnt = 0
        self.closes = []  # (cycle, boundary)
        self.reqs = []  # (cycle, chan, epochs, write index)
        self.park_edges = []  # (cycle, 1 rise / 0 fall, write index)
        self.parked_at = []  # (cycle, write index) when parked_i rises
        self.busy_until = 0
        self.last_park = 0
        self.run_mask = 0
        self.ref_chan = 0
        self.ref_band = 0
        self.ref_eps = 400
        self.gen_closes = True
        self.rel_closes = 0
        self.lane_off_cycles = 0
        self.lane_edges = []  # (cycle, lane_clk_en_o) at each change
        self.last_lane_en = 1

    async def init_inputs(self):
        d = self.dut
        self.reg.idle()
        for s in ("quiesce_req_i", "parked_i", "done_i", "wstat_i", "trk_busy_i",
                  "jobq_busy_i", "jobq_pending_i", "acq_busy_i", "run_i", "prop_ready_i",
                  "prop_busy_i", "prop_err_i"):
            getattr(d, s).value = 0

    async def loop(self):
        d = self.dut
        rng = self.rng
        while True:
            await RisingEdge(d.clk_i)
            self.cycle += 1
            t = self.cycle
            if t % 2 == 0:
                self.wr += 8
            wst = 0
            for b in range(self.np):
                w = self.wr if b == self.ref_band else (self.wr * 3 + 1000 * b) & SIDX_MASK
                wst |= (1 | (w << 1)) << (WSTAT_W * b)
            d.wstat_i.value = wst
            # scheduler: parked a fixed delay after park_o; no reference close while parked
            park = self.last_park
            self.parked_cnt = self.parked_cnt + 1 if park else 0
            d.parked_i.value = int(self.parked_cnt > PARK_DELAY)
            if self.parked_cnt == PARK_DELAY + 1:
                self.parked_at.append((t, self.wr))
            done = 0
            if not park and self.gen_closes and self.wr >= self.ref_bnd + 16:
                done |= pack_done(self.ref_chan, self.ref_bnd, 1) << (DONE_W * (self.nl - 1))
                self.closes.append((t, self.ref_bnd))
                self.ref_bnd += self.ref_eps
            elif t % 7 == 0:
                # another channel's close, or a reference slot end without a close
                other = (self.ref_chan + 1 + int(rng.integers(0, self.nch - 1))) % self.nch
                done |= pack_done(other, self.wr, 1)
            elif t % 11 == 0:
                done |= pack_done(self.ref_chan, self.wr, 0)
            d.done_i.value = done
            d.run_i.value = self.run_mask
            d.prop_ready_i.value = int(rng.random() < 0.6)
            d.prop_busy_i.value = int(t < self.busy_until)
            await ReadOnly()
            p = int(d.park_o.value)
            self.lane_check(t, p, int(d.parked_i.value), int(d.lane_clk_en_o.value))
            if p != self.last_park:
                self.park_edges.append((t, p, self.wr))
                self.last_park = p
                if not p:
                    # the reference channel resumes from its propagated boundary, ahead
                    self.ref_bnd = self.wr + self.ref_eps
                    self.rel_closes = len(self.closes)
            if int(d.prop_valid_o.value) and int(d.prop_ready_i.value):
                self.reqs.append((t, int(d.prop_chan_o.value), int(d.prop_epochs_o.value),
                                  self.wr))
                self.busy_until = t + 9

    def lane_check(self, t, park, parked, lane_en):
        """Lane clock enable (power chapter, Clock gates): low only while park_o and parked_i
        are high, from the cycle after the entry into IDLE; high again in the cycle in which
        park_o falls (the edge that drops park_o raises it)."""
        if not lane_en and not (park and parked):
            self.error(f"cycle {t}: lane clocks stopped with park_o {park} parked_i {parked}")
        if not lane_en:
            self.lane_off_cycles += 1
        if lane_en != self.last_lane_en:
            self.lane_edges.append((t, lane_en))
            self.last_lane_en = lane_en
        if not park and self.last_park and not lane_en:
            self.error(f"cycle {t}: park_o fell with the lane clocks still stopped")

    def check_lane_off(self, edges, t_rel, figs):
        """One stop of the lane clocks per park: falling within 3 cycles of parked_i (the
        IDLE entry waits two cycles of park_o and an idle loop engine), rising in the cycle
        park_o falls."""
        t_p = self.parked_at[-1][0] if self.parked_at else None
        if len(edges) != 2 or edges[0][1] != 0 or edges[1] != (t_rel, 1):
            self.error(f"lane clock enable changes {edges}, expected a fall after parked_i "
                       f"(cycle {t_p}) and a rise at the release (cycle {t_rel})")
            return
        if not 0 <= edges[0][0] - t_p <= 3:
            self.error(f"lane clocks stopped {edges[0][0] - t_p} cycles after parked_i")
        figs["parked_to_lane_off"] = edges[0][0] - t_p
        figs["lane_off"] = t_rel - edges[0][0]

    async def wait_cycles(self, n):
        t = self.cycle + n
        while self.cycle < t:
            await RisingEdge(self.dut.clk_i)

    async def wait_until(self, cond, limit, what):
        t = self.cycle + limit
        while not cond():
            if self.cycle > t:
                self.error(f"timeout waiting for {what}")
                return False
            await RisingEdge(self.dut.clk_i)
        return True

    async def expect(self, off, exp, mask=0xFFFF_FFFF, what=""):
        rdata, err = await self.reg.read(BASE + off)
        if err or (rdata & mask) != (exp & mask):
            self.error(f"{what or hex(off)}: 0x{rdata:08x} err {err}, expected 0x{exp:08x}")
        return rdata

    async def period(self, r, g, n_close0, figs):
        """One duty-cycle period from the close count n_close0: park at the R-th close,
        requests after B + G * EPS, release."""
        n_edges = len(self.park_edges)
        n_lane = len(self.lane_edges)
        ok = await self.wait_until(lambda: len(self.park_edges) > n_edges, 20 * r * 100 + 4000,
                                   "park")
        if not ok:
            return
        t_park, rise, _ = self.park_edges[n_edges]
        if not rise or len(self.closes) < n_close0 + r:
            self.error(f"park edge {self.park_edges[n_edges]} with "
                       f"{len(self.closes) - n_close0} closes, expected a rise at close {r}")
            return
        t_close, bnd = self.closes[n_close0 + r - 1]
        if not 1 <= t_park - t_close <= 3:
            self.error(f"park_o {t_park - t_close} cycles after the R-th close (1 .. 3)")
        figs["close_to_park"] = t_park - t_close
        n_req = len(self.reqs)
        ok = await self.wait_until(lambda: len(self.park_edges) > n_edges + 1, 100 * g * 6 +
                                   4000, "release")
        if not ok:
            return
        t_rel = self.park_edges[n_edges + 1][0]
        self.check_lane_off(self.lane_edges[n_lane:], t_rel, figs)
        reqs = self.reqs[n_req:]
        exp_chans = [c for c in range(self.nch) if (self.run_mask >> c) & 1]
        if [c for _, c, _, _ in reqs] != exp_chans or any(e != g for _, _, e, _ in reqs):
            self.error(f"requests {[(c, e) for _, c, e, _ in reqs]}, expected channels "
                       f"{exp_chans} with G = {g}")
        thr = bnd + g * self.ref_eps
        if reqs and reqs[0][3] < thr:
            self.error(f"first request at write index {reqs[0][3]:#x} before B + G * EPS = "
                       f"{thr:#x}")
        if reqs:
            # the write index passes the threshold in 8-sample steps every 2 cycles
            t_thr = reqs[0][0] - (reqs[0][3] - thr) // 4
            figs["idle_end_to_req"] = reqs[0][0] - t_thr
            if reqs[0][0] - t_thr > 12 + 2 * exp_chans[0]:
                self.error(f"first request {reqs[0][0] - t_thr} cycles after the idle end")
            # idle: the channel unit's busy level low and the scan past the last channel
            last_busy = reqs[-1][0] + 9
            t_scan = reqs[-1][0] + (self.nch - 1 - reqs[-1][1]) + 2
            figs["req_to_release"] = t_rel - reqs[-1][0]
            if not 0 < t_rel - max(last_busy, t_scan) <= REL_MAX:
                self.error(f"release {t_rel - max(last_busy, t_scan)} cycles after the "
                           f"channel unit was idle and the scan done")
        await self.expect(R_GAP, g, what="PWR_GAP")
        await self.expect(R_PROP_CNT, len(exp_chans), what="PWR_PROP_CNT")
        await self.expect(R_STATUS, 0, mask=0x7, what="PHASE after the release")

    async def body(self):
        rng = self.rng
        d = self.dut
        cocotb.start_soon(self.loop())
        await self.wait_cycles(5)
        nch = self.nch
        self.ref_chan = int(rng.integers(0, nch))
        self.ref_band = self.np - 1
        self.run_mask = int(rng.integers(1, 1 << min(nch, 62))) | (1 << self.ref_chan)
        # ----- registers
        await self.expect(R_CTRL, 0, what="PWR_CTRL reset")
        await self.expect(R_REF, 0, what="PWR_REF reset")
        await self.expect(R_REF_EPS, 4092, what="PWR_REF_EPS reset")
        await self.reg.write(BASE + R_REF, 0xFFFF_FFFF)
        await self.expect(R_REF, 0x37F, what="PWR_REF reserved bits")
        await self.reg.write(BASE + R_REF, self.ref_chan | (self.ref_band << 8))
        await self.reg.write(BASE + R_REF_EPS, 0xFF00_0000 | self.ref_eps)
        await self.expect(R_REF_EPS, self.ref_eps, what="PWR_REF_EPS")
        rdata, err = await self.reg.read(BASE + 0x01C)
        if not err:
            self.error("unmapped offset 0x01C answered without err")
        await self.expect(R_STATUS, 1 << 6, mask=0x17F, what="PWR_STATUS work pending")
        if not int(d.work_pending_o.value):
            self.error("work_pending_o low with channels in RUN")
        # ----- two duty-cycle periods
        r, g = 3, 5
        figs = {}
        # no reference close while EN is written, so that the count starts unambiguously
        self.gen_closes = False
        await self.reg.write(BASE + R_CTRL, 1 | (r << 8) | (g << 16))
        n0 = len(self.closes)
        self.gen_closes = True
        await self.expect(R_CTRL, 1 | (r << 8) | (g << 16), what="PWR_CTRL")
        await self.period(r, g, n0, figs)
        await self.expect(R_PERIODS, 1, what="PWR_PERIODS after one period")
        # the second period counts R closes from the release
        await self.period(r, g, self.rel_closes, figs)
        await self.expect(R_PERIODS, 2, what="PWR_PERIODS after two periods")
        self.gen_closes = False
        await self.reg.write(BASE + R_CTRL, 0)
        self.gen_closes = True
        # ----- quiesce with a job running
        await self.wait_cycles(30)
        d.jobq_busy_i.value = 1
        n_edges = len(self.park_edges)
        n_req = len(self.reqs)
        d.quiesce_req_i.value = 1
        t_q = self.cycle
        await self.wait_until(lambda: int(d.jobq_quiesce_o.value), 8, "jobq quiesce")
        if self.cycle - t_q > 4:
            self.error(f"jobq quiesce {self.cycle - t_q} cycles after the request")
        n_lane = len(self.lane_edges)
        await self.wait_until(lambda: len(self.park_edges) > n_edges, 10, "quiesce park")
        n_park = len(self.parked_at)
        await self.wait_until(lambda: len(self.parked_at) > n_park, PARK_DELAY + 10, "parked")
        t_p, wr_p = self.parked_at[-1]
        await self.wait_cycles(60)
        if int(d.quiesce_done_o.value):
            self.error("quiesce_done_o high with a job running")
        d.jobq_busy_i.value = 0
        await self.wait_until(lambda: int(d.quiesce_done_o.value), 6, "quiesce done")
        await self.expect(R_STATUS, (2 | (1 << 3) | (1 << 4) | (1 << 5) | (1 << 6)),
                          mask=0x7F, what="PWR_STATUS quiesced")
        # hold the quiesce for 7.5 epochs of the reference band from the park
        k_exp = 7
        await self.wait_until(lambda: self.wr >= wr_p + int(7.5 * self.ref_eps), 4000,
                              "quiesce length")
        d.quiesce_req_i.value = 0
        await self.wait_until(lambda: len(self.park_edges) > n_edges + 1, 3000,
                              "quiesce release")
        if len(self.park_edges) > n_edges + 1:
            self.check_lane_off(self.lane_edges[n_lane:], self.park_edges[n_edges + 1][0],
                                figs)
        reqs = self.reqs[n_req:]
        exp_chans = [c for c in range(nch) if (self.run_mask >> c) & 1]
        if [c for _, c, _, _ in reqs] != exp_chans or any(e != k_exp for _, _, e, _ in reqs):
            self.error(f"quiesce exit requests {[(c, e) for _, c, e, _ in reqs]}, expected "
                       f"{exp_chans} with G = {k_exp}")
        if int(d.quiesce_done_o.value) or int(d.jobq_quiesce_o.value):
            self.error("quiesce_done_o or jobq_quiesce_o high after the exit")
        await self.expect(R_GAP, k_exp, what="PWR_GAP after the quiesce")
        await self.expect(R_PERIODS, 3, what="PWR_PERIODS after the quiesce")
        # ----- quiesce withdrawn before the park completes: release without requests
        await self.wait_cycles(20)
        n_edges = len(self.park_edges)
        n_req = len(self.reqs)
        n_lane = len(self.lane_edges)
        d.quiesce_req_i.value = 1
        await self.wait_until(lambda: len(self.park_edges) > n_edges, 10, "park")
        await self.wait_cycles(PARK_DELAY // 2)
        d.quiesce_req_i.value = 0
        await self.wait_until(lambda: len(self.park_edges) > n_edges + 1, 20,
                              "release of a withdrawn quiesce")
        if len(self.reqs) != n_req:
            self.error("propagate requests after a withdrawn quiesce")
        if len(self.lane_edges) != n_lane:
            self.error(f"lane clocks stopped for a withdrawn quiesce: "
                       f"{self.lane_edges[n_lane:]}")
        await self.expect(R_PERIODS, 3, what="PWR_PERIODS after a withdrawn quiesce")
        # ----- PROP_ERR and work pending
        await RisingEdge(d.clk_i)
        d.prop_err_i.value = 1
        await RisingEdge(d.clk_i)
        d.prop_err_i.value = 0
        await self.expect(R_STATUS, 1 << 8, mask=1 << 8, what="PROP_ERR set")
        await self.reg.write(BASE + R_STATUS, 1 << 8)
        await self.expect(R_STATUS, 0, mask=1 << 8, what="PROP_ERR cleared")
        self.run_mask = 0
        await self.wait_cycles(4)
        if int(d.work_pending_o.value):
            self.error("work_pending_o high with no channel in RUN and no job")
        d.acq_busy_i.value = 1
        await self.wait_cycles(4)
        if not int(d.work_pending_o.value):
            self.error("work_pending_o low with the acquisition engine busy")
        self.logger.info(f"PWR_SEQ cfg={self.cfg_name}: close to park_o "
                         f"{figs.get('close_to_park')} cycles, idle end to the first request "
                         f"{figs.get('idle_end_to_req')} cycles, last request to the release "
                         f"{figs.get('req_to_release')} cycles, parked_i to the lane clock "
                         f"stop {figs.get('parked_to_lane_off')} cycles, lane clocks stopped "
                         f"{figs.get('lane_off')} cycles (quiesce), {self.lane_off_cycles} "
                         f"cycles in all")
