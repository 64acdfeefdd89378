"""Top level: the C driver (sw/acg_drv.c, built as a shared library by test_sw.py) runs against
acg_top through AXI4-Lite.

The driver's register hooks are Python callbacks that perform the AXI4-Lite accesses of the
register agent (the driver runs in a cocotb bridge thread, each access resumes the
simulation). Expected results are those of the register map and the unit chapters:
initialization decodes CONFIG_ID; a ring set up in OFF holds the programmed BASE, SIZE,
indices, BURST and threshold registers and runs, a second setup is refused in RUN, and the
ring drains to OFF; a channel claim gives a host-owned IDLE channel, a second claim is
refused (SLVERR), the configured shadow and state registers read back, an update outside
RUN is applied at once, an update with CODE_LEN below 32 is refused, a release frees the
channel; a submitted job is PENDING (HOLD keeps it from starting), a second submit to the
entry is refused, a cancel empties it; interrupt enable, pending and W1C clear; the quiesce
preparation writes QCH_CTRL and JQ_CTRL.HOLD (QCH_CTRL and QCH_ACC_COUNT exist after the
merge of the Q-Channel settings, branch pwrb; until then those steps fail).
"""

import ctypes
import os
from ctypes import CFUNCTYPE, POINTER, Structure, c_int, c_uint32, c_uint64, c_void_p
from pathlib import Path

import pyuvm
from cocotb.task import bridge, resume

from acg_env.regs_env import RegsTestBase

LIB = Path(os.environ.get("ACG_DRV_LIB", "build/sw/libacg_drv.so"))

RD = CFUNCTYPE(c_int, c_void_p, c_uint32, POINTER(c_uint32))
WR = CFUNCTYPE(c_int, c_void_p, c_uint32, c_uint32)
MEM = CFUNCTYPE(None, c_void_p, c_uint64, c_void_p, c_uint32)

ACG_OK, ACG_E_STATE, ACG_E_ARG, ACG_E_EMPTY, ACG_E_REFUSED, ACG_E_AGAIN = 0, -4, -5, -6, -8, -9

# Figures of the register map's CONFIG_ID table and the job queue chapter (JQ_DEPTH)
CFG = {"main": dict(chans=128, fingers=8, ports=4, lanes=2, sections=16, bins=8, depth=16),
       "small": dict(chans=8, fingers=4, ports=1, lanes=1, sections=2, bins=4, depth=4)}


class Hooks(Structure):
    _fields_ = [("rd32", RD), ("wr32", WR), ("mem_rd", MEM), ("ctx", c_void_p)]


class Ring(Structure):
    _fields_ = [("base", c_uint64), ("size_log2", c_uint32), ("rd_idx", c_uint32)]


class Dev(Structure):
    _fields_ = [("hooks", Hooks), ("config_id", c_uint32), ("ports", c_uint32),
                ("smp4", c_uint32), ("chans", c_uint32), ("fingers", c_uint32),
                ("lanes", c_uint32), ("lane8", c_uint32), ("sections", c_uint32),
                ("bins", c_uint32), ("ring", Ring * 4)]


class RingCfg(Structure):
    _fields_ = [(n, c_uint32) for n in ("burst_len", "burst_tmo", "irq_count", "irq_tmo")]


CHAN_CFG_FIELDS = (["code_cfg", "code_len", "epoch_chips", "epoch_samples", "l1_taps",
                    "l1_init", "l2_taps", "l2_init"]
                   + [f"sec_code{k}" for k in range(4)] + [f"finger{f}" for f in range(8)]
                   + ["loop_ctrl", "code_step_nom", "car_aid", "if_fw", "aid_fw", "aid_dfw",
                      "carr_fw_host", "code_step_host"])


class ChanCfg(Structure):
    _fields_ = [(n, c_uint32) for n in CHAN_CFG_FIELDS]


