"""Top level, C/N0 of a tracked GPS L1 C/A channel under a CW tone, with and without a notch:
one satellite (PRN 5, no data bits, 1800 Hz Doppler, 55 dB-Hz) on RF port 0 at 81.84 Msps,
front end decimating by 20 to 4.092 Msps; one channel (dual-LFSR C/A code, 33-chip epochs of
32.3 us, start 150 Hz and 0.1 chip off) with CN0_EN, the C/N0 estimator at M = 20 and K = 1
(one estimate every 20 epochs, CN0_OFS = 10 log10(1 / T)). One stream in three segments:
(1) clean, 40 epochs; (2) a CW tone at +1.3 MHz from the band centre, 30 dB above the in-band
noise power (the noise in the 4.092 MHz channel band), from epoch 40 to the end, and notch 0
forced at the tone's frequency with TRACK by a CMD.APPLY issued when the channel's EPOCH_CNT
reaches 40, 60 epochs; (3) the notch off by a CMD.APPLY at EPOCH_CNT 100, 60 epochs (each
APPLY lands inside the epoch that opens its segment, so the segment's first estimator block is
not whole: three blocks give one estimate after the first). The port step is the generator's
(one noise sigma, 2-bit) or 1.4 sigma (4-bit: about a fifth of the tone's amplitude, as an
AGC would set it).

Checked: every epoch record in ring 0 bit-exact against dv/acg_model/top.py with the band
samples of the front-end model (notch cascade included, the two updates at the APPLY_IDX
samples read back), the channel's EPOCH_CNT and LAST_TAG, no error interrupt; CN0_VALID at
the estimator's update epochs (every M K epochs from the first); per segment the mean of the
block's estimates whose epochs lie wholly inside it, after the first: clean within 4 dB of the
generated 55 dB-Hz, the tone without a notch at least 10 dB below the clean segment (the
interference is there), and the tone with the notch within 3 dB of the clean segment (the
requirement). Prints TOP_INTF_CN0 with every estimate and the three segment means."""

import math

import numpy as np
import pyuvm

from acg_env import top_trk_stim as stim
from acg_env.top_trk_env import TopTrkTestBase
from acg_model import fe as fem
from acg_model import fe_intf as fi
from acg_model import signal as sg
from acg_model import top as tm
from acg_model import trk as trkm

CHAN = 2
PRN = 5
DECIM = 20
EPOCH_CHIPS = 33
T_EPOCH = EPOCH_CHIPS / sg.CHIP_L1
CN0 = 55.0
CN0_M = 20
CN0_LOG2K = 0
BLOCK = CN0_M << CN0_LOG2K  # epochs per estimate
SEG_START = (0, 40, 100)  # first epoch of each segment
N_EPOCHS = 160
TONE_HZ = 1.3e6
TONE_JN_DB = 30.0
SEGMENTS = ("clean", "tone, notch", "tone, no notch")


def intf_profile(fs):
    p = stim.profile(fs, T_EPOCH)
    ofs = int(round(256 * 10 * math.log10(1 / T_EPOCH)))
    p.cn0_cfg = (ofs << 16) | (CN0_LOG2K << 5) | CN0_M
    return p


