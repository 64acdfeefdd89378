"""Context loads that carry a host commit under the worst port contention: a running
channel's commit (shadow writes, CMD.UPDATE, a closing write-back that captures APPLY and the
loop engine's NCO write-back) makes its next load read 14 words (loop words 5 and 6 and the
NCO shadow, 7 state words, 5 lane-configuration words from the shadow bank) and write the 7
shadow words into the active bank. That load is landed, round after round, against
- the other lane's load, itself carrying a commit, requested at every cycle offset of the
  window -WINDOW .. +WINDOW from it (main configuration; the smallest has one lane);
- host register traffic back to back from the load's request on: reads of an IDLE channel's
  shadow bank (configuration RAM), reads of running channels' state registers (state RAM),
  or the two alternating, started at every phase 0 .. HOST_PHASES - 1;
- loop-engine configuration reads of other running channels requested in every cycle (a new
  one as soon as the previous one is accepted), started at a swept phase.
Checked: every load's time from request acceptance to its last beat (at most 26 cycles, the
chapter's bound with the other lane's load and the host interleaved), that each measured load
applied its commit, every load's state and configuration beats, every engine read's beats
and every host read against acg_model.chan (not against the design), and after each round the
committed channels' active banks (engine reads of words 0, 1, 5, 6 and RD_ACTIVE reads of
the other words). Printed (line CHAN_LOAD_COMMIT): the worst load time, the worst commit load
time, the worst engine read time (request acceptance to last beat) and the number of loads.

INIT case: the same commit loads (both lanes' in the main configuration, the second lane's at
a swept offset) met by an INIT of another channel, of each kind (a host START of an IDLE
channel, an UPDATE of an IDLE channel, that is a copy of its shadow bank, and a handover to
the lowest FREE channel), requested at every even offset -INIT_SPAN .. +INIT_SPAN cycles from
the first load's request. Checked: every load within the 26-cycle bound and carrying its
commit, its beats against the model; the INIT's length (cycles of the unit's initialization
job, read from the design by a monitor) against the chapter's bound, 24 cycles plus at most
21 for every load that meets it plus 2, the meeting loads counted by the test from its own
load records; the INIT's result against the model (the started or handed-over channel's
first load, the copied channel's active bank); then the channel is stopped or released for
the next round. Printed (line CHAN_LOAD_INIT): rounds, the worst load time, the worst INIT
length per kind and the most loads met by one INIT."""

import pyuvm

from acg_env.chan_env import START_FIELDS, ChanTestBase
from acg_model import chan as cm
from chan_common import wait_init

LOAD_BOUND = 26
INIT_OWN = 24  # INIT steps alone (channel chapter)
INIT_PER_LOAD = 21  # cycles one load (14 reads, 7 commit copies) can take from an INIT
INIT_HOST = 2  # cycles a host access forced before the INIT can take from it
INIT_SPAN = 24
INIT_KINDS = ("start", "copy", "handover")
WINDOW = {"main": 20, "small": 0}
HOST_PHASES = {"main": 4, "small": 8}
HOST_KINDS = ("cfg", "state", "mixed")
HOST_OPS = 10  # host accesses per round, back to back
ENG_READS = 12  # engine reads per round, back to back
SHADOW_OFFS = [0x040, 0x044, 0x048, 0x04C, 0x050, 0x054, 0x058, 0x05C, 0x060, 0x064, 0x068,
               0x06C, 0x070, 0x074, 0x090, 0x094, 0x098, 0x09C, 0x0A0, 0x0A4, 0x0A8, 0x0AC]
STATE_REGS = {cm.R_NEXT_SIDX_LO: ("next_sidx", 0xFFFF_FFFF), cm.R_CAR_PHASE: ("car_phase", None),
              cm.R_EPOCH_CNT: ("epoch_cnt", None), cm.R_CAR_FW: ("car_fw", None)}


