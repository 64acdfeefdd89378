"""Loop state readback racing the update's state write: the host reads a channel's loop state
(registers at 0x92000 + 0x20 c) in the cycles around that channel's write-back, when the
engine writes the channel's loop state into the state RAM. On the idle engine, one message
alone gives the offer-to-write-back time L; then for each offset d from -6 to +6 a message of
the channel is offered and one readback word is requested in cycle offer + L + d (the words
in turn). Each read must answer OKAY with the word of before the update or the word of after
it (model), never a mix or an undefined value; the state RAM's wrapper forbids a read of the
address written in the same cycle (acg_ram_1r1w assertion), so an engine that lets the
readback through in the write's cycle fails here. Every message is checked bit-exact."""

import cocotb
import pyuvm
from cocotb.triggers import RisingEdge

from acg_env.trk_env import Close, TrkTestBase
from acg_env.trk_stim import rand_cfg, rand_profile, rand_rsp, rand_sums, rint
from acg_model import trk as tm

MASK32 = (1 << 32) - 1
RB_NAMES = ["A_LO", "A_HI", "V_LO", "V_HI", "CI_LO", "CI_HI", "PREV_I", "PREV_Q"]
OFFSETS = range(-6, 7)


@pyuvm.test()
class TrkRbRace(TrkTestBase):
    SEED = 5247
    WATCHDOG_CYCLES = 60000

    def message(self, ch, epoch):
        rng = self.rng
        c = rand_cfg(rng, self.F, self.NPROF)
        self.chan_cfg[ch] = c
        msg = dict(acc=rand_sums(rng, c, self.F, "scale"), sat=0, tag_sidx=3000 * (epoch + 1),
                   tag_cp_frac=0, tag_cp_idx=0, tag_sec_idx=0, tag_car_phase=0,
                   car_fw=rint(rng, -(1 << 28), 1 << 28) & MASK32 if epoch == 0 else self.fw,
                   code_step=0x4000_0000, epoch_cnt=epoch, chan=ch, gen=2, band=0,
                   first=int(epoch == 0), resume=0, overrun=0, cfg_err=0)
        return Close(msg=msg, pess=int(rng.integers(0, 2)), on_wb=self.on_wb)

    def on_wb(self, _test, cl):
        self.fw = cl.post.wb["car_fw"]

    async def read_at(self, ch, w, cycle, out):
        while self.cycle < cycle - 1:
            await RisingEdge(self.dut.clk_i)
        old = self.model.state[ch].readback()[w]
        v, err = await self.reg.read(tm.STATE_RB_BASE + tm.STATE_RB_STRIDE * ch + 4 * w)
        out.append((w, v, err, old))

    async def body(self):
        rng = self.rng
        for p in range(self.NPROF):
            await self.load_profile(p, rand_profile(rng))
        self.rsp_policy = lambda cl: rand_rsp(rng, cl)
        ch = self.NCH - 1
        epoch = 0
        cl = self.message(ch, epoch)
        self.offer(cl, lane=0)
        await self.run()
        lat = cl.wb_cycle - cl.offer_cycle
        for k, d in enumerate(OFFSETS):
            epoch += 1
            cl = self.message(ch, epoch)
            w = k % 8
            got = []
            self.offer(cl, lane=0)
            # the offer is in the loop's next cycle
            task = cocotb.start_soon(self.read_at(ch, w, self.cycle + 1 + lat + d, got))
            await self.run()
            await task
            new = self.model.state[ch].readback()[w]
            self.cov("rb_race")
            for w_, v, err, old in got:
                if err:
                    self.error(f"offset {d}: readback {RB_NAMES[w_]} answered err")
                elif v not in (old, new):
                    self.error(f"offset {d} from the write-back: {RB_NAMES[w_]} read 0x{v:08x}, "
                               f"expected 0x{old:08x} (before the update) or 0x{new:08x} "
                               f"(after it)")
        self.logger.info(f"offer to write-back {lat} cycles; readbacks at write-back "
                         f"{min(OFFSETS)} .. +{max(OFFSETS)} cycles")
        await self.check_state_readback([ch])
