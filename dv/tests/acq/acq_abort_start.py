"""Abort at the input reader's pass start: the datapath registers the reader's start, so an abort
in the cycle after the datapath accepts the job's first pass reaches the reader together with
that start (acquisition chapter, Control: an abort during a job aborts the datapath and the
search and gives STATUS 5; every wait ends by an event that always comes or by an abort). A
reference run of the job (exact against the model) gives the cycle, counted from the job's
acceptance, in which the datapath accepts the first pass (probed handshake); the abort is then
swept over a window of cycles around it. Each aborted job: STATUS 5 with only STATUS,
START_SIDX and the counters set, within ABORT_LIMIT cycles, busy_o low after it, and no
sample-buffer read command accepted from the abort on (the reader reads nothing of a dropped
pass). Each is followed by the same job without abort, whose result must be exact against the
model (the reader idle and its port free; an assertion of the reader fires if a pass starts
while the dropped one is read). At least one trial must place the abort in the reader's start
cycle (probed)."""

import cocotb
import pyuvm
from cocotb.triggers import ReadOnly, RisingEdge

from acg_env.acq_env import AcqTestBase
from acg_env.acq_stim import JobCase, ca_job, fw_of, make_signal, physics, place, rq_for
from acg_model import acq as am
from acg_model import signal as sg

FS = 4.092e6
WINDOW = (-2, 4)  # abort cycles from the first pass's acceptance (1: the reader's start cycle)


@pyuvm.test()
class AcqAbortStart(AcqTestBase):
    SEED = 8219

    async def probe(self):
        """Per cycle: the datapath's pass acceptances, and the cycles in which the reader's
        registered start meets the datapath's abort."""
        dp = self.dut.u_acq.u_dp
        while True:
            await RisingEdge(self.dut.clk_i)
            await ReadOnly()
            if int(dp.pass_valid_i.value) and int(dp.pass_ready_o.value):
                self.dp_accepts.append(self.cycle)
            if int(dp.rd_start_q.value) and int(dp.abort_i.value):
                self.races.append(self.cycle)

    async def run_test(self):
        hw = self.hw
        S, N = self.S, self.N
        main = S > 2
        dstep = 2000.0 if main else 8000.0
        self.dp_accepts = []
        self.races = []
        cocotb.start_soon(self.probe())

        def job(jid):
            j = ca_job(29, FS, job_id=jid, log2_spc=1, group=S.bit_length() - 1,
                       phase_start=0, phase_count=min(S * N, 2046), dop_step=fw_of(dstep, FS),
                       coh=8 if main else 4, noncoh=2, det_thr=3 * 256, conf_thr=640,
                       verify_en=1, start_sidx=64)
            j.rq_shift = rq_for(hw, j)
            return j

        sat = place(sg.gps_l1ca(29, doppler_hz=-dstep, cn0_dbhz=60.0), FS, 64, job(0), 50.4)
        i, q = make_signal(hw, [sat], 16384, FS, seed=131)
        self.queue_samples(0, i, q)
        await self.wait_written()
        # reference: the first pass's acceptance, counted from the job's
        ref = await self.run_exact(job(0xE0), "reference")
        acc = [c for c in self.dp_accepts if c > ref.accept_cycle]
        if ref.res is None or not acc:
            self.error("reference: no pass accepted by the datapath")
            return
        delta = acc[0] - ref.accept_cycle
        self.logger.info(f"first pass accepted {delta} cycles after the job")
        race_cyc_job = []
        for t, k in enumerate(range(delta + WINDOW[0], delta + WINDOW[1] + 1)):
            where = f"abort {k - delta:+d} cycles from the pass acceptance"
            run = await self.run_job(job(0xE1 + 2 * t), abort_after=k)
            await self.check_abort(run, where)
            hit = run.abort_cycle is not None and run.abort_cycle in self.races
            if hit:
                race_cyc_job.append(run.res["cyc_job"] if run.res else None)
            nxt = await self.run_exact(job(0xE2 + 2 * t), f"after the {where}")
            self.logger.info(f"{where}: reader start and abort together: {hit}; next job "
                             f"status {nxt.res['status'] if nxt.res else None}")
        if not race_cyc_job:
            self.error(f"no trial placed the abort in the reader's start cycle (delta {delta}, "
                       f"races seen {self.races})")
        self.logger.info(f"ACQ_ABORT_START {self.cfg_name}: first pass accepted {delta} cycles "
                         f"after the job; CYC_JOB of the record aborted at the reader's start "
                         f"{race_cyc_job}")

    async def run_exact(self, jb, where):
        run = await self.run_job(jb)
        exp = self.check(run, name=where)
        if exp is not None and run.res is not None:
            for e in physics(exp, JobCase(where, jb, want_status=am.ST_CONFIRMED)):
                self.error(e)
            await self.check_cycle_regs(run, where)
        return run

    async def check_abort(self, run, where):
        if not await super().check_abort(run, where):
            return
        # the monitor gives the aborted job's run every command until the next job is offered
        await self.cycles(16)
        late = [c for c in run.rd_cmds if c[0] >= run.abort_cycle]
        if late:
            self.error(f"{where}: {len(late)} read commands accepted at or after the abort "
                       f"(cycle {run.abort_cycle}): {[(c[0], c[1], c[2]) for c in late]}")
