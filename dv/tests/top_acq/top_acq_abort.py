"""Top level, a host abort of a job while the job queue is still reading it out of the descriptor
RAM (job queue chapter, host rules: the abort takes effect at once; formats chapter, result
record). Ring 1 started, no samples streamed (a job that reached the sample buffer would wait
for the writer). With JQ_CTRL HOLD set a job is submitted; then HOLD is cleared and, a few bus
cycles later, JQ_ABORT names the entry, both writes in flight at once; the job queue's run
sequencer (probed) must see the abort request while it reads the descriptor words (states
READ or LAST). Trials with other delays run until one lands in the read-out (at least one must).
An abort in the read-out ends the job in the queue at once: the record's first beat five core
cycles after the request, STATUS 5, JOB_ID, START_SIDX the descriptor's START field, every
other field 0 (CYC_BUSY, CYC_JOB and BLOCKS included), no descriptor read by the run sequencer
after the request but the two START words, no job offered to the engine and no sample-buffer
read command. A trial whose abort lands later (the engine has the
job, waiting for samples) must give the engine's STATUS 5 record (START_SIDX of the
descriptor, BLOCKS and CYC_BUSY 0) within ABORT_LIMIT core cycles. Every trial: 8 + ceil(S / 2)
beats, the descriptor DONE with last STATUS 5."""

import cocotb
import pyuvm
from cocotb.triggers import ReadOnly, RisingEdge

from acg_env.acq_stim import ca_job, fw_of
from acg_env.top_acq_env import TopAcqTestBase, desc_words, rec_bytes
from acg_model import acq as am
from acg_model import jobq as jm

ABORT_LIMIT = 200  # core cycles from the abort request to the record's first beat
Q_ABORT_LAT = 5  # the same for an abort before the engine has taken the job
R_IDLE, R_READ, R_LAST, R_JOB, R_ENG = 0, 1, 2, 3, 4  # run sequencer states
DELAYS = (0, 1, 2, 3, 4, 6, 8, 12)  # bus cycles from the HOLD clear to the abort write


