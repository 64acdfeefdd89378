"""Top level, spectrum record on the snapshot ring: RF port 0 at 81.84 Msps with two
satellites and a CW tone at +2.2 MHz over the noise, front end decimating by 4; the port's
monitor on (one capture a group, the shortest repetition interval R of the configuration,
detection ratio 16); ring 3 (RING_SNAP) started; CMD.DUMP written right after the enable, so
group 1 is dumped. Checked: ring 3 holds exactly the dump's max(1, N / 32) spectrum records,
each beat equal to the model's (dv/acg_model/fe_intf.py: the monitor on the port's levels, the
formats chapter's record: TYPE 7, LEN_M1, PORT 0, DUMP_ID 0, SEQ, GROUP 1, FLOOR, L, the bins'
P); the strongest bin of the record's spectrum is the tone's (round(f N / 81.84 MHz),
independently of the model); DUMP_CNT 1, DUMP_BUSY 0; ring 3 dropped nothing; no error
interrupt but the port's interference bit (DETECT is unmasked). Prints TOP_INTF_DUMP."""

import numpy as np
import pyuvm

from acg_env.top_snap_env import RING3, TopSnapTestBase
from acg_env.top_trk_env import R_DROP
from acg_model import fe as fem
from acg_model import fe_intf as fi
from acg_model import signal as sg
from acg_model import top as tm

F_TONE = 2.2e6
FE0 = tm.FE_BASE


@pyuvm.test()
class TopIntfDump(TopSnapTestBase):
    SEED = 7201
    WATCHDOG_CYCLES = 400000

    async def body(self):
        cfg = self.cfg
        npts = cfg["fe_mon_points"]
        r = fi.mon_int_min(npts)
        n = r + npts + 2000
        sats = [sg.gps_l1ca(3, code_phase=100.5, doppler_hz=1200.0, cn0_dbhz=50.0),
                sg.gps_l1ca(9, code_phase=700.2, doppler_hz=-800.0, cn0_dbhz=48.0)]
        sig = sg.composite(sats, n, bits=cfg["smp_bits"], seed=23,
                           interference=[sg.Tone(F_TONE, 3.0, phase=0.4)])
        port, _, _, _ = self.make_stream(64, 5)
        mon = fi.IntfStatic(mon_en=1, avg=0, mon_int=r, det_ratio=0x100)
        await self.wr(tm.IRQ_ENABLE, 0xFFFF_00F0)
        await self.start_ring3()
        await self.wr(FE0 + fi.MON_CTRL, mon.mon_ctrl_reg())
        await self.wr(FE0 + fi.MON_INT, mon.mon_int)
        await self.wr(FE0 + fi.DET_RATIO, mon.det_ratio)
        await self.start_port(port)
        await self.wr(FE0 + fem.CMD, fi.CMD_DUMP)
        self.send(0, sig)
        await self.drain_driver(40)
        # the transform and the dump finish within a few thousand sample cycles
        for _ in range(100):
            st = await self.rd(FE0 + fi.INTF_STAT)
            cnt = await self.rd(FE0 + fi.DUMP_CNT)
            if cnt >= 1 and not st & (1 << 9):
                break
            await self.drain_driver(200)
        await self.wait_dma_idle(20000)  # ring 3 has no coalescing wait (burst_tmo 0)
        recs, wr = await self.read_ring3()
        # the model: the monitor on the port's levels (no blanking), accepted sample m being
        # sample m of the stream (the port is enabled before the stream is sent)
        self.check_sent(0, sig)
        xi, _ = fem.unpack(sig.i_code, cfg["smp_bits"] == 2)
        xq, _ = fem.unpack(sig.q_code, cfg["smp_bits"] == 2)
        groups = fi.monitor(xi, xq, npts, mon)
        if not groups:
            self.error("model: no monitor group in the stream")
            return
        g = groups[0]
        exp = fi.spectrum_records(g.number, g.det["floor"], g.power, 0, 0, npts)
        got = [b for t, b in recs]
        types = [t for t, _ in recs]
        if len(got) != len(exp) or any(t != fi.SPEC_TYPE for t in types):
            self.error(f"ring 3: {len(got)} records of types {types}, {len(exp)} spectrum "
                       f"records expected")
        for k, (e, x) in enumerate(zip(exp, got)):
            if e != x:
                d = [b for b in range(min(len(e), len(x))) if e[b] != x[b]]
                self.error(f"spectrum record {k}: beats {d[:4]} differ (beat 0 0x{x[0]:032x}, "
                           f"model 0x{e[0]:032x})")
        # strongest bin of the record's own spectrum, independently of the model
        pw = []
        for x in got:
            for q in range(1, len(x)):
                pw += [(x[q] >> (32 * i)) & ((1 << 29) - 1) for i in range(4)]
        b_tone = int(round(F_TONE * npts / sg.FS_PORT)) % npts
        b_max = int(np.argmax(pw)) if pw else None
        if b_max != b_tone:
            self.error(f"strongest bin of the dumped spectrum {b_max}, the tone's {b_tone}")
        cnt = await self.rd(FE0 + fi.DUMP_CNT)
        st = await self.rd(FE0 + fi.INTF_STAT)
        if cnt != 1 or st & (1 << 9):
            self.error(f"DUMP_CNT {cnt}, INTF_STAT 0x{st:08x}: one dump done expected")
        drop = await self.rd(RING3 + R_DROP)
        if drop:
            self.error(f"ring 3 DROP {drop}")
        irq = await self.rd(tm.IRQ_STATUS)
        if irq & 0xFFFF_0000 & ~(0xF << 28):
            self.error(f"error interrupt status 0x{irq:08x}")
        self.logger.info(f"TOP_INTF_DUMP cfg={self.cfg_name}: {len(got)} spectrum records in "
                         f"ring 3 (WR_IDX 0x{wr:x}), group {g.number}, floor {g.det['floor']}, "
                         f"strongest bin {b_max} (tone {b_tone}), IRQ_STATUS 0x{irq:08x}")