@pyuvm.test()
class TopIntfCn0(TopTrkTestBase):
    SEED = 7101
    WATCHDOG_CYCLES = 4000000
    RING = tm.RingSetup(base=0x0_5000_0000, size_log2=16, burst_len=16, burst_tmo=2000,
                        irq_count=4, irq_tmo=3000)

    def plan(self):
        cfg = self.cfg
        port = stim.make_port(self.cfg_name, cfg, 0, DECIM, seed=3)
        sat = sg.gps_l1ca(PRN, data_symbols=0, code_phase=211.4, doppler_hz=1800.0,
                          cn0_dbhz=CN0)
        sidx = 100
        ch = stim.l1ca_channel(CHAN, 0, port, cfg, sat, PRN, sidx, epoch_chips=EPOCH_CHIPS)
        ch.trk.cn0_en = 1
        eps = ch.lane.epoch_samples
        # the tone starts with the band sample that opens segment 2 (epochs of eps band
        # samples from sidx)
        self.tone_sidx = sidx + SEG_START[1] * eps
        tone = sg.Tone(TONE_HZ, TONE_JN_DB, phase=0.4, band_hz=port.fs,
                       start=self.tone_sidx * DECIM)
        P = cfg["fe_taps_per_phase"]
        n_band = sidx + (N_EPOCHS + 1) * eps + 24
        n = (n_band + 8) * DECIM + P * DECIM
        step = 1.4 if cfg["smp_bits"] == 4 else None
        sig = sg.composite([sat], n, bits=cfg["smp_bits"], seed=11, step=step,
                           interference=[tone])
        return port, ch, sig

    def band(self, port, sig, updates):
        """Band-buffer samples of the stream: the front-end model with the notch cascade and
        the applied updates [(n0, FeDynamic)], complete words only."""
        cfg = self.cfg
        res = fem.FeModel(cfg["fe_taps_per_phase"], cfg["smp_bits"], port.static, port.dyn,
                          updates, notches=cfg["fe_notches"],
                          mon_points=cfg["fe_mon_points"]).run(
            np.asarray(sig.i_code), np.asarray(sig.q_code),
            np.zeros(len(sig.i_code), dtype=np.int64))
        nw = 8 * len(res.words)
        return (np.asarray(res.out_i[:nw], dtype=np.int64),
                np.asarray(res.out_q[:nw], dtype=np.int64), res)

    def dyn_with(self, port, notch0):
        nn = self.cfg["fe_notches"]
        idyn = fi.IntfDynamic(k=8, step=12,
                              notches=[notch0] + [fi.NotchHost()] * (nn - 1))
        return fem.FeDynamic(nco_freq=port.dyn.nco_freq, thr=port.dyn.thr, ext=port.dyn.ext,
                             gain=port.dyn.gain, shift=port.dyn.shift, intf=idyn)

    async def apply_notch(self, port, dyn):
        """Write the dynamic registers of the port and CMD.APPLY; returns n0 (APPLY_IDX)
        once APPLY_BUSY has cleared."""
        base = tm.FE_BASE + tm.FE_STRIDE * port.port
        d = dyn.intf
        await self.wr(base + fi.NOTCH_CFG, d.cfg_reg())
        for j in range(self.cfg["fe_notches"]):
            h = d.notch(j)
            await self.wr(base + fi.NOTCH_FREQ + fi.NOTCH_STRIDE * j, h.freq)
            await self.wr(base + fi.NOTCH_CTRL + fi.NOTCH_STRIDE * j, h.ctrl_reg())
        await self.wr(base + fem.CMD, fem.CMD_APPLY)
        for _ in range(200):
            st = await self.rd(base + fem.STATUS)
            if not st & fem.STATUS_APPLY_BUSY:
                break
            await self.cycles("clk_bus", 20)
        else:
            self.error("APPLY_BUSY does not clear")
        return await self.rd(base + fem.APPLY_IDX)

    async def body(self):
        self.require_tracking()
        cfg = self.cfg
        port, ch, sig = self.plan()
        prof = intf_profile(port.fs)
        plist = [prof] * trkm.nprof(cfg["num_chan"])
        si, sq, _ = self.band(port, sig, [])
        n_pre = len(tm.ChannelModel(ch, self.hw, plist, cfg["num_chan"]).run(si, sq))
        if n_pre < N_EPOCHS:
            self.error(f"model: {n_pre} epochs for {N_EPOCHS}")
        on = self.dyn_with(port, fi.NotchHost(fi.MODE_FORCE, 1, fi.freq_word(TONE_HZ)))
        off = self.dyn_with(port, fi.NotchHost(fi.MODE_OFF, 1, fi.freq_word(TONE_HZ)))
        applied = []

        async def during():
            for epoch, dyn in ((SEG_START[1], on), (SEG_START[2], off)):
                await self.wait_epoch_cnt(CHAN, epoch, limit=4000000)
                applied.append((await self.apply_notch(port, dyn), dyn))

        got, wr = await self.run_tracking([(port, sig)], [ch], prof,
                                          wait_epochs={CHAN: n_pre - 2}, during=during)
        if len(applied) != 2:
            self.error(f"{len(applied)} notch updates applied, 2 expected")
            return
        si, sq, fe_res = self.band(port, sig, applied)
        model = tm.ChannelModel(ch, self.hw, plist, cfg["num_chan"])
        exp = {CHAN: model.run(si, sq)}
        nxt = self.check_records(exp, got, stim.min_records(exp, 2))
        n = nxt[CHAN]
        await self.check_chan_counts(CHAN, n, exp[CHAN])
        irq = await self.rd(tm.IRQ_STATUS)
        if irq & 0xFFFF_0000 & ~(0xF << 28):
            self.error(f"error interrupt status 0x{irq:08x}")
        await self.measure(f"intf cn0 {self.cfg_name}")
        recs = [trkm.unpack_record(b) for b in got[:n]]
        # segment limits in band samples: the tone start, then the decimated APPLY samples
        lim = [0, max(self.tone_sidx, applied[0][0] // DECIM), applied[1][0] // DECIM]
        self.check_cn0(recs, exp[CHAN], lim, applied, fe_res)

    def check_cn0(self, recs, eps, lim, applied, fe_res):
        upd = [k for k in range(len(recs)) if (k + 1) % BLOCK == 0]
        not_valid = [k for k in upd if not recs[k]["cn0_valid"]]
        if not_valid:
            self.error(f"CN0_VALID not set at the update epochs {not_valid}")
        est = {k: recs[k]["cn0"] / 256.0 for k in upd}
        means = []
        for s, name in enumerate(SEGMENTS):
            lo = lim[s]
            hi = lim[s + 1] if s + 1 < len(lim) else None
            inside = [k for k in upd if eps[k - BLOCK + 1].start_sidx >= lo
                      and (hi is None or eps[k].start_sidx + eps[k].lane_cfg.epoch_samples
                           <= hi)]
            vals = [est[k] for k in inside[1:]]
            if not vals:
                self.error(f"segment '{name}': no C/N0 estimate after the first")
                means.append(float("nan"))
            else:
                means.append(float(np.mean(vals)))
        clean, notch, tone = means
        eng = sum(b[0][0] for b in fe_res.intf.blocks)
        self.logger.info(
            f"TOP_INTF_CN0 cfg={self.cfg_name}: {len(recs)} records; notch on at sample "
            f"{applied[0][0]}, off at {applied[1][0]} ({eng} blocks engaged, final TH "
            f"{fe_res.intf.blocks[-1][0][1] * sg.FS_PORT / 2 ** 32 / 1e3:.2f} kHz); estimates "
            f"(epoch: dB-Hz) {[(k, round(v, 2)) for k, v in est.items()]}; segment means "
            + ", ".join(f"{nm} {m:.2f}" for nm, m in zip(SEGMENTS, means))
            + f" dB-Hz (signal {CN0} dB-Hz, tone {TONE_JN_DB} dB over the in-band noise at "
            f"{TONE_HZ / 1e6} MHz); notched minus clean {notch - clean:+.2f} dB (limit -3)")
        if not abs(clean - CN0) <= 4.0:
            self.error(f"clean C/N0 {clean:.2f} dB-Hz, generated {CN0} dB-Hz")
        if not tone <= clean - 10.0:
            self.error(f"C/N0 with the tone and no notch {tone:.2f} dB-Hz, not 10 dB below "
                       f"the clean {clean:.2f} dB-Hz")
        if not notch >= clean - 3.0:
            self.error(f"C/N0 with the tone and the notch {notch:.2f} dB-Hz, more than 3 dB "
                       f"below the clean {clean:.2f} dB-Hz")
