"""Top level, smallest configuration: a stream restart whose new segment starts exactly at a
slot start of a tracked channel.

RF port 0 at decimation 10 (8.184 Msps, 8 band samples a chip) carries a GPS L1 C/A
satellite; channel 4 tracks it with 33-chip epochs (264 samples, 33 buffer words). With
SLOT_MIN = SLOT_MAX = 1 word every slot is one buffer word, so inside an epoch that starts
on a multiple of 8 every word boundary is a slot start (the slot starts are the epoch start
plus multiples of 8). The test takes from the reference model the first epoch from epoch 4
on whose start is a multiple of 8, waits until the band's write index (WIDX) is in its
middle, and restarts the stream (CTRL.EN 0, then 1 again 3,000 bus cycles later): the new
segment starts at the band index X = SEG_SIDX that the buffer reports, which is then a
multiple of 8 inside that epoch, so a slot of the channel starts exactly at X and continues
the channel's read there (scheduler chapter: cont = 1).

Expected (architecture, sample path: a word spanning a discontinuity comes back as overrun
and ends the stream; lane and scheduler chapters, overrun): the read at X returns an overrun
word, the epoch closes as OVERRUN with the samples before X (record bit-exact against the
model with the segment start at X), the channel stops (STATUS OVERRUN with its sticky bit,
its bit in OVR_MASK, OVERRUNS 1), IRQ_STATUS CHAN_OVERRUN and SBUF_OVERRUN (the lane's read
port delivered an overrun word: RD_OVERRUN bit 0, RD_OVR_COUNT 1) and the ERROR line;
the epochs before it are all bit-exact and no record follows (the channel does not track on
across the discontinuity). DISC_COUNT is 2 (the first stream start and the restart).
"""

import pyuvm

from acg_env import top_trk_stim as stim
from acg_env.top_trk_env import TopTrkTestBase
from acg_model import sched as schm
from acg_model import signal as sg
from acg_model import top as tm
from acg_model import trk as trkm

CHAN = 4
PRN = 9
DECIM = 10
FIRST_EPOCH = 4  # first epoch in which the restart may fall (the channel tracks before it)
N_EPOCHS = 14  # epochs of samples sent
GAP_BUS = 3000  # bus cycles with the port disabled
BAND0 = tm.SBUF_BASE + 0x100  # band 0 register block
R_WIDX_LO, R_SEG_SIDX_LO, R_DISC_COUNT = 0x00, 0x08, 0x18
R_RD_OVERRUN, R_RD_OVR_COUNT = 0x008, 0x040