@pyuvm.test()
class TopAcqAbort(TopAcqTestBase):
    SEED = 6751
    WATCHDOG_CYCLES = 300000

    async def probe(self):
        """Per core cycle: the run sequencer's state at each abort request, the engine's read
        commands, the record beats."""
        run = self.dut.u_top.u_jobq.u_run
        rsp = self.dut.u_top.u_jobq.reg_rsp_o  # acg_reg_rsp_t: ready is the top bit
        nl = self.cfg["num_lanes"]
        cmd = self.dut.u_top.sbuf_cmd_valid
        cyc = 0
        while True:
            await RisingEdge(self.dut.clk_core)
            await ReadOnly()
            cyc += 1
            if int(run.abort_req_i.value):
                self.abort_seen.append((cyc, int(run.st_q.value)))
            if (int(cmd.value) >> nl) & 1:
                self.rd_cmds.append(cyc)
            if int(run.rd_en_o.value):
                self.rd_words.append(cyc)
            v = rsp.value
            if int(v) >> (len(v) - 1):
                self.answers.append(cyc)
            if int(run.job_valid_o.value):
                self.offers.append(cyc)
            rec = run.rec_o.value
            if int(rec) >> (len(rec) - 1):  # acg_rec_beat_t: valid is the top bit
                self.rec_cycles.append(cyc)

    async def body(self):
        cfg = self.cfg
        S = cfg["acq_sections"]
        self.abort_seen = []
        self.rd_cmds = []
        self.rec_cycles = []
        self.rd_words = []
        self.offers = []
        self.answers = []  # cycles of the job queue's register answers
        cocotb.start_soon(self.probe())
        await self.start_ring1()
        hit = False
        n_rec = 0
        for t, delay in enumerate(DELAYS):
            entry = t % jm.jq_depth(cfg["num_chan"])
            job = ca_job(3, 4.092e6, job_id=0x70 + t, log2_spc=0, group=S.bit_length() - 1,
                         dop_step=fw_of(1000.0, 4.092e6), coh=2, noncoh=1, det_thr=256,
                         start_sidx=1 << 40, phase_start=0, phase_count=64)
            job.check_fields()
            words = desc_words(job)
            await self.wr(jm.GLB_BASE + jm.GLB_CTRL, 1)  # HOLD
            await self.submit(entry, words)
            n_abort = len(self.abort_seen)
            n_cmd = len(self.rd_cmds)
            hold_clr = cocotb.start_soon(self.wr(jm.GLB_BASE + jm.GLB_CTRL, 0))
            await self.cycles("clk_bus", delay)
            await self.wr(jm.GLB_BASE + jm.GLB_ABORT, 1 | entry << 8)
            await hold_clr
            where = f"trial {t} (delay {delay})"
            if not await self.poll_finished(n_rec + 1, 4000):
                # the abort came before the start and named a pending entry (ignored): abort
                # the job again, now held by the engine (it waits for samples)
                self.logger.info(f"{where}: abort before the start, ignored; aborting again")
                await self.wr(jm.GLB_BASE + jm.GLB_ABORT, 1 | entry << 8)
                if not await self.poll_finished(n_rec + 1, 40000):
                    self.error(f"{where}: no record after a second abort")
                    return
            n_rec += 1
            await self.wait_dma_idle(20000)
            seen = self.abort_seen[n_abort:]
            if not seen or len(seen) > 2:
                self.error(f"{where}: {len(seen)} abort requests at the run sequencer")
                continue
            a_cyc, a_st = seen[-1]
            in_read = a_st in (R_READ, R_LAST)
            in_queue = a_st in (R_IDLE, R_READ, R_LAST, R_JOB)
            hit |= in_read
            # the request takes effect in the cycle of its register answer (job queue chapter)
            ans = [c for c in self.answers if c >= a_cyc]
            a_ans = ans[0] if ans else a_cyc
            recs = [c for c in self.rec_cycles if c >= a_cyc]
            lat = recs[0] - a_ans if recs else None
            if lat is None or lat > ABORT_LIMIT or (in_queue and lat != Q_ABORT_LAT):
                self.error(f"{where}: record {lat} cycles after the abort request in run state "
                           f"{a_st} ({Q_ABORT_LAT if in_queue else f'at most {ABORT_LIMIT}'} "
                           f"expected)")
            cmds = self.rd_cmds[n_cmd:]
            late_rd = [c for c in self.rd_words if c > a_ans and (not recs or c < recs[0])]
            # the two START words are read again; an abort in the start cycle still reads the
            # CTRL word
            n_rd_ok = 2 + (a_st == R_IDLE)
            offers = [c for c in self.offers if c >= a_ans and (not recs or c < recs[0])]
            if in_queue and (cmds or len(late_rd) > n_rd_ok or offers):
                self.error(f"{where}: abort during the descriptor read-out, but {len(cmds)} "
                           f"engine read commands, {len(late_rd)} descriptor reads after the "
                           f"request, {len(offers)} cycles of job offer")
            st = await self.rd(jm.desc_addr(entry, 15))
            if st & 0xF3 != (jm.DONE | jm.ST_ABORT << 4):
                self.error(f"{where}: descriptor STATUS 0x{st:08x}, DONE with last STATUS 5 "
                           f"expected")
            rs, wr = await self.read_ring1()
            if len(rs) != n_rec or wr != n_rec * rec_bytes(cfg):
                self.error(f"{where}: ring 1 WR_IDX 0x{wr:x}, {len(rs)} records, {n_rec} "
                           f"expected")
                continue
            self.check_aborted(rs[-1], job, where, allow_engine=not in_queue)
            self.logger.info(f"{where}: abort request in run state {a_st} (decoded in cycle "
                             f"{a_cyc}, answered in {a_ans}), record {lat} cycles after the "
                             f"answer, "
                             f"{len(cmds)} engine read commands")
            if hit:
                break
        if not hit:
            self.error(f"no trial placed the abort in the descriptor read-out: "
                       f"{[s for _, s in self.abort_seen]}")
        self.logger.info(f"TOP_ACQ_MEAS {self.cfg_name}: abort during the read-out "
                         f"{'reached' if hit else 'not reached'} in {len(self.abort_seen)} "
                         f"trials")

    async def poll_finished(self, n, limit):
        """JQ_FINISHED reaching n within limit bus cycles (no error at the limit)."""
        for _ in range(limit // 100):
            if await self.rd(jm.GLB_BASE + jm.GLB_FINISHED) >= n:
                return True
            await self.cycles("clk_bus", 100)
        return False

    def check_aborted(self, got, job, where, allow_engine):
        """STATUS 5 (formats chapter, job queue chapter): in the queue, JOB_ID, START_SIDX the
        descriptor's START and every other field 0; by the engine, STATUS, START_SIDX, CYC_BUSY, CYC_JOB and BLOCKS only (BLOCKS
        and CYC_BUSY 0 here: no sample was written)."""
        nb = am.res_beats(self.cfg["acq_sections"])
        if len(got) != nb:
            self.error(f"{where}: record of {len(got)} beats, {nb} expected")
            return
        b0 = got[0]
        want0 = (am.RES_TYPE | (nb - 1) << 8 | job.job_id << 16 | jm.ST_ABORT << 24
                 | (job.start_sidx & jm.MASK48) << 48)
        if b0 != want0:
            self.error(f"{where}: beat 0 0x{b0:032x}, expected 0x{want0:032x}")
        for b in list(range(1, 7)) + list(range(8, nb)):
            if got[b]:
                self.error(f"{where}: beat {b} 0x{got[b]:032x}, 0 expected with STATUS 5")
        busy, cjob, blocks, cp = (jm.bits(got[7], 0, 32), jm.bits(got[7], 32, 32),
                                  jm.bits(got[7], 64, 32), jm.bits(got[7], 96, 32))
        if busy or blocks or cp or (not allow_engine and cjob):
            self.error(f"{where}: beat 7 0x{got[7]:032x}: CYC_BUSY {busy}, CYC_JOB {cjob}, "
                       f"BLOCKS {blocks}, HO_CP_FRAC {cp}")
