"""A stream discontinuity on a read-command boundary: band 0 is written as two segments, the
second starting at band index X (the front end's discontinuity bit on the word of X,
sample-buffer chapter, Segments). One-pass jobs without verification read 2,048 input samples
(SPC 2 at 2 input samples a chip: 256 words, four 64-word read commands of the input reader);
with START = X - 512, X - 1024 and X - 1536, X is the first sample of the reader's second,
third and fourth command, and with START = X - 8 and X - 504 it lies inside the first one.
Each read spans the discontinuity, so a reader word reports overrun and the job ends with
STATUS 6 (formats chapter, Overrun and waiting; the model's seg_in_read()). A two-pass job
with START = X starts at the segment base and is not affected: its result must be exact against
the model. Every job's read commands are checked: the first of each pass (at START) has
cont = 0, every later one cont = 1 and starts where the previous one ended (acquisition
chapter, Function; acg_pkg, read ports)."""

import pyuvm

from acg_env.acq_env import AcqTestBase
from acg_env.acq_stim import JobCase, ca_job, fw_of, make_signal, physics, place, rq_for
from acg_model import acq as am
from acg_model import signal as sg

FS = 4.092e6
X = 4096  # first sample of the second segment (a write index: a multiple of 8)
READ = 2048  # input samples a pass reads: MP = 1,024 dumps of 2 samples
STREAM_WORDS = 64  # the input reader's longest read command (acquisition chapter, Modules)


@pyuvm.test()
class AcqSegCont(AcqTestBase):
    SEED = 8317

    async def run_test(self):
        hw = self.hw
        S, N = self.S, self.N
        main = S > 2
        dstep = 2000.0 if main else 8000.0
        coh = READ // 2 // N  # blocks of N dumps: 8 main, 16 smallest

        def job(jid, start, **kw):
            j = ca_job(17, FS, job_id=jid, log2_spc=1, group=S.bit_length() - 1,
                       phase_start=0, phase_count=min(S * N, 2046), dop_step=fw_of(dstep, FS),
                       coh=coh, noncoh=1, det_thr=3 * 256, conf_thr=0, verify_en=0,
                       start_sidx=start)
            for k, v in kw.items():
                setattr(j, k, v)
            j.rq_shift = rq_for(hw, j)
            return j

        # one satellite across both segments (the discontinuity is the bit, not the signal)
        j_base = job(0xD0, X, dop_passes=2)
        sat = place(sg.gps_l1ca(17, doppler_hz=0.0, cn0_dbhz=60.0), FS, X, j_base, 60.3)
        n_all = X + 8192
        i, q = make_signal(hw, [sat], n_all, FS, seed=151)
        self.queue_samples(0, i[:X], q[:X])
        self.queue_samples(0, i[X:], q[X:], disc=True)
        await self.wait_written()
        if self.bands[0].seg_starts != [0, X]:
            self.error(f"sample-buffer model: segment starts {self.bands[0].seg_starts}, "
                       f"[0, {X}] expected")
        # (JOB_ID, START, name, X is a command's first sample)
        cases = [(0xD1, X - 512, "X first sample of command 1", True),
                 (0xD2, X - 1024, "X first sample of command 2", True),
                 (0xD3, X - 1536, "X first sample of command 3", True),
                 (0xD4, X - 8, "X in word 1 of command 0", False),
                 (0xD5, X - 504, "X in word 63 of command 0", False)]
        for jid, start, name, at_x in cases:
            jb = job(jid, start)
            exp = self.expect_model(jb)
            if exp.status != am.ST_OVERRUN:
                self.error(f"{name}: the model gives status {exp.status}, the stimulus is made "
                           f"for a read across the segment start ({am.ST_OVERRUN} expected)")
            run = await self.run_job(jb)
            self.check(run, exp=exp, name=name)
            if run.res is not None and run.res["status"] == am.ST_OVERRUN:
                self.check_ended(run, am.ST_OVERRUN, name)
                self.cov("cp_acq_overwritten")
                if run.overrun_words == 0:
                    self.error(f"{name}: STATUS 6, but the reader took no overrun word")
            self.check_cmds(run, name, ends_early=True)
            # the case tests what it says: a read command starts at X
            if at_x and not any(c[1] == X for c in run.rd_cmds):
                self.error(f"{name}: no read command starts at X = {X} (commands "
                           f"{[(c[1], c[2], c[3]) for c in run.rd_cmds]})")
        # a pass that starts at the segment base: not affected, exact, in both passes
        run = await self.run_job(j_base)
        exp = self.check(run, name="START at the segment base")
        if exp is not None:
            for e in physics(exp, JobCase("START at the segment base", j_base,
                                          want_status=am.ST_DETECTED)):
                self.error(e)
        self.check_cmds(run, "START at the segment base", ends_early=False)
        if run.overrun_words:
            self.error(f"START at the segment base: {run.overrun_words} overrun words")

    def expect_model(self, job):
        return self.model().run_job(job, self.band_samples(0))

    def check_cmds(self, run, where, ends_early):
        """The reader's commands: each pass's first at START with cont = 0, every later one
        a continuation (cont = 1) from where the previous one ended; a pass that is not cut
        short reads its READ samples in commands of STREAM_WORDS words."""
        start = run.job.start_sidx
        cmds = run.rd_cmds
        if not cmds:
            self.error(f"{where}: no read command")
            return
        passes = 0
        prev_end = None
        for cyc, s, words, cont in cmds:
            if s == start:
                passes += 1
                if cont:
                    self.error(f"{where}: the pass's first command (cycle {cyc}, start {s}) "
                               f"has cont = 1")
            else:
                if not cont:
                    self.error(f"{where}: command at {s} (cycle {cyc}) after the pass's first "
                               f"has cont = 0")
                if s != prev_end:
                    self.error(f"{where}: command at {s} (cycle {cyc}) does not continue the "
                               f"previous one (ended at {prev_end})")
            prev_end = s + 8 * words
        if not ends_early:
            want = run.job.dop_passes
            if passes != want:
                self.error(f"{where}: {passes} passes read, {want} expected")
            per_pass = [c for c in cmds if c[1] >= start]
            want_cmds = want * (READ // 8 // STREAM_WORDS)
            if len(per_pass) != want_cmds or any(c[2] != STREAM_WORDS for c in per_pass):
                self.error(f"{where}: commands {[(c[1], c[2], c[3]) for c in cmds]}, "
                           f"{want_cmds} of {STREAM_WORDS} words expected")