@pyuvm.test()
class TopTrkSegRestart(TopTrkTestBase):
    SEED = 6501
    WATCHDOG_CYCLES = 300000
    RING = tm.RingSetup(base=0x0_5000_0000, size_log2=14, burst_len=16, burst_tmo=0)

    async def body(self):
        self.require_tracking()
        cfg = self.cfg
        port = stim.make_port(self.cfg_name, cfg, 0, DECIM, seed=3)
        sat = stim.with_bits(sg.gps_l1ca(PRN, code_phase=401.3, doppler_hz=700.0,
                                         cn0_dbhz=58), 132, 64, seed=13)
        sidx = 256
        ch = stim.l1ca_channel(CHAN, 0, port, cfg, sat, PRN, sidx, fw_err_hz=60.0)
        eps = ch.lane.epoch_samples
        sig, si, sq = stim.rf_stream(port, [sat], sidx + (N_EPOCHS + 1) * eps + 24, cfg,
                                     seed=17)
        prof = stim.profile(port.fs, 33 / sg.CHIP_L1)
        plist = [prof] * trkm.nprof(cfg["num_chan"])

        def model(disc=None):
            return tm.ChannelModel(ch, self.hw, plist, cfg["num_chan"]).run(si, sq, disc=disc)

        # The target epoch: its start a multiple of 8, so that its slot starts are the word
        # boundaries; the restart is aimed at its middle.
        free = model()
        starts = [e.start_sidx for e in free]
        target = None
        for k in range(FIRST_EPOCH, len(free) - 3):
            if starts[k] % 8 == 0 and starts[k + 1] - starts[k] >= 8 * 24:
                target = k
                break
        if target is None:
            self.error(f"model: no epoch from {FIRST_EPOCH} on starts on a word boundary "
                       f"(epoch starts {starts})")
            return
        lo, hi = starts[target], starts[target + 1]
        aim = lo + 8 * ((hi - lo) // 16) - 8 * 4
        self.restart_at = None

        async def restart():
            # Poll the write index (one word per 391 bus cycles) and stop the port once it
            # has reached the aim; the words still in the front end's FIFO are written
            # before the stop takes effect, so the segment starts a few words later.
            for _ in range(4000):
                w = await self.rd(BAND0 + R_WIDX_LO)
                if w >= aim:
                    break
                await self.cycles("clk_bus", 100)
            ctrl_addr, ctrl_en = self.enable
            await self.wr(ctrl_addr, ctrl_en & ~1)
            await self.cycles("clk_bus", GAP_BUS)
            await self.wr(ctrl_addr, ctrl_en)
            self.restart_at = w

        sched = [(tm.SCHED_BASE + schm.R_SLOT_MIN, 1), (tm.SCHED_BASE + schm.R_SLOT_MAX, 1)]
        self.enable = tm.fe_writes(port, cfg["fe_taps_per_phase"])[1]
        got, wr = await self.run_tracking([(port, sig)], [ch], prof, sched_writes=sched,
                                          wait_epochs={CHAN: target + 1}, during=restart)
        x = await self.rd(BAND0 + R_SEG_SIDX_LO)
        disc = await self.rd(BAND0 + R_DISC_COUNT)
        if disc != 2:
            self.error(f"DISC_COUNT {disc}, expected 2 (stream start and restart)")
        if not (lo < x < hi - 8 and x % 8 == 0):
            self.error(f"the restart's segment starts at {x}, not at a slot start inside epoch "
                       f"{target} ({lo} .. {hi}; write index {self.restart_at} at the stop)")
        exp = {CHAN: model(disc=x)}
        if len(exp[CHAN]) != target + 1 or not trkm.unpack_record(
                exp[CHAN][-1].beats)["overrun"]:
            self.error(f"model: {len(exp[CHAN])} epochs, the last not OVERRUN")
        nxt = self.check_records(exp, got, {CHAN: target + 1})
        if nxt[CHAN] != target + 1 or len(got) != target + 1:
            self.error(f"{len(got)} records in ring 0, expected {target + 1} (the channel "
                       f"tracked on across the discontinuity at {x})")
        st = await self.check_chan_counts(CHAN, nxt[CHAN], exp[CHAN], state=tm.ST_OVERRUN)
        if not st & tm.STATUS_OVERRUN:
            self.error(f"channel {CHAN}: STATUS 0x{st:08x} without the OVERRUN bit")
        rec = trkm.unpack_record(exp[CHAN][-1].beats)
        if rec["tag_sidx"] != x:
            self.error(f"model: OVERRUN record at {rec['tag_sidx']}, segment start {x}")
        mask = await self.rd(tm.SCHED_BASE + schm.R_OVR_MASK)
        if mask != 1 << CHAN:
            self.error(f"OVR_MASK0 0x{mask:08x}, expected 0x{1 << CHAN:08x}")
        ovr = await self.rd(tm.SCHED_BASE + schm.R_OVERRUNS)
        if ovr != 0:
            self.error(f"OVERRUNS {ovr}: the channel was never behind the writer (expected 0 "
                       f"overrun slots; the overrun came from the read port)")
        rd_ovr = await self.rd(tm.SBUF_BASE + R_RD_OVERRUN)
        rd_cnt = await self.rd(tm.SBUF_BASE + R_RD_OVR_COUNT)
        if rd_ovr & 1 != 1 or rd_cnt != 1:
            self.error(f"lane read port: RD_OVERRUN 0x{rd_ovr:x}, RD_OVR_COUNT {rd_cnt}, "
                       f"expected bit 0 and 1 overrun word")
        irq = await self.rd(tm.IRQ_STATUS)
        lines = await self.rd(tm.IRQ_LINES)
        for b, name in ((tm.IRQB_CHAN_OVERRUN, "CHAN_OVERRUN"),
                        (tm.IRQB_SBUF_OVERRUN, "SBUF_OVERRUN")):
            if not irq & (1 << b):
                self.error(f"IRQ_STATUS 0x{irq:08x} without {name}")
        if not (lines >> tm.IRQ_LINE_ERROR) & 1 or not int(self.dut.irq.value) >> 3 & 1:
            self.error(f"ERROR interrupt line low (IRQ_LINES 0x{lines:x})")
        self.logger.info(f"TOP_TRK_SEG_RESTART: segment start {x} in epoch {target} "
                         f"({lo} .. {hi}), write index {self.restart_at} at the stop; "
                         f"{nxt[CHAN]} records bit-exact, the last OVERRUN at {x}; "
                         f"IRQ_STATUS 0x{irq:08x}")
        await self.measure(f"seg_restart {self.cfg_name}")
