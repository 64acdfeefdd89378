"""Top level, smallest configuration: a channel stopped in pessimistic lock and started again
(formats chapter, loop filters: a FIRST epoch uses bank 0 under BANK_MODE 0; lock chapter: a
FIRST request resets the channel's lock state).

One satellite of a short test code (32-chip memory code at 10.23 Mchip/s in code slot 0, the
epoch one code period of 3.13 us), 66 dB-Hz, on RF port 0 decimated by 4 to 20.46 Msps. The
channel tracks it with BANK_MODE 0 and a profile whose bank 1 has half the bandwidths of bank
0 (lock fields K1 = 0.1, LO = 10, LP = 20) until its records show PESS_LOCK = 1 for a few
epochs; then CMD STOP, and in IDLE new state registers (a later start sample, aligned on the
satellite, another carrier offset) and CMD START (GEN 2). The lock unit still shows the first
generation's pessimistic lock (its CH_LOCK register) when the second generation's FIRST epoch
reaches the loop engine.

Checked: the first generation's records bit-exact against dv/acg_model/top.py up to the stop
(EPOCH_CNT at IDLE), BANK 1 on the epochs after the first PESS_LOCK; CH_LOCK after the stop
against the lock model (PESS set); the second generation's records bit-exact against the model
continued with the same lock model (pessimistic lock set at its FIRST request, which resets
it), its FIRST record with BANK = 0 and the loop outputs of bank 0 (CODE_CORR, CAR_LOOP,
CAR_FW_NEXT, CODE_STEP_NEXT differ from those of the same epoch with bank 1 forced); EPOCH_CNT,
LAST_TAG and STATUS (RUN, GEN 2) at the end. Prints TOP_TRK_LOCK_RESTART and TOP_TRK_MEAS."""

import pyuvm
from cocotb.triggers import ClockCycles

from acg_env import top_trk_stim as stim
from acg_env.top_trk_env import TopTrkTestBase
from acg_model import codegen as cg
from acg_model import codes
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
LP = 20
CN0 = 66.0
T_EPOCH = CODE_LEN / CHIP
SIDX1 = 100
LOCKED_EPOCHS = 6  # epochs of the first generation after its first PESS_LOCK
GAP_EPOCHS = 10  # start of the second generation: epochs after the stop point
GEN2_EPOCHS = 14  # at least, in the stream after the second start
STREAM_EPOCHS = 72
LOOP_FIELDS = ["code_corr", "car_loop", "car_fw_next", "code_step_next"]


def lock_profile(fs):
    p = stim.profile(fs, T_EPOCH, bn_pll=6000.0, bn_fll=1600.0, bn_dll=400.0)
    p.lock_k = (43647 << 16) | 6554  # K2 = 0.666, K1 = 0.1
    p.lock_l = (LP << 8) | 10
    return p


