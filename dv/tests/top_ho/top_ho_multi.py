"""Top level, composite multi-satellite signal, several acquisition jobs handed over to several
channels that all track (both configurations).

RF port 0 (decimation 20, 4.092 Msps) carries a composite signal of the reference model:
PRN 5, PRN 12 and PRN 21, each with its own code phase, Doppler (+D, -D, 0 with D = 8 kHz on
the smallest configuration, 2 kHz on the main one, see top_ho_case.py), C/N0 and data bits,
a weak PRN 3 and noise. Channel 1 is claimed by the host. Three jobs with HO_EN, VERIFY_EN
and template 1 (entries 1 .. 3, one per PRN, equal priority, 128 cells around the satellite's
code phase at start sample 200, one code group of 128 taps) are submitted back to back once
the writer has passed band sample 2450, so they wait in the job queue and run one after the
other on buffered samples.

Checked against the models: each job's acquisition-model result is STATUS 2 with handover
start values (a stimulus that no longer gives that fails); the jobs run in submission order
(equal priority: age), one handover answer each, and the channel model applied in that
order gives each its channel (lowest FREE: 0, 2, 3) and generation; each ring-1 record is
bit-exact to the model's record with STATUS 3 and that channel (CYC_BUSY must be BLOCKS x N;
CYC_JOB, a per-job counter the host cannot read after the next job has started, is taken from
the record and checked to lie between CYC_BUSY and the job's cycles seen in the hierarchy);
each new channel's STATUS (hardware owner, RUN, GEN) and active configuration through the
window; FREE_MASK, HO_COUNT, JQ_HO_OK; and every ring-0 record of the three channels
bit-exact against dv/acg_model/top.py from its first record on. Measured (line TOP_HO_MEAS):
each handover's engine result to first prompt accumulation of its channel, against one epoch
plus 200 cycles.
"""

from dataclasses import replace

import pyuvm

from acg_env import top_trk_stim as stim
from acg_env.acq_stim import ca_job, fw_of, rq_for
from acg_env.top_ho_env import (ACCUM_LAT, ACQ_SRCH_STALL, JQ_GLB, desc_words,
                                template_writes)
from acg_env.top_trk_env import R_DROP, RING0
from acg_model import acq as am
from acg_model import chan as chm
from acg_model import codes
from acg_model import jobq as jm
from acg_model import signal as sg
from acg_model import top as tm
from acg_model import trk as trkm
from top_ho.top_ho_case import CORE_PER_BAND, DSTEP_CFG, PRN_TPL, START, TPL, TopHoCase

# (PRN, code phase at band sample 0 in chips, Doppler in units of D, C/N0 dB-Hz)
SATS = [(5, 600.0, 1, 60.0), (12, 700.2, -1, 60.0), (21, 640.3, 0, 58.0)]
CLAIMED = 1
JOB_ID0 = 0x61
N_BAND_MULTI = 4000
SUBMIT_AT = 2450


