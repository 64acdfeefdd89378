"""Environment of the acquisition job queue unit test (dv/tb/acg_jobq_tb.sv).

The testbench plays the acquisition engine and the channel unit's handover port; the host side
is the register port. One cycle-based process (bfm) runs on the falling clock edge: it drives
the inputs of the cycle (job ready, result, handover ready and answer), then samples the outputs
in the read-only phase, so that the values seen are those the next rising edge takes. Every
output is checked against the model (acg_model.jobq):

* the start: the entry started (busy_o rises) is the model's best pending entry (highest PRIO,
  then oldest) among the submits answered before that cycle;
* the job offered to the engine equals the model's decode of the started descriptor, and is
  held until taken;
* the engine's answer is a result built here (random STATUS and fields; STATUS 5 after
  abort_o); a host abort (JQ_ABORT, run["abort_req"] the cycle of its register answer) before
  the engine has taken the job ends it in the queue: the offer is withdrawn in the request
  cycle, abort_o stays low, and the record (STATUS 5, JOB_ID, START_SIDX the descriptor's START
  field, every other field 0) starts five cycles after the request; a confirmed result of a job with HO_EN must raise ho_valid_o within 4 cycles with
  the model's request fields; the channel answer (random ok, channel, generation) is given in
  the acceptance cycle or up to 3 cycles later;
* the record on rec_o: 8 + ceil(S / 2) consecutive beats (S the engine's sections: beats 8 and
  up carry the group bests), bit-exact against the model's record (PEAKS, the list entries,
  SRCH_STALL saturated in beat 6, the group bests), starting one cycle after the answer (or
  after the result without a handover); JOB_DONE with the last beat, JOB_ERR with it for
  STATUS 4 to 7;
* pending_o (job queue chapter, Ports: some entry is PENDING) every cycle: high exactly while
  the model holds a PENDING entry (submitted and neither started nor cancelled: also while
  JQ_CTRL.HOLD or quiesce_i holds it and while another job runs). The port table gives no
  latency, so a difference is allowed within PEND_TOL cycles of a change of the model's
  pending set (a submit or cancel is placed at its register access, a start at the rise of
  busy_o) and nowhere else.
"""

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

from acg_env.env_base import PERIOD_CORE_PS, AcgTestBase, RegPortMaster
from acg_model import cfg as acg_cfg
from acg_model import jobq as jm

MASK32 = (1 << 32) - 1

JOB_FIELDS = ["job_id", "band", "log2_spc", "group", "verify_en", "map_dump", "code_src",
              "boc_en", "mem_slot", "code_len", "l1_fb", "l1_out", "l1_init", "l1_short",
              "l2_fb", "l2_out", "l2_init", "l2_short", "phase_start", "phase_count",
              "dop_centre", "dop_step", "coh", "noncoh", "dop_passes", "start_now",
              "start_sidx", "det_thr", "conf_thr", "code_step", "rq_shift", "sec_en", "sec_len",
              "sec_start"]
HO_FIELDS = ["job_id", "tpl", "band", "start", "cp_frac", "car_fw", "code_step", "code_src",
             "boc_en", "mem_slot", "code_len", "l1_fb", "l1_out", "l1_init", "l1_short",
             "l2_fb", "l2_out", "l2_init", "l2_short"]
RES_SCALARS = ["status", "sat", "nc_sat", "start_sidx", "noise", "best_fw", "best_ratio",
               "ho_valid", "ho_sidx", "ho_cp_frac", "ho_step", "ho_fw", "ho_mem_slot",
               "ho_l2_init", "ho_l2_out", "cyc_busy", "cyc_job", "blocks"]
PEAK_FIELDS = [("phase", 16), ("bin", 8), ("section", 4), ("pass", 8), ("mag", 32)]
# Result field widths (acg_acq_res_t)
RES_W = dict(status=4, sat=1, nc_sat=1, start_sidx=48, noise=32, best_fw=32, best_ratio=32,
             ho_valid=1, ho_sidx=48, ho_cp_frac=32, ho_step=32, ho_fw=32, ho_mem_slot=6,
             ho_l2_init=14, ho_l2_out=14, cyc_busy=32, cyc_job=32, blocks=32)
