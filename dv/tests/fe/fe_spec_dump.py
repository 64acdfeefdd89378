"""Spectrum dump at the conditioner's dump port: monitor on (one capture a group, shortest
interval), a CW tone over the noise; CMD.DUMP right after the enable dumps group 1; a second
CMD.DUMP three quarters of an interval after capture 2 starts (after group 3 has completed,
before capture 3 ends) dumps group 4. Each dump is max(1, N / 32) records of 1 + min(8, N / 4)
beats (formats chapter, Spectrum records: TYPE 7, LEN_M1, PORT 0, DUMP_ID 0 then 1, SEQ,
GROUP, FLOOR, L, the bins' P), compared beat by beat with the model's; INTF_STAT.DUMP_BUSY is
0 and DUMP_CNT 2 at the end."""

import pyuvm
from cocotb.triggers import RisingEdge

from acg_env.fe_intf_env import FeIntfTestBase, default_static, shift_for
from acg_model import fe as fem
from acg_model import fe_intf as fi
from acg_model import signal as sg


@pyuvm.test()
class FeSpecDump(FeIntfTestBase):
    SEED = 2101
    WATCHDOG_CYCLES = 400000

    async def body(self):
        if not self.smon.present():
            raise AssertionError("testbench has no spectrum-dump port (spec_valid, spec_ready, "
                                 "spec_last, spec_data): the test cannot run")
        bits = self.smp_bits
        r = fi.mon_int_min(self.npts)
        n = 5 * r + self.npts
        sig = sg.composite([], n, bits=bits, seed=71,
                           interference=[sg.Tone(2.2e6, 3.0, phase=0.4)])
        st = default_static(self.cfg_name, 20, seed=2)
        st.intf = fi.IntfStatic(mon_en=1, avg=0, mon_int=r, det_ratio=0x100)
        gain, shift = shift_for(self.cfg_name, st, 2.0)
        dyn = fem.FeDynamic(gain=gain, shift=shift)

        async def during(en_edge):
            await self.wr(fem.CMD, fi.CMD_DUMP)
            while self.edge_of(self.fe_reg.last_ready_edge_ps) < en_edge + 2 * r + 3 * r // 4:
                for _ in range(32):
                    await RisingEdge(self.dut.clk_smp)
                await self.rd(fem.STATUS)
            await self.wr(fem.CMD, fi.CMD_DUMP)
            return []

        r0 = len(self.smon.records)
        res = await self.run_intf(st, dyn, sig, during=during, what="spectrum dumps")
        got = self.smon.records[r0:]
        g = res.intf.groups
        exp = []
        for dump_id, num in ((0, 1), (1, 4)):
            grp = g[num - 1]
            exp += fi.spectrum_records(grp.number, grp.det["floor"], grp.power, 0, dump_id,
                                       self.npts)
        if len(got) != len(exp):
            self.error(f"{len(got)} spectrum records at the dump port, {len(exp)} expected")
        for k, (e, x) in enumerate(zip(exp, got)):
            if e != x:
                d = [b for b in range(min(len(e), len(x))) if e[b] != x[b]]
                self.error(f"spectrum record {k}: {len(x)} beats (model {len(e)}), beats "
                           f"{d[:4]} differ; beat 0 0x{x[0]:032x}, model 0x{e[0]:032x}")
        await self.check_reg(fi.DUMP_CNT, 2, "DUMP_CNT")
        st_v = await self.rd(fi.INTF_STAT)
        if st_v & (1 << 9):
            self.error("DUMP_BUSY still set")
        self.logger.info(f"spectrum dumps: {len(got)} records, groups 1 and 4 of {len(g)}")