@pyuvm.test()
class TopHoMulti(TopHoCase):
    SEED = 7104
    WATCHDOG_CYCLES = 600000

    def build_plan(self):
        cfg = self.cfg
        dstep = DSTEP_CFG[self.cfg_name]
        self.port = port = stim.make_port(self.cfg_name, cfg, 0, 20, seed=3)
        fs = port.fs
        self.sats = []
        for k, (prn, cp, dk, cn0) in enumerate(SATS):
            s = sg.gps_l1ca(prn, code_phase=cp, doppler_hz=dk * dstep, cn0_dbhz=cn0)
            self.sats.append(stim.with_bits(s, 132, 64, seed=7 + k))
        weak = sg.gps_l1ca(3, code_phase=37.7, doppler_hz=3000.0, cn0_dbhz=48)
        self.sig, self.si, self.sq = stim.rf_stream(port, self.sats + [weak], N_BAND_MULTI,
                                                    cfg, seed=11)
        self.jobs = []
        for k, (prn, _, _, _) in enumerate(SATS):
            al = tm.aligned_start(self.sats[k], port, cfg["fe_taps_per_phase"], START, 33,
                                  codes.CA_LEN)
            chip = al["cp_idx"] + al["cp_frac"] / 2 ** 32
            job = ca_job(prn, fs, job_id=JOB_ID0 + k, log2_spc=1,
                         group=(128 // cfg["acq_taps"]).bit_length() - 1,
                         phase_start=(int(chip * 2) - 40) % (2 * codes.CA_LEN),
                         phase_count=128, dop_step=fw_of(dstep, fs),
                         coh=256 // cfg["acq_taps"], noncoh=2, det_thr=3 * 256,
                         conf_thr=3 * 256, verify_en=1, start_sidx=START)
            job.rq_shift = rq_for(cfg, job)
            self.jobs.append(job)
        self.words = [desc_words(j, prio=3, ho_en=1, tpl=TPL) for j in self.jobs]
        eps = int(round(33 * fs / sg.CHIP_L1))
        self.tpl_ch = stim.l1ca_channel(2, 0, port, cfg, self.sats[0], PRN_TPL, START)
        code_t = replace(self.tpl_ch.lane.code, l1_init=0x2AA, l2_init=0x155)
        self.tpl_lane = replace(self.tpl_ch.lane, code=code_t, epoch_samples=eps)
        self.prof = stim.profile(fs, 33 / sg.CHIP_L1)
        self.plist = [self.prof] * trkm.nprof(cfg["num_chan"])

    def models(self):
        band = am.BandSamples(self.si, self.sq, self.cfg["smp_bits"])
        out = []
        for k, job in enumerate(self.jobs):
            res = am.AcqModel(self.cfg).run_job(job, band)
            if res.status != am.ST_CONFIRMED or res.handover is None:
                raise AssertionError(f"model: STATUS {res.status} for the job of PRN "
                                     f"{SATS[k][0]} (the stimulus is made for 2)")
            ho = res.handover
            w_lo = (ho.sv + res.verify_samples + 7) // 8 * 8
            starts = ho.period_starts(len(self.si))
            before = [s for s in starts if s[0] < w_lo]
            if not before:
                raise AssertionError(f"model: no code-period start of PRN {SATS[k][0]} below "
                                     f"{w_lo}")
            allowed = [s for s in starts if s[0] >= before[-1][0]]
            self.logger.info(f"model PRN {SATS[k][0]}: STATUS 2, best {res.best}, BLOCKS "
                             f"{res.blocks}, period starts {allowed[:3]}")
            out.append((res, allowed))
        return out

    async def body(self):
        self.require_tracking()
        self.require_acq()
        cfg = self.cfg
        self.build_plan()
        mods = self.models()
        await self.wr(tm.IRQ_ENABLE, 0xFFFF_00F1)
        await self.start_ring0()
        await self.start_ring1()
        await self.wr_list(tm.profile_writes(0, self.prof))
        cm = chm.ChanModel(cfg)
        for a, v in template_writes(TPL, self.tpl_lane, self.tpl_ch.trk, cfg["num_fingers"]):
            await self.wr(a, v)
            cm.templates[TPL] = chm.bank_write(cm.templates[TPL], a & 0xFF, v)
        await self.wr(tm.chan_addr(CLAIMED, tm.CH_CMD), tm.CMD_CLAIM)
        cm.cmd(CLAIMED, chm.CMD_CLAIM)
        enable = await self.program_port(self.port)
        await self.clear_counters()
        await self.wr(*enable)
        t_en = self.ho_probe.cycle
        self.send(0, self.sig)
        await self.ho_probe.wait_cycle(t_en + SUBMIT_AT * CORE_PER_BAND)
        for k, w in enumerate(self.words):
            await self.submit_job(1 + k, w)
        for k in range(len(self.jobs)):
            st = await self.wait_job_done(1 + k)
            if st is not None and (st >> 4) & 0xF != jm.ST_HO:
                self.error(f"descriptor {1 + k} STATUS word 0x{st:08x}: last STATUS "
                           f"{(st >> 4) & 0xF}, 3 expected")
        await self.wait_dma_idle()
        srch_stall_last = await self.rd(ACQ_SRCH_STALL)
        recs, wr1 = await self.read_ring1()
        pr = self.ho_probe
        rsp = pr.ho_rsp_job
        if len(recs) != len(self.jobs) or len(rsp) != len(self.jobs):
            raise AssertionError(f"ring 1: {len(recs)} records, {len(rsp)} handover answers; "
                                 f"{len(self.jobs)} each expected")
        if [j for *_, j in rsp] != [j.job_id for j in self.jobs]:
            self.error(f"handover answers in job order {[hex(j) for *_, j in rsp]}, expected "
                       f"the submission order")
        if len(pr.res_cycles) != len(self.jobs):
            self.error(f"engine results at {pr.res_cycles}, {len(self.jobs)} expected")
        N = cfg["acq_taps"]
        exp = {}
        chans = []
        lat_txt = []
        for k, (job, (res, allowed)) in enumerate(zip(self.jobs, mods)):
            got = recs[k]
            ho_sidx = got[6] & ((1 << 48) - 1)
            ho_cp = got[7] >> 96
            if (ho_sidx, ho_cp) not in allowed:
                self.error(f"record {k}: HO_SIDX {ho_sidx} / HO_CP_FRAC 0x{ho_cp:08x} not an "
                           f"allowed code-period start {allowed[:3]}")
            rdict = dict(status=am.ST_CONFIRMED, ho_valid=1, ho_sidx=ho_sidx, ho_cp_frac=ho_cp,
                         ho_fw=res.ho_fw, ho_step=res.ho_step, ho_mem_slot=res.ho_mem_slot,
                         ho_l2_init=res.ho_l2_init, ho_l2_out=res.ho_l2_out)
            req = jm.ho_request(self.words[k], rdict)
            ok, c_exp, g_exp = cm.handover(req)
            if not ok:
                raise AssertionError("channel model: no free channel")
            _, ok_g, c_g, g_g, _ = rsp[k]
            if (ok_g, c_g, g_g) != (1, c_exp, g_exp):
                self.error(f"job 0x{job.job_id:02x}: handover answer ok {ok_g} chan {c_g} GEN "
                           f"{g_g}, expected chan {c_exp} GEN {g_exp}")
            cyc_busy = got[7] & 0xFFFF_FFFF
            cyc_job = (got[7] >> 32) & 0xFFFF_FFFF
            if cyc_busy != res.blocks * N:
                self.error(f"record {k}: CYC_BUSY {cyc_busy}, BLOCKS x N = {res.blocks * N}")
            t_lo = pr.res_cycles[k - 1] if k and len(pr.res_cycles) > k else 0
            t_hi = pr.res_cycles[k] if len(pr.res_cycles) > k else 0
            if not cyc_busy <= cyc_job <= t_hi - t_lo:
                self.error(f"record {k}: CYC_JOB {cyc_job} outside [CYC_BUSY {cyc_busy}, "
                           f"{t_hi - t_lo} cycles since the previous result]")
            # SRCH_STALL depends on timing: the record's own field, and the last job's equal
            # to ACQ_SRCH_STALL (saturated)
            srch = got[6] >> 113
            if k == len(self.jobs) - 1 and srch != min(srch_stall_last, am.SRCH_STALL_MAX):
                self.error(f"record {k}: SRCH_STALL {srch}, ACQ_SRCH_STALL {srch_stall_last}")
            exp_rec = am.result_record(replace(res, status=jm.ST_HO), job.job_id,
                                       cyc_busy=cyc_busy, cyc_job=cyc_job, ho_chan=c_exp,
                                       ho_gen=g_exp, ho_valid=1, ho_sidx=ho_sidx,
                                       ho_cp_frac=ho_cp, srch_stall=srch)
            if len(got) != len(exp_rec):
                self.error(f"record {k}: {len(got)} beats, expected {len(exp_rec)}")
            for b in range(min(len(got), len(exp_rec))):
                if got[b] != exp_rec[b]:
                    self.error(f"record {k} beat {b}: 0x{got[b]:032x}, expected "
                               f"0x{exp_rec[b]:032x}")
            code = replace(self.tpl_lane.code, **{f: req[f] for f in (
                "code_src", "boc_en", "mem_slot", "code_len", "l1_fb", "l1_out", "l1_init",
                "l1_short", "l2_fb", "l2_out", "l2_init", "l2_short")})
            lane = replace(self.tpl_lane, code=code, band=req["band"])
            ch = tm.ChanSetup(chan=c_exp, lane=lane, trk=self.tpl_ch.trk.copy(),
                              next_sidx=ho_sidx, cp_frac=ho_cp, cp_idx=0, sec_idx=0, ep_chip=0,
                              car_phase=0, car_fw=res.ho_fw, code_step=res.ho_step, gen=g_exp)
            exp[c_exp] = tm.ChannelModel(ch, self.hw, self.plist, cfg["num_chan"]).run(
                self.si, self.sq)
            if len(exp[c_exp]) < 8:
                raise AssertionError(f"model: {len(exp[c_exp])} epochs of channel {c_exp}")
            chans.append((c_exp, g_exp, lane))
            fw = pr.first_word.get(c_exp)
            if fw is None or t_hi == 0:
                self.error(f"no first lane word of channel {c_exp} seen")
                continue
            lat = fw[0] + ACCUM_LAT - t_hi
            target = lane.epoch_samples * CORE_PER_BAND + 200
            lat_txt.append(f"PRN {SATS[k][0]} -> channel {c_exp}: {lat}")
            if lat > target or lat <= 0:
                self.error(f"channel {c_exp}: engine result to first prompt accumulation {lat} "
                           f"cycles, target 0 < latency <= {target}")
        for c, g, _ in chans:
            await self.check_ho_channel(cm, c, g)
        await self.drain_driver(40)
        for c, _, _ in chans:
            await self.wait_epoch_cnt(c, len(exp[c]) - 2)
        await self.wait_dma_idle()
        self.check_sent(0, self.sig)
        got0, wr0 = await self.read_ring0()
        nxt = self.check_records(exp, got0, stim.min_records(exp, 2))
        for c, _, _ in chans:
            await self.check_chan_counts(c, nxt[c], exp[c])
        for a, want, name in ((chm.GLOBAL_BASE + chm.G_HO_COUNT, 3, "HO_COUNT"),
                              (chm.GLOBAL_BASE + chm.G_HO_FAIL, 0, "HO_FAIL"),
                              (JQ_GLB + jm.GLB_HO_OK, 3, "JQ_HO_OK"),
                              (JQ_GLB + jm.GLB_FINISHED, 3, "JQ_FINISHED"),
                              (RING0 + R_DROP, 0, "ring 0 DROP")):
            v = await self.rd(a)
            if v != want:
                self.error(f"{name} = {v}, expected {want}")
        irq = await self.rd(tm.IRQ_STATUS)
        if irq & 0xFFFF_0000:
            self.error(f"error interrupt status 0x{irq:08x}")
        eps = chans[0][2].epoch_samples
        self.logger.info(
            f"TOP_HO_MEAS multi {self.cfg_name}: engine result to first prompt accumulation "
            f"{'; '.join(lat_txt)} core cycles, target one epoch ({eps} samples) + 200 = "
            f"{eps * CORE_PER_BAND + 200}; records bit-exact "
            f"{', '.join(f'channel {c}: {nxt[c]}' for c, _, _ in chans)}; ring-1 WR_IDX "
            f"0x{wr1:x}, ring-0 WR_IDX 0x{wr0:x}")