@pyuvm.test()
class TopTrkLockRestart(TopTrkTestBase):
    SEED = 6703
    WATCHDOG_CYCLES = 200000
    RING = tm.RingSetup(base=0x0_4000_0000, size_log2=16, burst_len=16, burst_tmo=2000,
                        irq_count=4, irq_tmo=3000)

    def setup(self, port, sat, sidx, gen, phase_err, fw_err_hz):
        cfg = self.cfg
        P = cfg["fe_taps_per_phase"]
        code = cg.CodeCfg(code_len=CODE_LEN, epoch_chips=CODE_LEN, code_src=1, mem_slot=SLOT,
                          spacing=1, fingers=stim.fingers(cfg["num_fingers"]))
        eps = int(round(CODE_LEN * port.fs / CHIP))
        al = tm.aligned_start(sat, port, P, sidx, CODE_LEN, CODE_LEN)
        lane = lanem.LaneCfg(code=code, band=0, epoch_samples=eps)
        nom = int(round(CHIP / port.fs * 2 ** 32))
        trk = stim.loop_cfg(nom, int(round(2 ** 28 * CHIP / sg.F_L1)), bank_mode=0)
        return tm.ChanSetup(chan=CHAN, lane=lane, trk=trk, next_sidx=sidx,
                            cp_frac=al["cp_frac"], cp_idx=al["cp_idx"], ep_chip=al["ep_chip"],
                            car_phase=(al["car_phase"] + int(phase_err * 2 ** 32)) & tm.MASK32,
                            car_fw=(al["car_fw"] + int(round(fw_err_hz / port.fs * 2 ** 32)))
                            & tm.MASK32, code_step=al["code_step"], gen=gen)

    async def chan_state(self, want, limit=20000):
        for _ in range(limit // 100):
            st = await self.rd(tm.chan_addr(CHAN, tm.CH_STATUS))
            if tm.status_state(st) == want:
                return st
            await self.cycles("clk_bus", 100)
        self.error(f"channel {CHAN}: STATUS 0x{st:08x}, state {want} not reached")
        return st

    async def body(self):
        self.require_tracking()
        cfg = self.cfg
        nch = cfg["num_chan"]
        F = cfg["num_fingers"]
        port = stim.make_port(self.cfg_name, cfg, 0, DECIM, seed=3)
        chips = codes.memory_code(CODE_LEN, CODE_SEED)
        comp = sg.Component(codes.chip_to_level(chips), 1.0, None, None, 1)
        sat = sg.Satellite("T33", [comp], chip_rate=CHIP, carrier_hz=sg.F_L1,
                           code_phase=CODE_LEN * 6 + 3.3, doppler_hz=1500.0,
                           carrier_phase=0.7, cn0_dbhz=CN0)
        prof = lock_profile(port.fs)
        plist = [prof] * trkm.nprof(nch)
        mem = {SLOT: chips}
        s1 = self.setup(port, sat, SIDX1, 1, 0.15, 300.0)
        eps = s1.lane.epoch_samples
        n_band = SIDX1 + STREAM_EPOCHS * eps + 24
        sig, si, sq = stim.rf_stream(port, [sat], n_band, cfg, seed=11)
        # the stop point: the model's first PESS_LOCK plus LOCKED_EPOCHS
        recs0 = [trkm.unpack_record(e.beats) for e in
                 tm.ChannelModel(s1, self.hw, plist, nch, mem=mem).run(si, sq)]
        first_pess = next((k for k, r in enumerate(recs0) if r["pess_lock"]), None)
        if first_pess is None:
            self.error("model: no PESS_LOCK in the first generation")
            return
        stop_at = first_pess + LOCKED_EPOCHS
        sidx2 = SIDX1 + (stop_at + GAP_EPOCHS) * eps
        if sidx2 + (GEN2_EPOCHS + 1) * eps > n_band:
            self.error(f"stimulus: {n_band} band samples, the second generation from {sidx2} "
                       f"needs {(GEN2_EPOCHS + 1) * eps} more")
            return
        s2 = self.setup(port, sat, sidx2, 2, -0.1, -200.0)

        await self.wr(tm.IRQ_ENABLE, 0xFFFF_00F0)
        await self.start_ring0()
        await self.wr_list(tm.profile_writes(0, prof))
        await self.wr_list(tm.code_ram_writes(SLOT, chips, cfg["code_chips"]))
        enable = await self.program_port(port)
        await self.start_channel(s1)
        await self.clear_counters()
        await self.wr(*enable)
        self.send(0, sig)
        await self.wait_epoch_cnt(CHAN, stop_at, limit=200000)
        await self.wr(tm.chan_addr(CHAN, tm.CH_CMD), tm.CMD_STOP)
        await self.chan_state(tm.ST_IDLE)
        n1 = await self.rd(tm.chan_addr(CHAN, tm.CH_EPOCH_CNT))
        # the first generation in the model up to the stop, with the lock model that the
        # second generation continues (the lock unit's state is the channel's, across
        # generations, until a FIRST request resets it)
        lk = lm.LockModel(nch)
        m1 = tm.ChannelModel(s1, self.hw, plist, nch, mem=mem, lock=lk)
        exp1 = m1.run(si, sq, max_epochs=n1)
        lk.stop(CHAN)
        reg = lm.LOCK_BASE + lm.R_CH_BASE + lm.R_CH_STRIDE * CHAN + lm.R_CH_LOCK
        got_lock = await self.rd(reg)
        exp_lock, _ = lk.reg_read(lm.R_CH_BASE + lm.R_CH_STRIDE * CHAN + lm.R_CH_LOCK)
        if got_lock != exp_lock or not (got_lock >> 1) & 1:
            self.error(f"CH_LOCK after the stop 0x{got_lock:08x}, model 0x{exp_lock:08x} "
                       f"(PESS set expected)")
        # second generation: new state registers, START
        await self.wr_list([(tm.chan_addr(CHAN, o), v) for o, v in tm.state_writes(s2)])
        await self.wr(tm.chan_addr(CHAN, tm.CH_CMD), tm.CMD_START)
        st = await self.rd(tm.chan_addr(CHAN, tm.CH_STATUS))
        if tm.status_state(st) != tm.ST_RUN or tm.status_gen(st) != 2:
            self.error(f"after the second START: STATUS 0x{st:08x} (RUN, GEN 2 expected)")
        m2 = tm.ChannelModel(s2, self.hw, plist, nch, mem=mem, lock=lk)
        pess_at_first = lk.ch[CHAN].pess
        exp2 = m2.run(si, sq)
        await self.drain_driver(40)
        cnt = None
        for _ in range(20):
            v = await self.rd(tm.chan_addr(CHAN, tm.CH_EPOCH_CNT))
            if v == cnt:
                break
            cnt = v
            await ClockCycles(self.dut.clk_core, 6000)
        await self.wait_dma_idle()
        got, wr = await self.read_ring0()
        g1 = [b for b in got if tm.record_key(b)[1] == 1]
        g2 = [b for b in got if tm.record_key(b)[1] == 2]
        if len(g1) + len(g2) != len(got) or got[:len(g1)] != g1:
            self.error("ring 0: records of other generations, or the generations interleaved")
        if len(g1) != n1:
            self.error(f"{len(g1)} records of generation 1, EPOCH_CNT {n1} at the stop")
        self.check_records({CHAN: exp1}, g1, {CHAN: n1})
        nxt = self.check_records({CHAN: exp2}, g2, {CHAN: len(exp2) - 3})
        await self.check_chan_counts(CHAN, nxt[CHAN], exp2)
        # generation 1: bank 1 after the first PESS_LOCK
        r1 = [trkm.unpack_record(b) for b in g1]
        fp = next((k for k, r in enumerate(r1) if r["pess_lock"]), None)
        if fp is None or fp + 1 >= len(r1) or not all(r["bank"] for r in r1[fp + 1:]):
            self.error(f"generation 1: PESS_LOCK first at {fp}, BANK "
                       f"{[r['bank'] for r in r1]}")
        # generation 2: its FIRST epoch with bank 0 although the lock still showed PESS
        if pess_at_first != 1:
            self.error("model: the lock model's pessimistic lock not set at the second START")
        if not g2:
            self.error("no record of generation 2")
            return
        r = trkm.unpack_record(g2[0])
        if not r["first"] or r["epoch_cnt"] != 0 or r["bank"] != 0:
            self.error(f"generation 2 first record: FIRST {r['first']} EPOCH_CNT "
                       f"{r['epoch_cnt']} BANK {r['bank']} (FIRST, 0, BANK 0 expected)")
        e0 = exp2[0]
        c1 = e0.trk_cfg.copy()
        c1.bank_mode = 3
        pre1 = trkm.pre_lock(e0.msg, c1, trkm.LoopState(), prof, 1, F)
        b1 = trkm.unpack_record(trkm.post_lock(pre1, m2.lock_log[0][1], F).beats)
        same = [k for k in LOOP_FIELDS if b1[k] == r[k]]
        if same:
            self.error(f"generation 2 FIRST record: {same} equal to bank 1's (the stimulus "
                       f"does not tell the banks apart)")
        self.logger.info(
            f"TOP_TRK_LOCK_RESTART cfg={self.cfg_name}: generation 1 {len(g1)} records, "
            f"PESS_LOCK from epoch {fp}, stopped at EPOCH_CNT {n1}, CH_LOCK 0x{got_lock:08x}; "
            f"generation 2 from sample {sidx2}: {len(g2)} records bit-exact, FIRST BANK "
            f"{r['bank']}, CAR_LOOP 0x{r['car_loop']:08x} (bank 1: 0x{b1['car_loop']:08x}), "
            f"CODE_CORR 0x{r['code_corr']:08x} (bank 1: 0x{b1['code_corr']:08x}); WR_IDX "
            f"0x{wr:x}")
        await self.measure(f"lock_restart {self.cfg_name}")
