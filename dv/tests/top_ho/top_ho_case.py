"""Top level, closed-loop acquisition and hardware handover of a GPS L1 C/A satellite.

RF port 0 (81.84 Msps, front end decimating by 20 to 4.092 Msps) carries a composite signal
of the reference model: PRN 5 (60 dB-Hz, Doppler 8 kHz, 2 kHz on the main configuration, data
bits every four 33-chip epochs), PRN 12 (50 dB-Hz, -8 kHz or -2 kHz, data bits) and PRN 3
(48 dB-Hz, 3 kHz), plus noise. The job is one code group of 128 taps (64 chips at two samples
a chip) over 128 cells, 256-sample coherent intervals, on both configurations. Programmed
through AXI4-Lite: rings 0 and 1, loop profile 0, template 1 (33-chip epochs; its code fields
deliberately those of another PRN, which the handover must replace) and template 0 (another
epoch length, which a wrong template selection would show), channel 1 claimed by the host and
channel 0 started by the host on PRN 12, so the lowest free channel is 2. An acquisition job
over PRN 5 with HO_EN, VERIFY_EN and TPL 1 (start sample 200) is submitted through the job
queue's descriptor window, at the band sample SUBMIT_AT of the test module: top_ho_l1ca once
the writer has passed sample 2450, beyond the job's search and verification data (they end at
2248), so the engine works on buffered samples and the new channel catches up from its start
in the buffer; top_ho_realtime before the stream starts.

Checked against the models: the acquisition model's result is STATUS 2 with the handover start
values (a stimulus that no longer gives that fails); the ring-1 record is bit-exact to the
record of that result with STATUS 3, HO_CHAN and HO_GEN from the channel model's handover
(lowest free channel, generation 1), HO_SIDX / HO_CP_FRAC being the code-period start of the
winner that the formats chapter allows; the handover answer seen on the port; the new
channel's STATUS (hardware owner, RUN, GEN), its active configuration read back through the
window (template with the request's code fields, channel model), FREE_MASK, HO_COUNT,
JQ_HO_OK; every ring-0 record of channel 2 from its first one on, and of channel 0, bit-exact
against dv/acg_model/top.py started from the handover's start values (channel chapter,
Handover: NEXT_SIDX = HO_SIDX, CP_FRAC, CP_IDX 0, EP_CHIP 0, CAR_PHASE 0, CAR_FW = HO_FW,
CODE_STEP = HO_STEP). Measured (line TOP_HO_MEAS): core cycles from the engine's result to the
first prompt accumulation of channel 2 (word entry in the lane, hierarchy probe, plus the
lane's 6 cycles to the accumulator), against one epoch of the channel plus 200 cycles.
"""

from dataclasses import replace


from acg_env import top_trk_stim as stim
from acg_env.acq_stim import ca_job, fw_of, rq_for
from acg_env.top_ho_env import (ACCUM_LAT, ACQ_CYC_BUSY, ACQ_CYC_JOB, ACQ_SRCH_STALL, JQ_GLB,
                                RING1, TopHoTestBase, desc_words, template_writes)
from acg_env.top_trk_env import R_DROP, RING0
from acg_model import acq as am
from acg_model import chan as chm
from acg_model import codes
from acg_model import jobq as jm
from acg_model import signal as sg
from acg_model import top as tm
from acg_model import trk as trkm

PRN = 5
PRN_OTHER = 12
PRN_TPL = 9  # code fields of template 1 (replaced by the handover)
HOST_CHAN = 0
CLAIMED = 1
TPL = 1
JOB_ID = 0x5A
ENTRY = 1
START = 200  # job start sample
# Satellite Doppler and bin step: the bins' span (acq_bins x step) must stay within one over a
# block's duration, or bins one such span apart alias: 4 x 8 kHz on the smallest
# configuration's 64-sample blocks (31.3 us), 8 x 2 kHz on the main configuration's
# 128-sample blocks (62.6 us).
DSTEP_CFG = {"small": 8000.0, "main": 2000.0}
N_BAND = {"small": 3400, "main": 3400}
CORE_PER_BAND = 100  # 409.2 MHz core over 4.092 Msps


