"""Top level, closed-loop lock, C/N0, bit synchronization and symbols end to end: one satellite
of a short test code (32-chip memory code at 10.23 Mchip/s, the shortest code the channel
accepts, loaded into code slot 0; the epoch is one code period of 3.13 us, so the run stays
short) with data bits of NB = 5 code periods (a transition in any two bits), 66 dB-Hz, on RF
port 0 at 81.84 Msps, front end decimating by 4 to 20.46 Msps; the channel starts 0.15 turn
and 300 Hz off the carrier. The loop profile (third-order PLL with FLL assistance, 6 kHz /
1.6 kHz, DLL 400 Hz; bank 1 at half the bandwidths) has the lock fields K1 = 0.1, LO = 10,
LP = 20, C/N0 M = 5 and K = 4 with CN0_OFS = 10 log10(1 / 3.13 us), bit synchronization
NB = 5, BS_WIN = 2, BS_CONFIRM = 2, symbols of 5 epochs; the channel has BS_EN, CN0_EN and
SYM_EN.

Checked: every epoch record in ring 0 bit-exact against dv/acg_model/top.py with the lock
model (lock flags, BANK, BIT_SYNC, BIT_POS, CN0, CN0_VALID, symbols), and against the signal
sent, independently of the model:
- OPT_LOCK set for good within 40 epochs (the phase pull-in); PESS_LOCK set and the bank
  switched to bank 1 from the epoch after it; pull-in epochs (OPT_LOCK = 1, PESS_LOCK = 0)
  that hold data-bit transitions (cp_bit_flip_pull_in), with no Costas slip: the carrier
  phase error (signal phase at the boundary sample minus TAG_CAR_PHASE) keeps its lock point
  from the first such transition to the end, no E_P wrap after it, and the lock point is 0
  (no half-turn ambiguity left);
- BIT_SYNC first at epoch NB - 2 + BS_CONFIRM NB BS_WIN = 23 (two searches of BS_WIN windows
  per hypothesis from the first epoch) and BIT_POS equal to the position of the epoch in its
  data bit from then on;
- the symbols after the synchronization equal the data bits sent;
- the mean of the C/N0 estimates after the block realignment within 2 dB of the generated 66
  dB-Hz, and within 2 dB of the C/N0 at the band buffer (an ideal correlation of the model's
  band samples with the signal sent, which carries the front end's quantization and filter
  losses: about 1.2 dB with 4-bit samples, 1.9 dB with 2-bit samples; printed).
Prints TOP_TRK_MEAS and TOP_TRK_LOCK."""

import math

import numpy as np
import pyuvm
from cocotb.triggers import ClockCycles

from acg_env import top_trk_stim as stim
from acg_env.top_trk_env import TopTrkTestBase
from acg_model import codegen as cg
from acg_model import codes
from acg_model import fe as fem
from acg_model import lane as lanem
from acg_model import lock as lm
from acg_model import signal as sg
from acg_model import top as tm
from acg_model import trk as trkm

CHAN = 2
SLOT = 0
CODE_SEED = 101
CODE_LEN = 32
CHIP = 10.23e6
DECIM = 4
NB = 5
BS_WIN = 2
BS_CONFIRM = 2
LP = 20
CN0 = 66.0
N_EPOCHS = {"main": 76, "small": 76}
T_EPOCH = CODE_LEN / CHIP


def lock_profile(fs):
    p = stim.profile(fs, T_EPOCH, bn_pll=6000.0, bn_fll=1600.0, bn_dll=400.0)
    ofs = int(round(256 * 10 * math.log10(1 / T_EPOCH)))
    p.lock_k = (43647 << 16) | 6554  # K2 = 0.666, K1 = 0.1
    p.lock_l = (LP << 8) | 10
    p.cn0_cfg = (ofs << 16) | (2 << 5) | NB
    p.bs_cfg = (8 << 15) | (BS_CONFIRM << 12) | (BS_WIN << 5) | NB
    p.sym_cfg = (8 << 5) | NB
    return p