class ChanState(Structure):
    _fields_ = [("next_sidx", c_uint64)] + [(n, c_uint32) for n in (
        "cp_frac", "cp_idx", "sec_idx", "ep_chip", "car_phase", "car_fw", "code_step")]


class Job(Structure):
    _fields_ = [("word", c_uint32 * 15)]


class Qch(Structure):
    _fields_ = [(n, c_uint32) for n in ("state", "deny_cause", "deny_count", "acc_count",
                                        "dma_drained", "jobq_busy")]


# Register addresses (register map and unit chapters)
RING1 = 0x01100 + 0x40
CHAN3 = 0x40000 + 0x300
JQ_DESC0, JQ_GLB = 0x78000, 0x7F000
IRQ = 0x00100


@pyuvm.test()
class SwDriver(RegsTestBase):
    SEED = 911
    WATCHDOG_CYCLES = 400000

    def build_env(self):
        super().build_env()
        self.lib = ctypes.CDLL(str(LIB.resolve()))
        self.n = CFG[self.cfg]

    def expect(self, what, got, exp):
        if got != exp:
            self.error(f"{what}: got {got}, expected {exp}")

    async def body(self):
        rd_axi = resume(self.axil.read32)
        wr_axi = resume(self.axil.write32)

        def rd32(_ctx, addr, val):
            data, r = rd_axi(addr)
            val[0] = data
            return int(r != 0)

        def wr32(_ctx, addr, val):
            return int(wr_axi(addr, val) != 0)

        def mem_rd(_ctx, _addr, buf, length):
            # no ring holds records in this test (the ring reads are checked by test_sw_records)
            ctypes.memset(buf, 0, length)

        self.hooks = Hooks(RD(rd32), WR(wr32), MEM(mem_rd), None)
        await bridge(self.run_driver)()
        await self.check_axil_counts()

    def run_driver(self):
        lib, n = self.lib, self.n
        rd = lambda a: resume(self.axil.read32)(a)[0]  # noqa: E731
        wr = lambda a, v: resume(self.axil.write32)(a, v)  # noqa: E731
        d = Dev()
        ref = ctypes.byref

        # Initialization
        self.expect("acg_init", lib.acg_init(ref(d), ref(self.hooks)), ACG_OK)
        got = dict(chans=d.chans, fingers=d.fingers, ports=d.ports, lanes=d.lanes,
                   sections=d.sections, bins=d.bins)
        exp = {k: n[k] for k in got}
        self.expect("configuration decoded by acg_init", got, exp)
        self.expect("IRQ_ENABLE after acg_init", rd(IRQ + 0x04), 0)

        # Ring 1: setup in OFF, refused in RUN, empty, drained to OFF
        rc = RingCfg(8, 100, 2, 500)
        base = 0x1_2345_6000
        self.expect("acg_ring_setup", lib.acg_ring_setup(ref(d), 1, c_uint64(base), 13, ref(rc)),
                    ACG_OK)
        regs = [rd(RING1 + o) for o in (0x08, 0x0C, 0x10, 0x14, 0x18, 0x1C, 0x20, 0x24)]
        self.expect("ring 1 BASE_LO, BASE_HI, SIZE, WR_IDX, RD_IDX, BURST, IRQ_COUNT, IRQ_TMO",
                    regs, [base & 0xFFFF_F000, base >> 32, 13, 0, 0, (100 << 16) | 8, 2, 500])
        self.expect("ring 1 STATE after setup", rd(RING1 + 0x04) & 3, 1)
        self.expect("acg_ring_setup in RUN",
                    lib.acg_ring_setup(ref(d), 1, c_uint64(base), 13, ref(rc)), ACG_E_STATE)
        avail = c_uint32(99)
        self.expect("acg_ring_avail", (lib.acg_ring_avail(ref(d), 1, ref(avail)), avail.value),
                    (ACG_OK, 0))
        buf = (ctypes.c_uint8 * 256)()
        ln = c_uint32(0)
        self.expect("acg_ring_next on an empty ring", lib.acg_ring_next(ref(d), 1, buf, ref(ln)),
                    ACG_E_EMPTY)
        for _ in range(50):
            r = lib.acg_ring_disable(ref(d), 1)
            if r != ACG_E_AGAIN:
                break
        self.expect("acg_ring_disable", r, ACG_OK)
        self.expect("ring 1 STATE after disable", rd(RING1 + 0x04) & 3, 0)

        # Channel 3: claim, configure, update, release
        self.expect("acg_chan_claim", lib.acg_chan_claim(ref(d), 3), ACG_OK)
        st = rd(CHAN3 + 0x08)
        self.expect("channel 3 OWNER, STATE after claim", (st & 3, (st >> 2) & 7), (1, 1))
        self.expect("second acg_chan_claim", lib.acg_chan_claim(ref(d), 3), ACG_E_REFUSED)
        cfg = ChanCfg()
        vals = dict(code_cfg=(1 << 14) | (1 << 5), code_len=1023, epoch_chips=1023,
                    epoch_samples=4092, l1_taps=(0x204 << 16) | 0x204, l1_init=0x3FF,
                    l2_taps=(0x3A6 << 16) | 0x22, l2_init=0x3FF, sec_code0=0x1234_5678,
                    finger0=0x18, finger1=0x17, finger2=0x19, loop_ctrl=0x70,
                    code_step_nom=0x4000_0000, car_aid=0x2A8E5, if_fw=0x1000,
                    aid_fw=0x20, aid_dfw=0, carr_fw_host=0, code_step_host=0x4000_0000)
        for k, v in vals.items():
            setattr(cfg, k, v)
        cst = ChanState(0x1_0000_0100, 5, 7, 0, 9, 0x1234, 0x100, 0x4000_0000)
        self.expect("acg_chan_configure", lib.acg_chan_configure(ref(d), 3, ref(cfg), ref(cst)),
                    ACG_OK)
        shadow = {"code_cfg": 0x40, "code_len": 0x44, "epoch_chips": 0x48,
                  "epoch_samples": 0x4C, "l1_taps": 0x50, "l2_init": 0x5C, "sec_code0": 0x60,
                  "finger1": 0x74, "loop_ctrl": 0x90, "car_aid": 0x98, "if_fw": 0x9C,
                  "aid_fw": 0xA0}
        for k, off in shadow.items():
            self.expect(f"channel 3 shadow {k}", rd(CHAN3 + off), vals[k])
        state = [rd(CHAN3 + o) for o in (0xC0, 0xC4, 0xC8, 0xCC, 0xD0, 0xD4, 0xD8, 0xDC)]
        self.expect("channel 3 state registers", state,
                    [0x100, 1, 5, 7, 9, 0x1234, 0x100, 0x4000_0000])
        cfg.code_len = 2046
        self.expect("acg_chan_update in IDLE", lib.acg_chan_update(ref(d), 3, ref(cfg)), ACG_OK)
        for _ in range(50):
            r = lib.acg_chan_update_done(ref(d), 3)
            if r != ACG_E_AGAIN:
                break
        self.expect("acg_chan_update_done", r, ACG_OK)
        wr(CHAN3 + 0x04, 1)  # CTRL.RD_ACTIVE: read the active bank
        self.expect("channel 3 active CODE_LEN after the update", rd(CHAN3 + 0x44), 2046)
        wr(CHAN3 + 0x04, 0)
        cfg.code_len = 16
        self.expect("acg_chan_update with CODE_LEN 16", lib.acg_chan_update(ref(d), 3, ref(cfg)),
                    ACG_E_REFUSED)
        self.expect("channel 3 CFG_ERR after the refused update", (rd(CHAN3 + 0x08) >> 18) & 1,
                    1)
        self.expect("acg_chan_release", lib.acg_chan_release(ref(d), 3), ACG_OK)
        self.expect("channel 3 STATE after release", (rd(CHAN3 + 0x08) >> 2) & 7, 0)
        self.expect("acg_chan_configure of a FREE channel",
                    lib.acg_chan_configure(ref(d), 3, ref(cfg), ref(cst)), ACG_E_STATE)

        # Job: submitted while HOLD keeps the queue from starting it, refused twice, cancelled
        wr(JQ_GLB + 0x04, 1)
        job = Job()
        words = [(5 << 1) | (0x2A << 16), (1023 << 8), 0x204_0204, 0x3FF, 0x3A6_0022, 0x3FF,
                 (64 << 16), 0, 0x100, (1 << 24) | (4 << 8) | 1, 0, 0, 0x0100_0100, 0x4000_0000,
                 2]
        for i, w in enumerate(words):
            job.word[i] = w
        self.expect("acg_job_submit", lib.acg_job_submit(ref(d), 0, ref(job)), ACG_OK)
        self.expect("JQ_PENDING after submit", rd(JQ_GLB + 0x0C), 1)
        self.expect("descriptor 0 state after submit", rd(JQ_DESC0 + 0x3C) & 3, 1)
        self.expect("descriptor 0 CODE_CFG", rd(JQ_DESC0 + 0x04), words[1])
        self.expect("descriptor 0 CTRL (VALID reads 1 while PENDING)", rd(JQ_DESC0),
                    words[0] | 1)
        self.expect("second acg_job_submit", lib.acg_job_submit(ref(d), 0, ref(job)),
                    ACG_E_STATE)
        self.expect("acg_job_submit beyond JQ_DEPTH",
                    lib.acg_job_submit(ref(d), n["depth"], ref(job)), ACG_E_ARG)
        self.expect("acg_job_cancel", lib.acg_job_cancel(ref(d), 0), ACG_OK)
        self.expect("JQ_PENDING after cancel", rd(JQ_GLB + 0x0C), 0)
        self.expect("JQ_CANCELLED after cancel", rd(JQ_GLB + 0x2C), 1)

        # Interrupts: IRQ_SET raises JOB_DONE; enable, pending, clear
        wr(IRQ + 0x0C, 1)
        pend = c_uint32(99)
        self.expect("acg_irq_pending, disabled",
                    (lib.acg_irq_pending(ref(d), ref(pend)), pend.value), (ACG_OK, 0))
        self.expect("acg_irq_enable", lib.acg_irq_enable(ref(d), 1), ACG_OK)
        self.expect("acg_irq_pending, enabled",
                    (lib.acg_irq_pending(ref(d), ref(pend)), pend.value), (ACG_OK, 1))
        self.expect("acg_irq_clear", lib.acg_irq_clear(ref(d), 1), ACG_OK)
        self.expect("IRQ_STATUS after acg_irq_clear", rd(IRQ), 0)
        lib.acg_irq_enable(ref(d), 0)

        # Quiesce preparation (QCH_CTRL and QCH_ACC_COUNT: after the merge of branch pwrb)
        wr(JQ_GLB + 0x04, 0)
        self.expect("acg_quiesce_prepare (needs QCH_CTRL, branch pwrb)",
                    lib.acg_quiesce_prepare(ref(d), 0), ACG_OK)
        self.expect("JQ_CTRL.HOLD after acg_quiesce_prepare", rd(JQ_GLB + 0x04), 1)
        q = Qch()
        self.expect("acg_quiesce_status (needs QCH_ACC_COUNT, branch pwrb)",
                    (lib.acg_quiesce_status(ref(d), ref(q)), q.state, q.deny_count),
                    (ACG_OK, 0, 0))
        self.expect("acg_quiesce_resume", lib.acg_quiesce_resume(ref(d)), ACG_OK)
        self.expect("JQ_CTRL.HOLD after acg_quiesce_resume", rd(JQ_GLB + 0x04), 0)
