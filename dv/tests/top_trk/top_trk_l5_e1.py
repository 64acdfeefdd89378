"""Top level, main configuration, two bands and two lanes at once: Galileo E1 OS on RF port 0
(decimation 20, 4.092 Msps) tracked on its pilot E1-C, a memory code loaded into slot 2
through the code-RAM window, BOC(1,1), CS25 secondary code wiped off with SEC_EN (the channel
starts near the end of a primary period, so the secondary index steps from chip 1 to chip 2
inside the run, where the code changes sign); GPS L5 I5 on RF port 1 (decimation 4, 20.46
Msps), dual-LFSR code (XA short-cycled at 8190), loop profile 1. Both channels close their
loops together; every record in ring 0 is compared bit for bit with the model (records of the
two channels interleave in the ring; each channel's own records must be its epochs in order).
Checked also: both lanes took words (scheduler WORDS counters), the lanes that served the L5
channel (hierarchy grants), EPOCH_CNT and LAST_TAG of both channels, no error interrupt.
Measurements on the TOP_TRK_MEAS line.
"""

import cocotb
import pyuvm
from cocotb.triggers import ReadOnly, RisingEdge

from acg_env import top_trk_stim as stim
from acg_env.top_trk_env import TopTrkTestBase
from acg_model import codes
from acg_model import signal as sg
from acg_model import top as tm
from acg_model import trk as trkm

CH_E1 = 5
CH_L5 = 9
SLOT = 2
GRANT_CONT_W = 1  # acg_slot_grant_t: cont, the top field
CHAN_ID_W = 7  # acg_slot_grant_t: chan, the field below cont
XB_I = [1, 0, 1, 1, 0, 0, 1, 0, 1, 0, 1, 1, 1]
XB_Q = [0, 1, 1, 0, 1, 0, 1, 1, 0, 0, 1, 0, 1]
N_E1 = 12


@pyuvm.test()
class TopTrkL5E1(TopTrkTestBase):
    SEED = 6201
    WATCHDOG_CYCLES = 150000
    RING = tm.RingSetup(base=0x0_8000_0000, size_log2=16, burst_len=16, burst_tmo=1000,
                        irq_count=4, irq_tmo=3000)

    async def body(self):
        self.require_tracking()
        cfg = self.cfg
        if cfg["num_ports"] < 2 or cfg["num_lanes"] < 2:
            raise AssertionError("the L5/E1 test needs two ports and two lanes")
        p0 = stim.make_port(self.cfg_name, cfg, 0, 20, seed=3)
        p1 = stim.make_port(self.cfg_name, cfg, 1, 4, seed=4)
        e1 = sg.galileo_e1(21, code_phase=codes.E1_LEN + 3800.3, doppler_hz=-1200.0,
                           cn0_dbhz=60)
        l5 = sg.gps_l5(XB_I, XB_Q, code_phase=500.7, doppler_hz=2100.0, cn0_dbhz=58)
        ch_e = stim.e1c_channel(CH_E1, 0, p0, cfg, e1, 96, SLOT)
        ch_l = stim.l5_channel(CH_L5, 1, p1, cfg, l5, XB_I, 200)
        ch_l.trk.profile = 1
        sig0, s0i, s0q = stim.rf_stream(p0, [e1], 96 + N_E1 * ch_e.lane.epoch_samples + 40,
                                        cfg, seed=12)
        n1 = len(sig0.i_code) // p1.static.decim - 40
        sig1, s1i, s1q = stim.rf_stream(p1, [l5], n1, cfg, seed=13)
        mem = {SLOT: codes.memory_code(codes.E1_LEN, 22)}  # E1-C primary of galileo_e1(21)
        profs = {0: stim.profile(p0.fs, 44 / sg.CHIP_L1),
                 1: stim.profile(p1.fs, 110 / sg.CHIP_L5)}
        plist = [profs.get(k, trkm.Profile()) for k in range(trkm.nprof(cfg["num_chan"]))]
        exp = {CH_E1: tm.ChannelModel(ch_e, self.hw, plist, cfg["num_chan"], mem=mem)
               .run(s0i, s0q),
               CH_L5: tm.ChannelModel(ch_l, self.hw, plist, cfg["num_chan"]).run(s1i, s1q)}
        secs = [trkm.unpack_record(e.beats)["tag_sec_idx"] for e in exp[CH_E1]]
        if len(set(secs)) < 2:
            self.error(f"stimulus: E1 secondary index does not step ({secs})")
        cocotb.start_soon(self.grant_monitor())
        got, wr = await self.run_tracking(
            [(p0, sig0), (p1, sig1)], [ch_e, ch_l], profs, code_slots=[(SLOT, mem[SLOT])],
            wait_epochs={CH_E1: len(exp[CH_E1]) - 2, CH_L5: len(exp[CH_L5]) - 3})
        nxt = self.check_records(exp, got, stim.min_records(exp, 3))
        for c in (CH_E1, CH_L5):
            await self.check_chan_counts(c, nxt[c], exp[c])
        irq = await self.rd(tm.IRQ_STATUS)
        if irq & 0xFFFF_0000:
            self.error(f"error interrupt status 0x{irq:08x}")
        m = await self.measure(f"l5_e1 {self.cfg_name}")
        if min(m["words"]) == 0:
            self.error(f"a lane took no word: WORDS {m['words']}")
        self.logger.info(f"TOP_TRK_L5E1: E1 {nxt[CH_E1]} records, L5 {nxt[CH_L5]} records "
                         f"bit-exact; slots per lane for L5 {self.slots[CH_L5]}, for E1 "
                         f"{self.slots[CH_E1]}; E1 TAG_SEC_IDX {secs[:nxt[CH_E1]]}")
        if not self.slots[CH_L5][1]:
            self.error("no slot of the L5 channel on the second lane")

    async def grant_monitor(self):
        self.slots = {CH_E1: [0, 0], CH_L5: [0, 0]}
        while True:
            await RisingEdge(self.dut.clk_core)
            await ReadOnly()
            for k, ln in enumerate(self.lanes):
                if int(ln.grant_valid_i.value) and int(ln.grant_ready_o.value):
                    # acg_slot_grant_t from its top: cont (1 bit), then chan (CHAN_ID_W)
                    g = ln.grant_i.value
                    c = (int(g) >> (len(g) - GRANT_CONT_W - CHAN_ID_W)) & ((1 << CHAN_ID_W) - 1)
                    if c in self.slots:
                        self.slots[c][k] += 1