@pyuvm.test()
class ChanLoadCommit(ChanTestBase):
    SEED = 7105
    WATCHDOG_CYCLES = 400000

    def commit_regs(self):
        """A valid commit of a few words of both the lane and the loop configuration, with
        the overrides switched at random."""
        rng = self.rng
        fsel = (0 << 18) | (1 << 21) | (2 << 24)
        ovr = int(rng.integers(0, 4))
        return {0x04C: int(rng.integers(1000, 8000)),
                0x050: int(rng.integers(0, 1 << 14)) | (int(rng.integers(0, 1 << 14)) << 16),
                0x090: 0x70 | int(rng.integers(0, 16)) | fsel | (ovr << 10),
                0x094: int(rng.integers(1, 1 << 32)),
                0x0A8: int(rng.integers(0, 1 << 32)),
                0x0AC: int(rng.integers(1, 1 << 32))}

    async def host_reads(self, kind, t_first):
        """HOST_OPS register reads back to back, the first not before t_first; each checked
        against the model."""
        from acg_env.chan_env import RegOp
        ops = []
        for k in range(HOST_OPS):
            use_cfg = kind == "cfg" or (kind == "mixed" and k % 2 == 0)
            if use_cfg:
                off = int(self.rng.choice(SHADOW_OFFS))
                op = RegOp(addr=self.win(self.idle_c, off), write=False,
                           not_before=t_first if k == 0 else 0)
                op.exp = (cm.bank_read(self.model.ch[self.idle_c].shadow, off), 0xFFFF_FFFF,
                          f"shadow 0x{off:03x} of chan {self.idle_c}")
            else:
                c = int(self.rng.choice(self.eng_chans))
                off = int(self.rng.choice(list(STATE_REGS)))
                name, mask = STATE_REGS[off]
                val = cm.st_get(self.model.ch[c].state, name)
                op = RegOp(addr=self.win(c, off), write=False,
                           not_before=t_first if k == 0 else 0)
                op.exp = (val & 0xFFFF_FFFF, mask or 0xFFFF_FFFF, f"state 0x{off:03x} of chan {c}")
            self.reg_q.append(op)
            ops.append(op)
        for op in ops:
            await op.done.wait()
            exp, mask, what = op.exp
            if op.err or (op.rdata & mask) != (exp & mask):
                self.error(f"host read {what}: 0x{op.rdata:08x} err {op.err}, expected "
                           f"0x{exp:08x}")
        return ops

    async def prepare_commits(self):
        """Shadow writes and CMD.UPDATE for every measured channel, then the closing
        write-back of its previous slot (boundary capture: APPLY) and the NCO write-back."""
        for c in self.meas:
            for off, v in self.commit_regs().items():
                await self.shadow_write(c, off, v)
            await self.cmd(c, cm.CMD_UPDATE)
        wbs = []
        for l, c in enumerate(self.meas):
            st = self.rand_state(self.model.ch[c].gen, ep_start=1)
            wbs.append(self.write_back(l, c, st, closed=1))
        for wb in wbs:
            await wb.done.wait()
        for c in self.meas:
            if not self.model.ch[c].apply:
                self.error(f"chan {c}: APPLY not captured by the model at the boundary")
            self.nco(c, int(self.rng.integers(0, 1 << 32)), int(self.rng.integers(1, 1 << 32)),
                     flip=int(self.rng.integers(0, 2)), sec_reset=int(self.rng.integers(0, 2)))
            await self.wait_cycles(1)
        await self.wait_cycles(3)

    async def check_active(self, c):
        """The committed channel's active bank: an engine read (words 0, 1, 5, 6) and
        RD_ACTIVE reads of three other shadow offsets."""
        er = self.engine_read(c)
        await er.done.wait()
        await self.wwin(c, cm.R_CTRL, 1, expect_err=0)
        for off in self.rng.choice(SHADOW_OFFS, size=3, replace=False):
            off = int(off)
            await self.rwin(c, off, cm.bank_read(self.model.ch[c].active, off),
                            what="active bank after the commit")
        await self.wwin(c, cm.R_CTRL, 0, expect_err=0)

    async def round(self, d, kind, phase, eng_phase):
        await self.prepare_commits()
        t0 = self.cycle + 8
        lds = []
        for l, c in enumerate(self.meas):
            lds.append(self.load(l, c, at=t0 + (d if l == 1 else 0)))
        t_first = min(ld.at for ld in lds)
        ers = [self.engine_read(int(self.eng_chans[k % len(self.eng_chans)]),
                                at=t_first - 4 + eng_phase) for k in range(ENG_READS)]
        await self.host_reads(kind, t_first + phase)
        for ld in lds:
            await self.wait_until(lambda ld=ld: ld.last_cycle >= 0, what=f"load of {ld.chan}")
        for er in ers:
            await er.done.wait()
        for ld in lds:
            t = ld.last_cycle - ld.acc_cycle + 1
            self.times.append(t)
            if not ld.applied:
                self.error(f"round d={d} {kind} phase {phase}: the load of chan {ld.chan} "
                           f"carried no commit")
            else:
                self.commit_times.append(t)
            if t > LOAD_BOUND:
                self.error(f"round d={d} {kind} phase {phase}: load of chan {ld.chan} took {t} "
                           f"cycles (bound {LOAD_BOUND})")
        self.eng_times += [er.last_cycle - er.acc_cycle + 1 for er in ers]
        for c in self.meas:
            await self.check_active(c)

    async def init_monitor(self):
        """Lengths of the unit's initialization jobs (START, UPDATE outside RUN, handover):
        (first cycle, last cycle) of each, from the design's sequencer busy and done flags."""
        from cocotb.triggers import ReadOnly, RisingEdge
        u = self.dut.u_chan
        start = None
        while True:
            await RisingEdge(self.dut.clk_i)
            await ReadOnly()
            job = (int(u.init_busy.value) and not int(u.init_rst_busy.value)
                   and not int(u.init_done.value))
            if job and start is None:
                start = self.cycle
            elif not job and start is not None:
                self.inits.append((start, self.cycle - 1))
                start = None

    def init_trigger(self, kind, at):
        """Offer the INIT of the round at cycle 'at'; returns an object with done (Event)."""
        from acg_env.chan_env import RegOp
        if kind == "handover":
            req = dict(self.ho_req(), at=at)
            self.ho_q.append(req)
            return None
        c = self.start_c if kind == "start" else self.idle_c
        bit = cm.CMD_START if kind == "start" else cm.CMD_UPDATE
        res = {}

        def ans(op):
            res["exp"] = self.model.cmd(c, bit)
        op = RegOp(addr=self.win(c, cm.R_CMD), write=True, data=bit, on_answer=ans,
                   not_before=at)
        op.res = res
        self.reg_q.append(op)
        return op

    def ho_req(self):
        rng = self.rng
        return dict(job_id=int(rng.integers(0, 256)), tpl=int(rng.integers(0, self.model.tpl)),
                    band=0, start=int(rng.integers(0, 1 << 40)),
                    cp_frac=int(rng.integers(0, 1 << 32)), car_fw=int(rng.integers(0, 1 << 32)),
                    code_step=int(rng.integers(1, 1 << 32)), code_src=0, boc_en=1,
                    mem_slot=int(rng.integers(0, self.hw["code_slots"])), code_len=1023,
                    l1_fb=0x204, l1_out=0x200, l1_init=0x3FF, l1_short=0, l2_fb=0x3A6,
                    l2_out=0x22, l2_init=0x3FF, l2_short=0)

    async def round_init(self, kind, off, d):
        await self.prepare_commits()
        t0 = self.cycle + 8
        lds = []
        for l, c in enumerate(self.meas):
            lds.append(self.load(l, c, at=t0 + (d if l == 1 else 0)))
        t_first = min(ld.at for ld in lds)
        n_init = len(self.inits)
        n_ho = len(self.ho_acc)
        op = self.init_trigger(kind, t_first + off)
        for ld in lds:
            await self.wait_until(lambda ld=ld: ld.last_cycle >= 0, what=f"load of {ld.chan}")
        if op is not None:
            await op.done.wait()
            if op.err != op.res["exp"]:
                self.error(f"INIT {kind}: CMD answered err {op.err}, expected {op.res['exp']}")
        else:
            await self.wait_until(lambda: len(self.ho_acc) > n_ho, what="handover acceptance")
        await self.wait_until(lambda: len(self.inits) > n_init, limit=2000, what="INIT end")
        await self.wait_cycles(4)
        for ld in lds:
            t = ld.last_cycle - ld.acc_cycle + 1
            self.init_load_times.append(t)
            if not ld.applied:
                self.error(f"INIT {kind} offset {off}: the load of chan {ld.chan} carried no "
                           f"commit")
            if t > LOAD_BOUND:
                self.error(f"INIT {kind} offset {off}: load of chan {ld.chan} took {t} cycles "
                           f"(bound {LOAD_BOUND})")
        if len(self.inits) != n_init + 1:
            self.error(f"INIT {kind} offset {off}: {len(self.inits) - n_init} initializations "
                       f"seen, expected 1")
            return
        i0, i1 = self.inits[n_init]
        met = [ld for ld in self.loads_done if ld.acc_cycle <= i1 and ld.last_cycle >= i0]
        length = i1 - i0 + 1
        bound = INIT_OWN + INIT_PER_LOAD * len(met) + INIT_HOST
        self.init_len[kind] = max(self.init_len.get(kind, 0), length)
        self.init_met = max(self.init_met, len(met))
        if length > bound:
            self.error(f"INIT {kind} offset {off}: {length} cycles with {len(met)} loads met "
                       f"(bound {bound})")
        # The INIT's result, then the channel back to its state for the next round.
        if kind == "copy":
            await self.check_active(self.idle_c)
            return
        if kind == "start":
            c = self.start_c
        else:
            ok, c, _ = self.ho_acc[n_ho][2]
            if not ok:
                self.error("handover refused with a FREE channel")
                return
        ld = self.load(0, c, START_FIELDS)
        await self.wait_until(lambda: ld.last_cycle >= 0, what=f"first load of {c}")
        await self.cmd(c, cm.CMD_STOP if kind == "start" else cm.CMD_RELEASE)
        await self.wait_cycles(10)
        self.model.stop_done(c)
        await self.check_status(c, f"after the INIT round ({kind})")

    async def body(self):
        self.start_loop()
        rng = self.rng
        await wait_init(self)
        self.meas = list(range(min(self.nl, 2)))
        self.eng_chans = [2, 3]
        self.idle_c = self.nch - 1
        for c in self.meas + self.eng_chans:
            await self.start_channel(c, self.valid_cfg(), sidx=int(rng.integers(0, 1 << 40)))
        await self.cmd(self.idle_c, cm.CMD_CLAIM)
        await self.write_cfg(self.idle_c, self.valid_cfg())
        # the first slot of each measured channel (its write-back opens the first round)
        for l, c in enumerate(self.meas):
            ld = self.load(l, c, START_FIELDS)
            await self.wait_until(lambda ld=ld: ld.last_cycle >= 0, what="first load")
        self.times, self.commit_times, self.eng_times = [], [], []
        w = WINDOW[self.cfg_name]
        n = 0
        for d in range(-w, w + 1):
            for kind in HOST_KINDS:
                for phase in range(HOST_PHASES[self.cfg_name]):
                    await self.round(d, kind, phase, (n * 3) % 5)
                    n += 1
        line = (f"CHAN_LOAD_COMMIT cfg={self.cfg_name} rounds={n} loads={len(self.times)} "
                f"load_cycles max={max(self.times)} commit_load max={max(self.commit_times)} "
                f"min={min(self.commit_times)} bound={LOAD_BOUND}; engine_read max="
                f"{max(self.eng_times)} min={min(self.eng_times)} n={len(self.eng_times)}")
        self.logger.info(line)
        print(line)
        if len(self.commit_times) != n * len(self.meas):
            self.error(f"{len(self.commit_times)} commit loads measured, expected "
                       f"{n * len(self.meas)}")
        self.hit("cp_commit_with_nco_wb")
        await self.init_rounds()

    async def init_rounds(self):
        import cocotb
        self.inits = []
        self.init_len = {}
        self.init_met = 0
        self.init_load_times = []
        mon = cocotb.start_soon(self.init_monitor())
        self.start_c = self.nch - 2
        await self.cmd(self.start_c, cm.CMD_CLAIM)
        await self.write_cfg(self.start_c, self.valid_cfg())
        await self.wait_cycles(4)
        self.inits.clear()
        n = 0
        for kind in INIT_KINDS:
            for off in range(-INIT_SPAN, INIT_SPAN + 1, 2):
                d = ((n * 7) % 21) - 10 if self.nl > 1 else 0
                await self.round_init(kind, off, d)
                n += 1
        mon.cancel()
        lens = " ".join(f"{k}={self.init_len.get(k, 0)}" for k in INIT_KINDS)
        line = (f"CHAN_LOAD_INIT cfg={self.cfg_name} rounds={n} loads="
                f"{len(self.init_load_times)} load_cycles max={max(self.init_load_times)} "
                f"bound={LOAD_BOUND}; init_cycles max {lens}; most loads met by one INIT "
                f"{self.init_met}")
        self.logger.info(line)
        print(line)
