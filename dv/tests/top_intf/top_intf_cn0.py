"""Top level, C/N0 of a tracked GPS L1 C/A channel under a CW tone: one satellite (PRN 5, no
data bits, 1800 Hz Doppler, 50 dB-Hz) on RF port 0 at 81.84 Msps, front end decimating by 20 to
4.092 Msps; one channel (dual-LFSR C/A code, 33-chip epochs of 32.3 us, start 150 Hz and 0.1
chip off) with CN0_EN, the C/N0 estimator at M = 10 and K = 2 (one estimate every 20 epochs,
CN0_OFS = 10 log10(1 / T)). The stream has segments of SEG_EPOCHS epochs each: clean, then a
CW tone at +1.3 MHz from the band centre, 30 dB above the in-band noise power (the noise in the
4.092 MHz channel band), from the start of the second segment to the end, with the notch
filters off (bypass).

Checked: every epoch record in ring 0 bit-exact against dv/acg_model/top.py (front-end model
of the RF codes sent, lane, loop engine, lock unit), the channel's EPOCH_CNT and LAST_TAG, no
error interrupt; the C/N0 estimator's updates where the lock model places them (every M K
epochs from the channel's first epoch); in each segment the mean of the estimates whose
blocks lie wholly inside it after the first (the loop's and the estimator's settling): clean
within 4 dB of the generated 50 dB-Hz (the 2-bit band samples lose about 2 dB), the tone
without a notch at least 10 dB below the clean segment (the interference is there to be
removed). Prints TOP_INTF_CN0 with every estimate and the segment means."""

import math

import numpy as np
import pyuvm

from acg_env import top_trk_stim as stim
from acg_env.top_trk_env import TopTrkTestBase
from acg_model import signal as sg
from acg_model import top as tm
from acg_model import trk as trkm

CHAN = 2
PRN = 5
DECIM = 20
EPOCH_CHIPS = 33
T_EPOCH = EPOCH_CHIPS / sg.CHIP_L1
CN0 = 50.0
CN0_M = 10
CN0_LOG2K = 1
BLOCK = CN0_M << CN0_LOG2K  # epochs per estimate
SEG_EPOCHS = 3 * BLOCK
TONE_HZ = 1.3e6
TONE_JN_DB = 30.0
SEGMENTS = ("clean", "tone, no notch")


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
        n_ep = len(SEGMENTS) * SEG_EPOCHS
        # the tone starts with the band sample that opens the second segment (the channel's
        # epochs are eps band samples long from sidx)
        seg_sidx = [sidx + k * SEG_EPOCHS * eps for k in range(len(SEGMENTS))]
        tone = sg.Tone(TONE_HZ, TONE_JN_DB, phase=0.4, band_hz=port.fs,
                       start=seg_sidx[1] * DECIM)
        P = cfg["fe_taps_per_phase"]
        n_band = sidx + (n_ep + 1) * eps + 24
        n = (n_band + 8) * DECIM + P * DECIM
        sig = sg.composite([sat], n, bits=cfg["smp_bits"], seed=11, interference=[tone])
        si, sq, _ = tm.band_samples(port, sig.i_code, sig.q_code, P, cfg["smp_bits"])
        return port, sat, ch, sig, si, sq, seg_sidx

    async def body(self):
        self.require_tracking()
        cfg = self.cfg
        port, sat, ch, sig, si, sq, seg_sidx = self.plan()
        prof = intf_profile(port.fs)
        model = tm.ChannelModel(ch, self.hw, [prof] * trkm.nprof(cfg["num_chan"]),
                                cfg["num_chan"])
        exp = {CHAN: model.run(si, sq)}
        n_exp = len(exp[CHAN])
        if n_exp < len(SEGMENTS) * SEG_EPOCHS:
            self.error(f"model: {n_exp} epochs for {len(SEGMENTS) * SEG_EPOCHS}")
        got, wr = await self.run_tracking([(port, sig)], [ch], prof,
                                          wait_epochs={CHAN: n_exp - 2})
        nxt = self.check_records(exp, got, stim.min_records(exp, 2))
        n = nxt[CHAN]
        await self.check_chan_counts(CHAN, n, exp[CHAN])
        irq = await self.rd(tm.IRQ_STATUS)
        if irq & 0xFFFF_0000:
            self.error(f"error interrupt status 0x{irq:08x}")
        await self.measure(f"intf cn0 {self.cfg_name}")
        # the block's own records (one channel: ring order is epoch order), the n compared
        recs = [trkm.unpack_record(b) for b in got[:n]]
        self.check_cn0(model, recs, exp[CHAN], seg_sidx)

    def check_cn0(self, model, recs, eps, seg_sidx):
        upd = [k for k in range(len(recs)) if (k + 1) % BLOCK == 0]
        ev = [e for e in getattr(model.lockm, "events", ()) if e[1] == "cn0_update"]
        if len(ev) < len(upd):
            self.error(f"lock model: {len(ev)} C/N0 updates, {len(upd)} expected from "
                       f"{len(recs)} epochs")
        not_valid = [k for k in upd if not recs[k]["cn0_valid"]]
        if not_valid:
            self.error(f"CN0_VALID not set at the update epochs {not_valid}")
        est = {k: recs[k]["cn0"] / 256.0 for k in upd}
        means = []
        for s, name in enumerate(SEGMENTS):
            lo = seg_sidx[s]
            hi = seg_sidx[s + 1] if s + 1 < len(seg_sidx) else None
            inside = [k for k in upd if eps[k - BLOCK + 1].start_sidx >= lo
                      and (hi is None or eps[k].start_sidx < hi)]
            vals = [est[k] for k in inside[1:]]
            if not vals:
                self.error(f"segment '{name}': no C/N0 estimate after the first")
                means.append(float("nan"))
            else:
                means.append(float(np.mean(vals)))
        clean, tone = means[0], means[1]
        if not abs(clean - CN0) <= 4.0:
            self.error(f"clean C/N0 {clean:.2f} dB-Hz, generated {CN0} dB-Hz")
        if not tone <= clean - 10.0:
            self.error(f"C/N0 with the tone and no notch {tone:.2f} dB-Hz, not 10 dB below "
                       f"the clean {clean:.2f} dB-Hz")
        self.cn0_means = means
        self.logger.info(
            f"TOP_INTF_CN0 cfg={self.cfg_name}: {len(recs)} records; estimates (epoch: dB-Hz) "
            f"{[(k, round(v, 2)) for k, v in est.items()]}; segment means "
            + ", ".join(f"{nm} {m:.2f}" for nm, m in zip(SEGMENTS, means))
            + f" dB-Hz (signal {CN0} dB-Hz, tone {TONE_JN_DB} dB over the in-band noise at "
            f"{TONE_HZ / 1e6} MHz)")