@pyuvm.test()
class TopTrkLock(TopTrkTestBase):
    SEED = 6701
    WATCHDOG_CYCLES = 200000
    RING = tm.RingSetup(base=0x0_4000_0000, size_log2=16, burst_len=16, burst_tmo=2000,
                        irq_count=4, irq_tmo=3000)

    def plan(self):
        cfg = self.cfg
        rng = np.random.default_rng(self.SEED)
        port = stim.make_port(self.cfg_name, cfg, 0, DECIM, seed=3)
        if cfg["smp_bits"] == 4:
            # requantization step one notch coarser than the generic setting: 0.3 dB less
            # loss at the band buffer for this signal
            port.dyn = fem.FeDynamic(nco_freq=0, gain=port.dyn.gain, shift=port.dyn.shift + 1)
        n_ep = N_EPOCHS[self.cfg_name]
        bits = [1 if rng.random() < 0.5 else -1 for _ in range(n_ep // NB + 12)]
        bits = [b if k % 2 == 0 else -bits[k - 1] for k, b in enumerate(bits)]
        chips = codes.memory_code(CODE_LEN, CODE_SEED)
        comp = sg.Component(codes.chip_to_level(chips), 1.0, None, np.array(bits, float), NB)
        sat = sg.Satellite("T33", [comp], chip_rate=CHIP, carrier_hz=sg.F_L1,
                           code_phase=CODE_LEN * 6 + 3.3, doppler_hz=1500.0,
                           carrier_phase=0.7, cn0_dbhz=CN0)
        P = cfg["fe_taps_per_phase"]
        sidx = 100
        code = cg.CodeCfg(code_len=CODE_LEN, epoch_chips=CODE_LEN, code_src=1, mem_slot=SLOT,
                          spacing=1, fingers=stim.fingers(cfg["num_fingers"]))
        eps = int(round(CODE_LEN * port.fs / CHIP))
        al = tm.aligned_start(sat, port, P, sidx, CODE_LEN, CODE_LEN)
        lane = lanem.LaneCfg(code=code, band=0, epoch_samples=eps)
        nom = int(round(CHIP / port.fs * 2 ** 32))
        trk = stim.loop_cfg(nom, int(round(2 ** 28 * CHIP / sg.F_L1)), bs_en=1, cn0_en=1,
                            sym_en=1)
        ch = tm.ChanSetup(chan=CHAN, lane=lane, trk=trk, next_sidx=sidx, cp_frac=al["cp_frac"],
                          cp_idx=al["cp_idx"], ep_chip=al["ep_chip"],
                          car_phase=(al["car_phase"] + int(0.15 * 2 ** 32)) & tm.MASK32,
                          car_fw=(al["car_fw"] + int(round(300.0 / port.fs * 2 ** 32)))
                          & tm.MASK32, code_step=al["code_step"])
        sig, si, sq = stim.rf_stream(port, [sat], sidx + (n_ep + 1) * eps + 24, cfg, seed=11)
        return port, sat, ch, sig, si, sq, chips, bits

    def band_cn0(self, port, sat, si, sq):
        """C/N0 at the band buffer: ideal correlation of the band samples with the code sent
        (carrier and code of the signal, epochs of one code period), in dB-Hz."""
        P = self.cfg["fe_taps_per_phase"]
        n = len(si)
        t = np.array([tm.band_time(o, port, P) for o in range(n)])
        ref = sat.baseband(t) * np.exp(1j * (sat.carrier_phase
                                             + 2 * np.pi * sat.doppler_hz * t))
        if self.cfg["smp_bits"] == 2:
            lv = lambda c: np.where((c >> 3) & 1, -1, 1) * (2 * ((c & 7) >> 2) + 1)  # noqa
        else:
            lv = lambda c: np.where((c >> 3) & 1, -1, 1) * (2 * (c & 7) + 1)  # noqa
        x = lv(np.asarray(si)) + 1j * lv(np.asarray(sq))
        m = int(round(T_EPOCH * port.fs))
        k = (n - 400) // m
        c = np.array([np.sum(x[200 + j * m:200 + (j + 1) * m]
                             * np.conj(ref[200 + j * m:200 + (j + 1) * m])) for j in range(k)])
        return 10 * math.log10(abs(np.mean(c)) ** 2 / np.var(c) / T_EPOCH)

    async def body(self):
        self.require_tracking()
        cfg = self.cfg
        port, sat, ch, sig, si, sq, chips, bits = self.plan()
        prof = lock_profile(port.fs)
        plist = [prof] * trkm.nprof(cfg["num_chan"])
        mem = {SLOT: chips}
        model = tm.ChannelModel(ch, self.hw, plist, cfg["num_chan"], mem=mem)
        exp = {CHAN: model.run(si, sq)}
        await self.run_tracking([(port, sig)], [ch], prof, code_slots=[(SLOT, chips)],
                                wait_epochs={CHAN: len(exp[CHAN]) - 2})
        # epochs are short: let the last ones close and their records reach ring 0
        cnt = None
        for _ in range(20):
            v = await self.rd(tm.chan_addr(CHAN, tm.CH_EPOCH_CNT))
            if v == cnt:
                break
            cnt = v
            await ClockCycles(self.dut.clk_core, 6000)
        await self.wait_dma_idle()
        got, wr = await self.read_ring0()
        nxt = self.check_records(exp, got, stim.min_records(exp, 2))
        n = nxt[CHAN]
        await self.check_chan_counts(CHAN, n, exp[CHAN])
        irq = await self.rd(tm.IRQ_STATUS)
        if irq & 0xFFFF_0000:
            self.error(f"error interrupt status 0x{irq:08x}")
        if not irq & (1 << 8):
            self.error("no lock-change interrupt event (IRQ_STATUS bit 8)")
        await self.measure(f"lock {self.cfg_name}")
        await self.check_lock_regs(model, n)
        self.check_signal(port, sat, exp[CHAN][:n], bits, si, sq)

    async def check_lock_regs(self, model, n):
        """The lock unit's registers (base 0x98000) against the lock model after the n
        epochs the block processed."""
        ref = lm.LockModel(self.cfg["num_chan"])
        for req, _ in model.lock_log[:n]:
            ref.request(req)
        base = lm.LOCK_BASE + lm.R_CH_BASE + lm.R_CH_STRIDE * CHAN
        for off, name in ((lm.R_CH_LOCK, "CH_LOCK"), (lm.R_CH_CN0, "CH_CN0"),
                          (lm.R_CH_FL, "CH_FL"), (lm.R_CH_FLCNT, "CH_FLCNT")):
            got = await self.rd(base + off)
            exp, _ = ref.reg_read(lm.R_CH_BASE + lm.R_CH_STRIDE * CHAN + off)
            if got != exp:
                self.error(f"lock register {name}: 0x{got:08x}, model 0x{exp:08x}")
        got = await self.rd(lm.LOCK_BASE + lm.R_CHG_MASK)
        if not (got >> CHAN) & 1 or got & ~(1 << CHAN):
            self.error(f"CHG_MASK0 0x{got:08x}: only channel {CHAN} changed")

    def check_signal(self, port, sat, eps, bits, si, sq):
        """The records against the signal sent (the model's records equal the block's)."""
        P = self.cfg["fe_taps_per_phase"]
        recs = [trkm.unpack_record(e.beats) for e in eps]
        # epoch k covers code period p_k; its data bit and its position in the bit
        per, err = [], []
        for e, r in zip(eps, recs):
            t_mid = tm.band_time((e.start_sidx + r["tag_sidx"]) // 2, port, P)
            per.append(int(math.floor(sat.code_phase_at(t_mid) / CODE_LEN)))
            t_b = tm.band_time(r["tag_sidx"], port, P)
            sp = sat.carrier_phase / (2 * math.pi) + sat.doppler_hz * t_b
            d = (sp - r["tag_car_phase"] / 2 ** 32) % 1.0
            err.append(d - 1.0 if d >= 0.5 else d)
        data = [bits[(p // NB) % len(bits)] for p in per]
        err = np.array(err)
        lockp = np.round(err / 0.5) * 0.5
        lockp[lockp == -0.5] = 0.5
        res = np.abs(err - np.round(err / 0.5) * 0.5)
        e_p = [trkm.sgn(r["e_p"], 16) for r in recs]
        # lock transitions and the bank
        opt = [r["opt_lock"] for r in recs]
        pess = [r["pess_lock"] for r in recs]
        # OPT_LOCK: from an epoch within the pull-in on it stays set (it may come and go in
        # the first epochs, where the low-pass filters of |I| and |Q| start from 0)
        first_opt = next((k for k in range(len(opt)) if all(opt[k:])), None)
        opt_changes = sum(1 for a, b in zip(opt, opt[1:]) if a != b)
        first_pess = next((k for k, v in enumerate(pess) if v), None)
        if first_opt is None or first_opt > 40:
            self.error(f"OPT_LOCK not set for good within 40 epochs: from {first_opt}")
        if first_pess is None or first_pess < LP or not all(pess[first_pess:]):
            self.error(f"PESS_LOCK first at {first_pess} (not before LP + 1 = {LP + 1} "
                       f"epochs) and kept")
        elif any(r["bank"] != int(k > first_pess) for k, r in enumerate(recs)):
            self.error(f"BANK does not follow PESS_LOCK of the previous epoch "
                       f"{[r['bank'] for r in recs[:first_pess + 3]]}")
        # data-bit transitions in the pull-in and no Costas slip
        flips = [k for k in range(1, len(recs)) if data[k] != data[k - 1]
                 and opt[k - 1] and not pess[k - 1]]
        if not flips:
            self.error("no data-bit transition in the pull-in (OPT_LOCK = 1, PESS_LOCK = 0)")
        else:
            self.cov_flip = len(flips)
            k0 = flips[0]
            wraps = [k for k in range(k0, len(recs)) if abs(e_p[k] - e_p[k - 1]) > 20000]
            moved = sorted({float(x) for x in lockp[k0:]})
            if wraps or len(moved) != 1 or moved[0] != 0.0:
                self.error(f"Costas slip after the data-bit transition at epoch {k0}: E_P "
                           f"wraps at {wraps}, lock points {moved}")
            if np.mean(res[-20:]) > 0.05:
                self.error(f"not in phase lock at the end: mean residual "
                           f"{np.mean(res[-20:]):.3f} turn")
        # bit synchronization
        dec = NB - 2 + BS_CONFIRM * NB * BS_WIN
        bs = [r["bit_sync"] for r in recs]
        first_bs = next((k for k, v in enumerate(bs) if v), None)
        if first_bs != dec:
            self.error(f"BIT_SYNC first at epoch {first_bs}, expected {dec}")
        else:
            bad = [k for k in range(dec, len(recs)) if recs[k]["bit_pos"] != per[k] % NB]
            if bad:
                self.error(f"BIT_POS differs from the position in the data bit at epochs "
                           f"{bad[:6]}")
        # symbols after the synchronization: the data bits
        syms = [(k, r["sym_bit"]) for k, r in enumerate(recs)
                if r["sym_valid"] and first_bs is not None and k > first_bs]
        wrong = [k for k, b in syms if b != int(data[k] < 0)]
        if not syms or wrong:
            self.error(f"{len(syms)} symbols after BIT_SYNC, wrong at epochs {wrong[:6]}")
        # C/N0 after the realignment
        upd = [recs[k]["cn0"] / 256.0 for k in range(1, len(recs))
               if recs[k]["cn0"] != recs[k - 1]["cn0"] and first_bs is not None
               and k > first_bs + NB]
        band = self.band_cn0(port, sat, si, sq)
        est = float(np.mean(upd)) if upd else float("nan")
        if len(upd) < 2:
            self.error(f"{len(upd)} C/N0 estimates after the realignment, 2 or more expected")
        elif abs(est - band) > 2.0 or abs(est - CN0) > 2.0:
            self.error(f"C/N0 estimate {est:.2f} dB-Hz, signal {CN0} dB-Hz, band buffer "
                       f"{band:.2f} dB-Hz")
        flip0 = flips[0] if flips else None
        self.logger.info(
            f"TOP_TRK_LOCK cfg={self.cfg_name}: {len(recs)} records; OPT_LOCK from epoch "
            f"{first_opt} ({opt_changes} changes before), PESS_LOCK (bank 1) from "
            f"{first_pess}; {len(flips)} data-bit transitions in the pull-in (first at "
            f"{flip0}), lock point {abs(float(lockp[-1]))}; BIT_SYNC at epoch {first_bs}; "
            f"{len(syms)} symbols equal to the data bits; C/N0 estimates "
            f"{[round(x, 2) for x in upd]} dB-Hz, mean {est:.2f}, band buffer {band:.2f}, "
            f"signal {CN0}")