# Result fields of the distinct list and the search stall (flat bench inputs res_peaks_i,
# res_srch_stall_i, res_bests_<field>_i with S entries packed like res_top_*)
NEW_RES_W = dict(peaks=4, srch_stall=32)
RAM_CLEAR_WAIT = 300  # cycles after reset release (RAM clear: 256 main, 64 smallest)
PEND_TOL = 2  # cycles around a change of the pending set in which pending_o may differ


class JobqTestBase(AcgTestBase):
    CLOCKS = {"clk_i": PERIOD_CORE_PS}
    RESETS = {"rst_ni": "clk_i"}
    WATCHDOG_CYCLES = 200000
    JOB_RDY_PROB = 0.4      # engine ready probability per cycle while a job is offered
    RES_DELAY = (3, 40)     # cycles from the job's acceptance to the result
    HO_RDY_PROB = 0.5
    HO_OK_PROB = 0.6
    HO_RSP_DELAY_MAX = 3

    def build_env(self):
        self.cfg_name, self.hw = acg_cfg.current()
        self.NCH = self.hw["num_chan"]
        self.D = jm.jq_depth(self.NCH)
        self.S = self.hw["acq_sections"]
        self.missing_ports = None
        jm.self_check()
        self.model = jm.JobqModel(self.D)
        self.reg = RegPortMaster(self.dut, "reg", self.dut.clk_i, limit=80)
        self.cycle = 0
        self.cover = {}
        self.sub_cycle = {}       # entry -> cycle of its submit answer
        self.job_id_next = 1
        self.started = []         # entries in start order
        self.records = []         # (entry, status)
        self.engine_hold = False  # hold the result of the accepted job
        self.in_reset = False
        self.SEL_LAT = 2 if self.D > 4 else 1
        self.busy_to_offer = set()
        self.sub_to_offer = set()
        self.idle_sub = None
        self.status_plan = []     # engine STATUS of the next starts (else random)
        self.pend_guard = 0       # host writes in progress that may change the pending set
        self.bfm_reset()

    def bfm_reset(self):
        self.run = None           # dict of the running job (entry, words, ...)
        self.nx = dict(job_ready=0, res=None, ho_ready=0, hrsp=None)
        self.prev_busy = 0
        self.job_seen = None      # job fields offered, for the stability check
        self.rec_beats = []
        self.rec_exp = None       # (entry, beats, first cycle)
        self.ho_pending_rsp = None  # (cycle, rsp)
        self.pend_prev = False    # the model's "some entry PENDING" in the last cycle
        self.pend_changes = [self.cycle]  # recent cycles of a change (or a host command)
        self.pend_mm = []         # (cycle, pending_o, model) differences not yet judged

    def cov(self, name):
        self.cover[name] = self.cover.get(name, 0) + 1

    def require_cover(self, names):
        for n in names:
            if not self.cover.get(n):
                self.error(f"cover point {n} not reached")

    # ---------------------------------------------------------------- inputs
    async def init_inputs(self):
        d = self.dut
        d.job_ready_i.value = 0
        d.quiesce_i.value = 0
        d.quiesce_abort_i.value = 0
        self.drive_res(None)
        d.ho_ready_i.value = 0
        self.drive_hrsp(None)
        self.reg.idle()

    def drive_res(self, res):
        d = self.dut
        d.res_valid_i.value = int(res is not None)
        r = res or self.zero_res()
        for n in RES_SCALARS:
            getattr(d, f"res_{n}_i").value = r[n]
        for n, _ in PEAK_FIELDS:
            getattr(d, f"res_best_{n}_i").value = r["best"][n]
            v = 0
            for q in range(8):
                v |= r["top"][q][n] << (q * dict(PEAK_FIELDS)[n])
            getattr(d, f"res_top_{n}_i").value = v
        if self.missing_ports is None:
            names = [f"res_{n}_i" for n in NEW_RES_W] + [f"res_bests_{n}_i" for n, _ in
                                                         PEAK_FIELDS]
            self.missing_ports = [n for n in names if not hasattr(d, n)]
            if self.missing_ports:
                self.error(f"the bench has no result inputs {self.missing_ports}: PEAKS, "
                           f"SRCH_STALL and the group bests of the record cannot be driven")
        if self.missing_ports:
            return
        for n in NEW_RES_W:
            getattr(d, f"res_{n}_i").value = r[n]
        for n, w in PEAK_FIELDS:
            v = 0
            for g in range(self.S):
                v |= r["bests"][g][n] << (g * w)
            getattr(d, f"res_bests_{n}_i").value = v

    def drive_hrsp(self, rsp):
        d = self.dut
        d.hrsp_valid_i.value = int(rsp is not None)
        r = rsp or dict(ok=0, chan=0, gen=0, job_id=0)
        d.hrsp_ok_i.value = r["ok"]
        d.hrsp_chan_i.value = r["chan"]
        d.hrsp_gen_i.value = r["gen"]
        d.hrsp_job_id_i.value = r["job_id"]

    def zero_res(self):
        r = {n: 0 for n in RES_SCALARS}
        r["best"] = {n: 0 for n, _ in PEAK_FIELDS}
        r["top"] = [{n: 0 for n, _ in PEAK_FIELDS} for _ in range(8)]
        r["peaks"] = 0
        r["srch_stall"] = 0
        r["bests"] = [{n: 0 for n, _ in PEAK_FIELDS} for _ in range(self.S)]
        return r

    def rbits(self, w):
        v = 0
        k = 0
        while k < w:
            n = min(32, w - k)
            v |= int(self.rng.integers(0, 1 << n)) << k
            k += n
        return v

    def rand_peak(self):
        return {n: self.rbits(w) for n, w in PEAK_FIELDS}

    def make_result(self, status):
        """A random engine result with the given STATUS."""
        r = {n: self.rbits(w) for n, w in RES_W.items()}
        r["status"] = status
        r["best"] = self.rand_peak()
        # PEAKS 0 .. 8; the engine gives 0 in the entries at and above PEAKS
        r["peaks"] = int(self.rng.integers(0, 9))
        r["top"] = [self.rand_peak() if q < r["peaks"] else {n: 0 for n, _ in PEAK_FIELDS}
                    for q in range(8)]
        # SRCH_STALL up to 2^32 - 1: the record field saturates at 2^15 - 1
        r["srch_stall"] = int(self.rng.choice([0, self.rbits(10), self.rbits(15),
                                               self.rbits(32)]))
        r["bests"] = [self.rand_peak() for _ in range(self.S)]
        if status == jm.ST_CONF:
            r["ho_valid"] = int(self.rng.random() < 0.8)
        return r

    def pick_status(self):
        """Engine STATUS of the next result (0, 1, 2, 5, 6 or 7; 2 more often)."""
        return int(self.rng.choice([0, 1, 2, 2, 2, 5, 6, 7]))

    # ---------------------------------------------------------------- BFM
    async def bfm(self):
        d = self.dut
        while True:
            await FallingEdge(d.clk_i)
            self.cycle += 1
            if self.in_reset:
                self.bfm_reset()
                await self.init_inputs_bfm()
                continue
            nx = self.nx
            d.job_ready_i.value = nx["job_ready"]
            self.drive_res(nx["res"])
            d.ho_ready_i.value = nx["ho_ready"]
            self.drive_hrsp(nx["hrsp"])
            cur = dict(nx)
            self.nx = dict(job_ready=0, res=None, ho_ready=0, hrsp=None)
            await ReadOnly()
            self.sample(cur)

    async def init_inputs_bfm(self):
        d = self.dut
        d.job_ready_i.value = 0
        self.drive_res(None)
        d.ho_ready_i.value = 0
        self.drive_hrsp(None)

    def sample(self, cur):
        """Checks of this cycle's outputs; plans the next cycle's inputs (self.nx)."""
        d = self.dut
        c = self.cycle
        if not int(d.rst_ni.value):
            return
        busy = int(d.busy_o.value)
        job_valid = int(d.job_valid_o.value)
        abort = int(d.abort_o.value)
        ho_valid = int(d.ho_valid_o.value)
        rec_valid = int(d.rec_valid_o.value)
        rec_last = int(d.rec_last_o.value)
        done_evt = int(d.job_done_evt_o.value)
        err_evt = int(d.job_err_evt_o.value)

        # start
        if busy and not self.prev_busy:
            self.on_start(c)
        self.prev_busy = busy
        self.check_pending(c)
        run = self.run
        if not busy and run is not None and not run.get("finished"):
            self.error(f"cycle {c}: busy_o low while entry {run['entry']} runs")
        if busy and run is None:
            self.error(f"cycle {c}: busy_o high with no job started")

        # job offer and acceptance
        if job_valid:
            fields = {n: int(getattr(d, f"job_{n}_o").value) for n in JOB_FIELDS}
            if run is None or run["accepted"] is not None:
                self.error(f"cycle {c}: job_valid_o with no job to offer")
            else:
                if run["offer"] is None:
                    run["offer"] = c
                    self.busy_to_offer.add(c - run["start"])
                    if self.idle_sub is not None and self.idle_sub[0] == run["entry"]:
                        # submit into an idle queue: start LAT + 1 cycles after the register
                        # answer, the job offered 17 cycles after the start
                        lat = c - self.idle_sub[1]
                        self.sub_to_offer.add(lat)
                        if lat != self.SEL_LAT + 1 + 17:
                            self.error(f"entry {run['entry']}: job offered {lat} cycles after "
                                       f"the submit answer, expected {self.SEL_LAT + 18}")
                    self.idle_sub = None
                    exp = jm.decode_job(run["words"])
                    for n in JOB_FIELDS:
                        if fields[n] != exp[n]:
                            self.error(f"entry {run['entry']} job field {n} 0x{fields[n]:x}, "
                                       f"expected 0x{exp[n]:x}")
                    self.job_seen = fields
                elif fields != self.job_seen:
                    self.error(f"cycle {c}: job fields changed while offered")
                if run.get("abort_req") is not None and c >= run["abort_req"]:
                    self.error(f"cycle {c}: job still offered after the abort request in cycle "
                               f"{run['abort_req']} (withdrawn in the request cycle)")
                elif cur["job_ready"]:
                    run["accepted"] = c
                    run["res_at"] = c + int(self.rng.integers(*self.RES_DELAY))
        elif run is not None and run["offer"] is not None and run["accepted"] is None \
                and not run.get("abort_pending"):
            self.error(f"cycle {c}: job_valid_o dropped before the engine took it")
        # a host abort before the engine took the job ends it in the queue
        if run is not None and run.get("abort_req") is not None and run["accepted"] is None \
                and run["res"] is None:
            res = self.zero_res()
            res["status"] = jm.ST_ABORT
            res["start_sidx"] = jm.decode_job(run["words"])["start_sidx"]  # START as written
            run["res"] = res
            run["res_cycle"] = run["abort_req"]
            run["q_abort"] = True
            self.rec_exp = (run["entry"], jm.record(run["words"], res, None),
                            run["abort_req"] + 5)
            self.cov("cp_jobq_abort_in_queue")
            if run["offer"] is None:
                self.cov("cp_jobq_abort_read_out")
        if run is not None and run["offer"] is not None and run["accepted"] is None:
            self.nx["job_ready"] = int(self.rng.random() < self.JOB_RDY_PROB)

        # abort
        if abort:
            if run is None or run["res"] is not None:
                self.error(f"cycle {c}: abort_o with no job awaiting its result")
            elif not run["abort_seen"]:
                run["abort_seen"] = True
                if run["accepted"] is not None:
                    run["res_at"] = min(run["res_at"], c + int(self.rng.integers(1, 6)))
        # An abort during the read-out or the offer reaches the engine once it has the job
        # (the chapter: the job is handed to the engine first and aborted there).
        if run is not None and run["abort_req"] and run["res"] is None and not abort \
                and run["accepted"] is not None \
                and max(run["abort_req"], run["accepted"]) + 4 < c and not run.get("abort_late"):
            run["abort_late"] = True
            self.error(f"cycle {c}: abort of entry {run['entry']} requested in cycle "
                       f"{run['abort_req']}, abort_o still low (start {run['start']}, offer "
                       f"{run['offer']}, accepted {run['accepted']})")

        # result
        if cur["res"] is not None and run is not None:
            run["res"] = cur["res"]
            run["res_cycle"] = c
            if jm.wants_handover(run["words"], cur["res"]):
                run["ho_exp"] = jm.ho_request(run["words"], cur["res"])
            else:
                self.expect_record(c)
        if run is not None and run["accepted"] is not None and run["res"] is None \
                and not self.engine_hold and c + 1 >= run["res_at"]:
            st = jm.ST_ABORT if run["abort_seen"] else run["status"]
            self.nx["res"] = self.make_result(st)

        # handover request and answer
        if ho_valid:
            fields = {n: int(getattr(d, f"ho_{n}_o").value) for n in HO_FIELDS}
            if run is None or run.get("ho_exp") is None or run["ho_acc"] is not None:
                self.error(f"cycle {c}: ho_valid_o with no handover due")
            else:
                if run["ho_first"] is None:
                    run["ho_first"] = c
                    lat = c - run["res_cycle"]
                    self.ho_lat = max(getattr(self, "ho_lat", 0), lat)
                    if lat > 4:
                        self.error(f"entry {run['entry']}: handover request {lat} cycles "
                                   f"after the result (budget 4)")
                    for n in HO_FIELDS:
                        if fields[n] != run["ho_exp"][n]:
                            self.error(f"entry {run['entry']} handover field {n} "
                                       f"0x{fields[n]:x}, expected 0x{run['ho_exp'][n]:x}")
                    run["ho_fields"] = fields
                elif fields != run["ho_fields"]:
                    self.error(f"cycle {c}: handover request changed while offered")
                if cur["ho_ready"]:
                    run["ho_acc"] = c
                    if cur["hrsp"] is None:
                        dl = int(self.rng.integers(1, self.HO_RSP_DELAY_MAX + 1))
                        self.ho_pending_rsp = (c + dl, self.new_rsp(fields["job_id"]))
        elif run is not None and run.get("ho_first") is not None and run["ho_acc"] is None:
            self.error(f"cycle {c}: ho_valid_o dropped before it was taken")
        if run is not None and run.get("ho_exp") is not None:
            if run["ho_first"] is None and run["res_cycle"] + 4 < c:
                self.error(f"entry {run['entry']}: no handover request within 4 cycles")
                run["ho_first"] = -1
        if cur["hrsp"] is not None and run is not None:
            run["ho_rsp"] = cur["hrsp"]
            self.expect_record(c)
        if self.ho_pending_rsp is not None and self.ho_pending_rsp[0] == c + 1:
            self.nx["hrsp"] = self.ho_pending_rsp[1]
            self.ho_pending_rsp = None
        if run is not None and run.get("ho_exp") is not None and run["ho_acc"] is None:
            rdy = int(self.rng.random() < self.HO_RDY_PROB)
            self.nx["ho_ready"] = rdy
            if rdy and run["ho_first"] is not None and self.rng.random() < 0.3:
                # the answer in the acceptance cycle
                self.nx["hrsp"] = self.new_rsp(run["ho_exp"]["job_id"])

        # record beats and events
        self.check_record(c, rec_valid, rec_last, done_evt, err_evt)

    def check_pending(self, c):
        """pending_o against the model's pending set of this cycle (after this cycle's start),
        a difference allowed only within PEND_TOL cycles of a change of that set."""
        if not hasattr(self.dut, "pending_o"):
            if not self.cover.get("no_pending_port"):
                self.cov("no_pending_port")
                self.error("the bench has no pending_o: the PENDING output cannot be checked")
            return
        got = int(self.dut.pending_o.value)
        exp = bool(self.model.pending())
        if exp != self.pend_prev or self.pend_guard:
            self.pend_changes.append(c)
        self.pend_prev = exp
        if exp and got:
            self.cov("pending_high")
            if self.run is None:
                self.cov("pending_high_idle")
            else:
                self.cov("pending_high_running")
        if got != int(exp):
            self.pend_mm.append((c, got, int(exp)))
        keep = []
        for m, g, e in self.pend_mm:
            if c < m + PEND_TOL:
                keep.append((m, g, e))
            elif not any(m - PEND_TOL <= x <= m + PEND_TOL for x in self.pend_changes):
                self.cov("pending_mismatch")
                self.error(f"cycle {m}: pending_o {g}, expected {e} (pending entries "
                           f"{self.model.pending()}, running "
                           f"{None if self.run is None else self.run['entry']})")
        self.pend_mm = keep
        self.pend_changes = [x for x in self.pend_changes if x >= c - 2 * PEND_TOL - 1]

    def new_rsp(self, job_id):
        return dict(ok=int(self.rng.random() < self.HO_OK_PROB),
                    chan=int(self.rng.integers(0, self.NCH)),
                    gen=int(self.rng.integers(0, 16)), job_id=job_id)

    def on_start(self, c):
        if self.run is not None:
            self.error(f"cycle {c}: a job started while entry {self.run['entry']} ran")
        pend = [e for e in self.model.pending() if self.sub_cycle.get(e, c) < c]
        if not pend:
            self.error(f"cycle {c}: a job started with no entry pending")
            self.run = dict(entry=-1, words=[0] * 15, start=c, offer=None, accepted=None,
                            res=None, abort_seen=False, abort_req=None, status=0,
                            ho_acc=None, ho_first=None, finished=False)
            return
        best = self.model.best(pend)
        for e in pend:
            if e != best:
                if self.model.ent[e].seq < self.model.ent[best].seq:
                    self.cov("cp_jobq_priority_order")
                elif self.model.ent[e].prio == self.model.ent[best].prio:
                    self.cov("cp_jobq_age_order")
        if self.dut.quiesce_i.value:
            self.error(f"cycle {c}: a job started while quiesce_i is high")
        self.model.start(best)
        self.started.append(best)
        words = list(self.model.ent[best].words)
        self.run = dict(entry=best, words=words, start=c, offer=None, accepted=None, res=None,
                        res_at=None, abort_seen=False, abort_req=None,
                        status=self.status_plan.pop(0) if self.status_plan
                        else self.pick_status(),
                        ho_exp=None, ho_first=None, ho_acc=None, ho_rsp=None,
                        finished=False)

    def expect_record(self, c):
        run = self.run
        beats = jm.record(run["words"], run["res"], run.get("ho_rsp"))
        self.rec_exp = (run["entry"], beats, c + 1)

    def check_record(self, c, rec_valid, rec_last, done_evt, err_evt):
        exp = self.rec_exp
        if rec_valid:
            if exp is None:
                self.error(f"cycle {c}: record beat with no record due")
                return
            k = len(self.rec_beats)
            if k == 0 and c != exp[2]:
                self.cov("rec_late")
                self.error(f"entry {exp[0]}: first record beat in cycle {c}, expected {exp[2]}")
            if k > 0 and c != self.rec_last_cycle + 1:
                self.error(f"entry {exp[0]}: record beats not consecutive")
            self.rec_last_cycle = c
            data = int(self.dut.rec_data_o.value)
            nb = len(exp[1])
            if k < nb and data != exp[1][k]:
                self.error(f"entry {exp[0]} record beat {k}: 0x{data:032x}, expected "
                           f"0x{exp[1][k]:032x}")
            if k >= nb:
                self.error(f"entry {exp[0]}: record beat {k} beyond its {nb} beats")
            if k == 6 and exp[1][6] >> 113 == jm.SRCH_STALL_MAX:
                self.cov("cp_jobq_stall_saturated")
            if rec_last != int(k == nb - 1):
                self.error(f"entry {exp[0]} record beat {k}: last = {rec_last}")
            self.rec_beats.append(data)
        elif exp is not None and self.rec_beats:
            self.error(f"entry {exp[0]}: record stopped after {len(self.rec_beats)} beats")
            self.rec_beats = []
        fin = rec_valid and rec_last
        st = jm.record_status(exp[1]) if exp is not None else 0
        if done_evt != int(bool(fin)):
            self.error(f"cycle {c}: job_done_evt_o {done_evt}, record last beat {int(fin)}")
        exp_err = int(bool(fin) and st >= 4)
        if err_evt != exp_err:
            self.error(f"cycle {c}: job_err_evt_o {err_evt}, expected {exp_err} (STATUS {st})")
        if fin:
            self.cov(f"status_{st}")
            if st == jm.ST_HO:
                self.cov("cp_handover_ok")
            if st == jm.ST_HO_FAIL:
                self.cov("cp_handover_no_free")
            self.model.done(exp[0], st)
            self.records.append((exp[0], st))
            self.run = None
            self.rec_exp = None
            self.rec_beats = []

    # ---------------------------------------------------------------- host side
    async def wr(self, addr, data, wstrb=0xF, exp_err=0):
        # a submit (CTRL with VALID) or a cancel changes the pending set at its register
        # answer: pending_o is judged against the model only PEND_TOL cycles after it
        guard = (addr == jm.GLB_BASE + jm.GLB_CANCEL
                 or (jm.DESC_BASE <= addr < jm.GLB_BASE and addr % jm.DESC_STRIDE == 0
                     and data & 1 and wstrb & 1))
        self.pend_guard += int(guard)
        try:
            err = await self.reg.write(addr, data, wstrb)
        finally:
            self.pend_guard -= int(guard)
        if err != exp_err:
            self.error(f"register write 0x{addr:05x}: err {err}, expected {exp_err}")
        return err

    async def rd(self, addr, exp_err=0):
        v, err = await self.reg.read(addr)
        if err != exp_err:
            self.error(f"register read 0x{addr:05x}: err {err}, expected {exp_err}")
        return v

    def rand_words(self, prio=None, ho_en=None):
        rng = self.rng
        w = [int(rng.integers(0, 1 << 32)) for _ in range(15)]
        if rng.random() < 0.25:
            w[10], w[11] = MASK32, MASK32
        if prio is None:
            prio = int(rng.integers(0, 8))
        if ho_en is None:
            ho_en = int(rng.random() < 0.7)
        jid = self.job_id_next & 0xFF
        self.job_id_next += 1
        w[0] = jm.ctrl_word(0, prio, ho_en, int(rng.integers(0, 2)), int(rng.integers(0, 2)),
                            int(rng.integers(0, 4)), int(rng.integers(0, 4)),
                            int(rng.integers(0, 8)), int(rng.integers(0, 4)), jid) \
            | (int(rng.integers(0, 256)) << 24)
        return w

    async def write_desc(self, e, words):
        """Words 1 .. 14 and CTRL without VALID, then CTRL with VALID (the submit)."""
        for i in list(range(1, 15)) + [0]:
            exp = self.model.write(e, i, words[i])
            await self.wr(jm.desc_addr(e, i), words[i], exp_err=exp)

    async def submit(self, e, words=None, **kw):
        if words is None:
            words = self.rand_words(**kw)
        await self.write_desc(e, words)
        idle = (self.run is None and not self.model.pending() and not self.model.hold
                and not int(self.dut.quiesce_i.value) and not int(self.dut.busy_o.value))
        exp = self.model.write(e, 0, words[0] | 1)
        await self.wr(jm.desc_addr(e, 0), words[0] | 1, exp_err=exp)
        if not exp:
            # the register answer's cycle (the BFM's numbering: the falling edge inside it)
            self.sub_cycle[e] = self.cycle
            if idle:
                self.idle_sub = (e, self.cycle)
        return words

    def free_entries(self):
        return [i for i, x in enumerate(self.model.ent) if x.state in (jm.EMPTY, jm.DONE)]

    async def wait_cycles(self, n):
        for _ in range(n):
            await RisingEdge(self.dut.clk_i)

    async def wait_idle(self, limit=20000):
        """Until nothing is pending or running (HOLD and quiesce off)."""
        for _ in range(limit):
            await RisingEdge(self.dut.clk_i)
            if self.run is None and not self.model.pending() and not int(self.dut.busy_o.value):
                return
        self.error("queue not idle in time")

    async def check_globals(self):
        m = self.model
        pend = await self.rd(jm.GLB_BASE + jm.GLB_PENDING)
        if pend != m.pending_mask():
            self.error(f"JQ_PENDING 0x{pend:x}, expected 0x{m.pending_mask():x}")
        for off, name in ((jm.GLB_SUBMITTED, "submitted"), (jm.GLB_STARTED, "started"),
                          (jm.GLB_FINISHED, "finished"), (jm.GLB_CANCELLED, "cancelled"),
                          (jm.GLB_REFUSED, "refused"), (jm.GLB_HO_OK, "ho_ok"),
                          (jm.GLB_HO_FAIL, "ho_fail")):
            v = await self.rd(jm.GLB_BASE + off)
            if v != m.cnt[name] & MASK32:
                self.error(f"counter {name} {v}, expected {m.cnt[name]}")

    async def check_states(self):
        for e in range(self.D):
            v = await self.rd(jm.desc_addr(e, 15))
            exp = self.model.read(e, 15)
            if v & 0xF3 != exp:
                self.error(f"entry {e} STATUS word 0x{v:x}, expected 0x{exp:x}")

    # ---------------------------------------------------------------- run
    async def reset_dut(self, cycles=5):
        """Reset under traffic: rst_ni low for some cycles, the model and BFM reset."""
        await FallingEdge(self.dut.clk_i)
        r = self.run
        if r is None:
            phase = "idle"
        elif r["offer"] is None:
            phase = "read-out"
        elif r["accepted"] is None:
            phase = "offered"
        elif r["res"] is None:
            phase = "engine"
        elif r.get("ho_exp") is not None and r.get("ho_rsp") is None:
            phase = "handover"
        else:
            phase = "record"
        self.cov(f"reset_in_{phase}")
        self.in_reset = True
        self.dut.rst_ni.value = 0
        for _ in range(cycles):
            await FallingEdge(self.dut.clk_i)
        self.model.reset()
        self.bfm_reset()
        self.sub_cycle = {}
        self.dut.rst_ni.value = 1
        self.in_reset = False
        await self.wait_cycles(RAM_CLEAR_WAIT)

    async def body(self):
        cocotb.start_soon(self.bfm())
        await self.wait_cycles(RAM_CLEAR_WAIT)
        info = await self.rd(jm.GLB_BASE + jm.GLB_INFO)
        if info & 0xFF != self.D:
            self.error(f"JQ_INFO {info}, expected JQ_DEPTH {self.D}")
        await self.scenario()
        await self.wait_cycles(20)
        if not self.records or self.run is not None or self.rec_exp is not None:
            self.error(f"end of test: {len(self.records)} records, a job still running or a "
                       f"record outstanding ({self.run is not None}, {self.rec_exp is not None})")
        self.logger.info(f"JOBQ {type(self).__name__} {self.cfg_name}: {len(self.records)} "
                         f"records, starts {len(self.started)}, submit answer to job offer "
                         f"(idle queue) {sorted(self.sub_to_offer)} cycles, busy_o rise to job "
                         f"offer "
                         f"{sorted(self.busy_to_offer)}, result to handover request at most "
                         f"{getattr(self, 'ho_lat', None)}, cover {self.cover}")

    async def scenario(self):
        """Test stimulus (subclass hook)."""