class TopHoCase(TopHoTestBase):
    """The handover case; the test modules set SEED and SUBMIT_AT."""

    SEED = 7101
    WATCHDOG_CYCLES = 400000
    # band sample at which the job is submitted (None: before the stream starts)
    SUBMIT_AT = 2450
    # band samples of the RF stream (None: N_BAND of the configuration)
    N_BAND_RUN = None
    RING = tm.RingSetup(base=0x1_2340_0000, size_log2=16, burst_len=16, burst_tmo=3000,
                        irq_count=2, irq_tmo=4000)

    def build_plan(self):
        cfg = self.cfg
        dstep = DSTEP_CFG[self.cfg_name]
        self.port = port = stim.make_port(self.cfg_name, cfg, 0, 20, seed=3)
        fs = port.fs
        # PRN 5's code period starts near band sample 1695: inside the verification data's
        # reach (the job's search and verification data end at 2248), so the engine has a
        # code-period start to hand over.
        self.sat = stim.with_bits(sg.gps_l1ca(PRN, code_phase=600.0, doppler_hz=dstep,
                                              cn0_dbhz=60), 132, 64, seed=7)
        self.other = stim.with_bits(sg.gps_l1ca(PRN_OTHER, code_phase=700.2,
                                                doppler_hz=-dstep, cn0_dbhz=50), 132, 64,
                                    seed=8)
        weak = sg.gps_l1ca(3, code_phase=37.7, doppler_hz=3000.0, cn0_dbhz=48)
        self.sig, self.si, self.sq = stim.rf_stream(port, [self.sat, self.other, weak],
                                                    self.N_BAND_RUN or N_BAND[self.cfg_name],
                                                    cfg, seed=11)
        # the job: 128 cells around the satellite's phase at the start sample, one code group
        # of 128 taps (sections of acq_taps taps grouped) and a coherent interval of 256
        # samples (128 chips) on both configurations
        al = tm.aligned_start(self.sat, port, cfg["fe_taps_per_phase"], START, 33,
                              codes.CA_LEN)
        chip = al["cp_idx"] + al["cp_frac"] / 2 ** 32
        job = ca_job(PRN, fs, job_id=JOB_ID, log2_spc=1,
                     group=(128 // cfg["acq_taps"]).bit_length() - 1,
                     phase_start=(int(chip * 2) - 40) % (2 * codes.CA_LEN), phase_count=128,
                     dop_step=fw_of(dstep, fs), coh=256 // cfg["acq_taps"], noncoh=2,
                     det_thr=3 * 256,
                     conf_thr=3 * 256, verify_en=1, start_sidx=START)
        job.rq_shift = rq_for(cfg, job)
        self.job = job
        self.words = desc_words(job, prio=3, ho_en=1, tpl=TPL)
        # templates: 1 = the tracking configuration with another PRN's code fields,
        # 0 = 93-chip epochs (a wrong selection changes every record)
        eps = int(round(33 * fs / sg.CHIP_L1))
        self.tpl_ch = stim.l1ca_channel(2, 0, port, cfg, self.sat, PRN_TPL, START)
        code_t = replace(self.tpl_ch.lane.code, l1_init=0x2AA, l2_init=0x155)
        self.tpl_lane = replace(self.tpl_ch.lane, code=code_t, epoch_samples=eps)
        self.tpl0_lane = replace(self.tpl_lane, code=replace(code_t, epoch_chips=93),
                                 epoch_samples=int(round(93 * fs / sg.CHIP_L1)))
        self.prof = stim.profile(fs, 33 / sg.CHIP_L1)
        self.plist = [self.prof] * trkm.nprof(cfg["num_chan"])
        # the host channel on PRN 12
        self.ch0 = stim.l1ca_channel(HOST_CHAN, 0, port, cfg, self.other, PRN_OTHER, 100)

    def acq_expected(self):
        """The acquisition model's result; the stimulus must give STATUS 2 with a code-period
        start of the winner that the engine can hand over."""
        band = am.BandSamples(self.si, self.sq, self.cfg["smp_bits"])
        res = am.AcqModel(self.cfg).run_job(self.job, band)
        if res.status != am.ST_CONFIRMED or res.handover is None:
            raise AssertionError(f"model: STATUS {res.status} for the handover job (the "
                                 f"stimulus is made for 2)")
        ho = res.handover
        w_lo = (ho.sv + res.verify_samples + 7) // 8 * 8
        starts = ho.period_starts(len(self.si))
        before = [s for s in starts if s[0] < w_lo]
        if not before:
            raise AssertionError(f"model: no code-period start of PRN {PRN} below {w_lo}: the "
                                 f"engine would have no start values to hand over")
        # allowed (HO_SIDX, HO_CP_FRAC): the latest start below W_lo or a later one
        self.allowed = [s for s in starts if s[0] >= before[-1][0]]
        self.logger.info(f"model: STATUS 2, best {res.best}, HO_FW 0x{res.ho_fw:08x}, HO_STEP "
                         f"0x{res.ho_step:08x}, SV {ho.sv}, period starts "
                         f"{self.allowed[:3]}")
        return res

    async def body(self):
        self.require_tracking()
        self.require_acq()
        cfg = self.cfg
        self.build_plan()
        res = self.acq_expected()
        exp0 = tm.ChannelModel(self.ch0, self.hw, self.plist, cfg["num_chan"]).run(self.si,
                                                                                 self.sq)
        # ---- programming
        await self.wr(tm.IRQ_ENABLE, 0xFFFF_00F1)
        await self.start_ring0()
        await self.start_ring1()
        await self.wr_list(tm.profile_writes(0, self.prof))
        cm = chm.ChanModel(cfg)
        for t, lane in ((TPL, self.tpl_lane), (0, self.tpl0_lane)):
            for a, v in template_writes(t, lane, self.tpl_ch.trk, cfg["num_fingers"]):
                await self.wr(a, v)
                cm.templates[t] = chm.bank_write(cm.templates[t], a & 0xFF, v)
        await self.wr(tm.chan_addr(CLAIMED, tm.CH_CMD), tm.CMD_CLAIM)
        cm.cmd(CLAIMED, chm.CMD_CLAIM)
        cm.cmd(HOST_CHAN, chm.CMD_CLAIM)
        enable = await self.program_port(self.port)
        await self.start_channel(self.ch0)
        await self.clear_counters()
        if self.SUBMIT_AT is None:
            await self.submit_job(ENTRY, self.words)
        await self.wr(*enable)
        t_en = self.ho_probe.cycle
        self.send(0, self.sig)
        if self.SUBMIT_AT is not None:
            # submit once the writer is well past the job's data (front-end delay included)
            await self.ho_probe.wait_cycle(t_en + self.SUBMIT_AT * CORE_PER_BAND)
            await self.submit_job(ENTRY, self.words)
        # ---- the job, its record and the handover
        st = await self.wait_job_done(ENTRY)
        if st is not None and (st >> 4) & 0xF != jm.ST_HO:
            self.error(f"descriptor {ENTRY} STATUS word 0x{st:08x}: last STATUS "
                       f"{(st >> 4) & 0xF}, 3 expected")
        cyc_busy = await self.rd(ACQ_CYC_BUSY)
        cyc_job = await self.rd(ACQ_CYC_JOB)
        srch_stall = await self.rd(ACQ_SRCH_STALL)
        await self.wait_dma_idle()
        recs, wr1 = await self.read_ring1()
        if len(recs) != 1:
            raise AssertionError(f"ring 1: {len(recs)} records (WR_IDX 0x{wr1:x}), 1 expected")
        got = recs[0]
        ho_sidx = got[6] & ((1 << 48) - 1)
        ho_cp = got[7] >> 96
        if (ho_sidx, ho_cp) not in self.allowed:
            self.error(f"ring 1: HO_SIDX {ho_sidx} / HO_CP_FRAC 0x{ho_cp:08x} is not an allowed "
                       f"code-period start {self.allowed[:3]}")
        rdict = dict(status=am.ST_CONFIRMED, ho_valid=1, ho_sidx=ho_sidx, ho_cp_frac=ho_cp,
                     ho_fw=res.ho_fw, ho_step=res.ho_step, ho_mem_slot=res.ho_mem_slot,
                     ho_l2_init=res.ho_l2_init, ho_l2_out=res.ho_l2_out)
        req = jm.ho_request(self.words, rdict)
        ok, c_exp, g_exp = cm.handover(req)
        if not ok:
            raise AssertionError("channel model: no free channel")
        exp_rec = am.result_record(replace(res, status=jm.ST_HO), JOB_ID, cyc_busy=cyc_busy,
                                   cyc_job=cyc_job, ho_chan=c_exp, ho_gen=g_exp, ho_valid=1,
                                   ho_sidx=ho_sidx, ho_cp_frac=ho_cp, srch_stall=srch_stall)
        if len(got) != len(exp_rec):
            self.error(f"ring 1 record of {len(got)} beats, expected {len(exp_rec)}")
        for k in range(min(len(got), len(exp_rec))):
            if got[k] != exp_rec[k]:
                self.error(f"ring 1 record beat {k}: 0x{got[k]:032x}, expected "
                           f"0x{exp_rec[k]:032x}")
        rsp = self.ho_probe.ho_rsp
        if [(o, c, g) for _, o, c, g in rsp] != [(1, c_exp, g_exp)]:
            self.error(f"handover answers {rsp}, expected one ok for channel {c_exp} GEN "
                       f"{g_exp}")
        # ---- the new channel
        code = replace(self.tpl_lane.code, **{k: req[k] for k in (
            "code_src", "boc_en", "mem_slot", "code_len", "l1_fb", "l1_out", "l1_init",
            "l1_short", "l2_fb", "l2_out", "l2_init", "l2_short")})
        lane = replace(self.tpl_lane, code=code, band=req["band"])
        ch2 = tm.ChanSetup(chan=c_exp, lane=lane, trk=self.tpl_ch.trk.copy(),
                           next_sidx=ho_sidx, cp_frac=ho_cp, cp_idx=0, sec_idx=0, ep_chip=0,
                           car_phase=0, car_fw=res.ho_fw, code_step=res.ho_step, gen=g_exp)
        exp2 = tm.ChannelModel(ch2, self.hw, self.plist, cfg["num_chan"]).run(self.si, self.sq)
        exp = {HOST_CHAN: exp0, c_exp: exp2}
        if len(exp2) < 8:
            raise AssertionError(f"model: {len(exp2)} epochs of the handed-over channel")
        await self.check_ho_channel(cm, c_exp, g_exp)
        await self.drain_driver(40)
        await self.wait_epoch_cnt(c_exp, len(exp2) - 2)
        await self.wait_epoch_cnt(HOST_CHAN, len(exp0) - 2)
        await self.wait_dma_idle()
        self.check_sent(0, self.sig)
        got0, wr0 = await self.read_ring0()
        nxt = self.check_records(exp, got0, stim.min_records(exp, 2))
        await self.check_chan_counts(c_exp, nxt[c_exp], exp2)
        await self.check_chan_counts(HOST_CHAN, nxt[HOST_CHAN], exp0)
        # ---- registers and events
        for a, want, name in ((chm.GLOBAL_BASE + chm.G_HO_COUNT, 1, "HO_COUNT"),
                              (chm.GLOBAL_BASE + chm.G_HO_FAIL, 0, "HO_FAIL"),
                              (JQ_GLB + jm.GLB_HO_OK, 1, "JQ_HO_OK"),
                              (JQ_GLB + jm.GLB_HO_FAIL, 0, "JQ_HO_FAIL"),
                              (JQ_GLB + jm.GLB_FINISHED, 1, "JQ_FINISHED"),
                              (RING0 + R_DROP, 0, "ring 0 DROP"),
                              (RING1 + R_DROP, 0, "ring 1 DROP")):
            v = await self.rd(a)
            if v != want:
                self.error(f"{name} = {v}, expected {want}")
        irq = await self.rd(tm.IRQ_STATUS)
        if irq & 0xFFFF_0000:
            self.error(f"error interrupt status 0x{irq:08x}")
        if not irq & (1 << 0):
            self.error(f"no JOB_DONE event (IRQ_STATUS 0x{irq:08x})")
        # ---- latency
        pr = self.ho_probe
        if len(pr.res_cycles) != 1:
            self.error(f"engine results at core cycles {pr.res_cycles}, one expected")
        fw = pr.first_word.get(c_exp)
        if fw is None or not pr.res_cycles:
            self.error(f"no first lane word of channel {c_exp} seen")
            return
        t_res = pr.res_cycles[0]
        lat = fw[0] + ACCUM_LAT - t_res
        target = lane.epoch_samples * CORE_PER_BAND + 200
        acc = pr.ho_acc_cycles[0] - t_res if pr.ho_acc_cycles else None
        self.logger.info(
            f"TOP_HO_MEAS l1ca {self.cfg_name}: engine result to first prompt accumulation of "
            f"channel {c_exp}: {lat} core cycles (result to handover acceptance {acc}, "
            f"first word in lane {fw[1]} at {fw[0] - t_res}); target one epoch "
            f"({lane.epoch_samples} samples) + 200 = {target}; {nxt[c_exp]} records of "
            f"channel {c_exp} and {nxt[HOST_CHAN]} of channel {HOST_CHAN} bit-exact; HO_SIDX "
            f"{ho_sidx}, ring-1 WR_IDX 0x{wr1:x}, ring-0 WR_IDX 0x{wr0:x}")
        if lat > target:
            self.error(f"handover latency {lat} cycles above the target {target}")
        if lat <= 0:
            self.error(f"first word of channel {c_exp} before the engine's result")

    async def check_ho_channel(self, cm, c, gen):
        st = await self.rd(tm.chan_addr(c, tm.CH_STATUS))
        if st & 3 != chm.OWN_HW or tm.status_state(st) != tm.ST_RUN or tm.status_gen(st) != gen:
            self.error(f"channel {c} after the handover: STATUS 0x{st:08x} (owner hardware, "
                       f"RUN, GEN {gen} expected)")
        free = await self.rd(chm.GLOBAL_BASE + chm.G_FREE_MASK)
        want = sum(1 << k for k in range(self.cfg["num_chan"]) if cm.ch[k].st == chm.FREE)
        if free != want & 0xFFFF_FFFF:
            self.error(f"FREE_MASK0 0x{free:08x}, expected 0x{want:08x}")
        # active configuration through the window (CTRL.RD_ACTIVE)
        await self.wr(tm.chan_addr(c, tm.CH_CTRL), 1)
        bad = 0
        nf = self.cfg["num_fingers"]
        for off in sorted(chm.SHADOW):
            if tm.CH_FINGER + 4 * nf <= off < tm.CH_LOOP_CTRL:
                continue  # fingers beyond num_fingers have no register
            v = await self.rd(tm.chan_addr(c, off))
            e = chm.bank_read(cm.ch[c].active, off)
            if v != e:
                bad += 1
                if bad <= 4:
                    self.error(f"channel {c} active 0x{off:03x}: 0x{v:08x}, expected 0x{e:08x}")
        await self.wr(tm.chan_addr(c, tm.CH_CTRL), 0)
        if bad == 0:
            self.logger.info(f"channel {c}: active configuration = template {TPL} with the "
                             f"request's code fields")
