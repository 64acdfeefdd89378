"""Top level: context loads met by an INIT (channel chapter, Throughput and latency), on the
handover run of top_ho_multi.py (three acquisition jobs handed over in hardware to channels
0, 2 and 3, which then track, every record checked there bit-exactly against the models).

While those channels track, the host drives INITs of channel 1 (claimed by the host, IDLE,
given a valid shadow configuration and a start sample far ahead of the writer, so it is never
eligible and never produces a record): UPDATE outside RUN (a copy of the shadow bank) and
START, each START followed by a STOP, back to back over the register port, so that INITs land
at many phases of the tracking channels' context loads; the second and third handovers' INITs
land while the first channels' loads run.

A monitor of the hierarchy measures, per lane, every context load from the cycle its request
is accepted (ctx_req_valid_o and ctx_req_ready_i of the lane) to the cycle of its last beat
(ctx_beat_i with last), both counted, and the channel unit's initialization jobs (the
sequencer's busy flag, kind from its job register). Checked: every load within the chapter's
26-cycle bound; every INIT within 24 cycles plus 21 for each load that meets it plus 2 (the
chapter's INIT bound, loads counted by the test from its own load records); at least one host
START and one copy met by a load (else the measurement did not happen and the case fails);
the three handovers' INITs within the same bound (the acquisition engine decides when they
land, so whether one meets a load is counted and printed, not required: the unit test's INIT
case lands handovers at every offset of a load); the host commands answered without error.
Line TOP_LOAD_INIT: loads, the worst load, INITs per kind, those met by a load, the worst
INIT length per kind."""

import cocotb
import pyuvm
from cocotb.triggers import ReadOnly, RisingEdge

from acg_model import chan as chm
from acg_model import top as tm
from top_ho.top_ho_multi import CLAIMED, TopHoMulti

LOAD_BOUND = 26
INIT_OWN = 24
INIT_PER_LOAD = 21
INIT_HOST = 2
INIT_KIND = {0: "start", 1: "copy", 2: "handover"}  # acg_chan_pkg::acg_init_kind_e
BEAT_VALID = 133  # acg_ctx_beat_t: valid, last, idx (4), data (128), valid first
BEAT_LAST = 132
REQUIRED_MET = ("start", "copy")  # INIT kinds the host times; handovers land by themselves
HOST_ROUNDS = 40
FAR_SIDX = 1 << 46  # start sample far ahead of the writer: never eligible


class LoadInitMonitor:
    """Context loads per lane: (lane, acceptance cycle, last-beat cycle); initialization jobs
    of the channel unit: (kind, first cycle, last cycle)."""

    def __init__(self, dut, lanes, chan):
        self.dut = dut
        self.lanes = lanes
        self.chan = chan
        self.cycle = 0
        self.loads = []
        self.inits = []
        self._open = [None] * len(lanes)
        self._task = cocotb.start_soon(self._run())

    async def _run(self):
        u = self.chan
        start = None
        kind = None
        while True:
            await RisingEdge(self.dut.clk_core)
            await ReadOnly()
            self.cycle += 1
            t = self.cycle
            for k, ln in enumerate(self.lanes):
                b = int(ln.ctx_beat_i.value)
                if (b >> BEAT_VALID) & 1 and (b >> BEAT_LAST) & 1 and self._open[k] is not None:
                    self.loads.append((k, self._open[k], t))
                    self._open[k] = None
                if int(ln.ctx_req_valid_o.value) and int(ln.ctx_req_ready_i.value):
                    self._open[k] = t
            job = (int(u.init_busy.value) and not int(u.init_rst_busy.value)
                   and not int(u.init_done.value))
            if job and start is None:
                start = t
                kind = INIT_KIND.get(int(u.u_init.kind_q.value), "other")
            elif not job and start is not None:
                self.inits.append((kind, start, t - 1))
                start = None


@pyuvm.test()
class TopLoadInit(TopHoMulti):
    SEED = 7104

    async def host_inits(self):
        """UPDATE and START/STOP rounds on channel 1 while the handed-over channels track."""
        while not hasattr(self, "ho_probe"):
            await RisingEdge(self.dut.clk_core)
        self.mon = LoadInitMonitor(self.dut, self.lanes, self.chan_h)
        while len(self.ho_probe.ho_rsp_job) < 1:
            await RisingEdge(self.dut.clk_core)
        c = CLAIMED
        writes = [(tm.chan_addr(c, o), v) for o, v in tm.shadow_writes(
            self.tpl_lane, self.tpl_ch.trk, self.cfg["num_fingers"])]
        writes += [(tm.chan_addr(c, tm.CH_NEXT_SIDX_LO), FAR_SIDX & 0xFFFF_FFFF),
                   (tm.chan_addr(c, tm.CH_NEXT_SIDX_HI), FAR_SIDX >> 32)]
        for a, v in writes:
            await self.wr(a, v)
        self.host_errs = []
        for r in range(HOST_ROUNDS):
            for bit in (tm.CMD_UPDATE, tm.CMD_UPDATE, tm.CMD_START, tm.CMD_STOP):
                err = await self.cmd_err(c, bit)
                if err:
                    self.host_errs.append((r, bit))
            # STOP completes once the scheduler reports the channel idle (never granted)
            for _ in range(20):
                st = await self.rd(tm.chan_addr(c, tm.CH_STATUS))
                if tm.status_state(st) == chm.IDLE:
                    break
            else:
                self.error(f"round {r}: channel {c} not IDLE after STOP (STATUS 0x{st:08x})")
                return
        self.host_done = True

    async def cmd_err(self, c, bit):
        """CMD write; returns the response's error flag."""
        resp = await self.axil.write32(tm.chan_addr(c, tm.CH_CMD), bit)
        return resp != 0

    async def body(self):
        self.host_done = False
        self.host_errs = []
        task = cocotb.start_soon(self.host_inits())
        await super().body()
        while not self.host_done and not task.done():
            await RisingEdge(self.dut.clk_core)
        self.check_loads_inits()

    def check_loads_inits(self):
        mon = getattr(self, "mon", None)
        if mon is None or not self.host_done:
            self.error("the host INIT rounds did not run to their end")
            return
        for r, bit in self.host_errs:
            self.error(f"host round {r}: CMD 0x{bit:x} on channel {CLAIMED} answered an error")
        lat = [last - acc + 1 for _, acc, last in mon.loads]
        for (k, acc, last), t in zip(mon.loads, lat):
            if t > LOAD_BOUND:
                self.error(f"lane {k}: load accepted in cycle {acc} took {t} cycles (bound "
                           f"{LOAD_BOUND})")
        kinds = {}
        for kind, i0, i1 in mon.inits:
            met = [x for x in mon.loads if x[1] <= i1 and x[2] >= i0]
            length = i1 - i0 + 1
            bound = INIT_OWN + INIT_PER_LOAD * len(met) + INIT_HOST
            if length > bound:
                self.error(f"INIT ({kind}) from cycle {i0}: {length} cycles with {len(met)} "
                           f"loads met (bound {bound})")
            n, n_met, worst, worst_met = kinds.get(kind, (0, 0, 0, 0))
            kinds[kind] = (n + 1, n_met + int(bool(met)), max(worst, length),
                           max(worst_met, length if met else 0))
        for kind in REQUIRED_MET:
            if kinds.get(kind, (0, 0))[1] == 0:
                self.error(f"no INIT of kind {kind} met a context load: not measured")
        if kinds.get("handover", (0,))[0] != 3:
            self.error(f"{kinds.get('handover', (0,))[0]} handover INITs seen, 3 expected")
        if not lat:
            self.error("no context load observed")
            return
        txt = "; ".join(f"{k}: {n} INITs, {m} met by a load, longest {w} cycles ({wm} of one "
                        f"met by a load)" for k, (n, m, w, wm) in sorted(kinds.items()))
        line = (f"TOP_LOAD_INIT {self.cfg_name}: {len(lat)} context loads, worst {max(lat)} "
                f"cycles (bound {LOAD_BOUND}); {txt}; INIT bound {INIT_OWN} + {INIT_PER_LOAD} "
                f"per load met + {INIT_HOST}")
        self.logger.info(line)
        print(line)
