"""Overrun: a buffer word with overrun = 1 in the middle of a slot (it ends the stream: not
accumulated, the open epoch closes with OVERRUN at the last sample processed, the slot end
reports overrun) and a grant of kind OVERRUN (no stream: the epoch closes with the
accumulators as loaded), between normal slots of other channels. An overrun word as the first
word of a NORMAL slot comes twice: on a continuation (cont = 1, the channel's second slot:
what the sample buffer sends when a segment starts at the slot's first sample) and on a
channel's first slot, loaded with INIT_PENDING (the lane chapter: the write-back carries the
loaded code state and INIT_PENDING). The continuation and the OVERRUN grant each follow a
slot of another channel whose code state reaches the write-back register only after they
have ended, so neither may take it. The stopped channels get no further slot. Close
messages, write-back, slot ends and the read commands' cont bit against the lane model."""

import pyuvm

from acg_env.lane_env import LaneTestBase, PlannedSlot, plan_round_robin, rand_code_state
from lane.lane_common import ca_cfg, tracking_fingers


@pyuvm.test()
class LaneOverrun(LaneTestBase):
    SEED = 8106
    WATCHDOG_CYCLES = 40000
    WB_READY_PROB = 0.7
    SB_CMD_EARLY = 2  # a slot's first word may follow the previous slot's last word at once

    async def body(self):
        rng = self.rng
        self.band_samples(0, 816)
        chans = []
        for k in range(5):
            cc = ca_cfg(20 + k, fingers=tracking_fingers(self.F))
            cs = rand_code_state(rng, 1023, 1023, 0xA000_0000)
            st = self.new_state(k + 7, cs, int(rng.integers(0, 1 << 32)), -(1 << 21),
                                int(rng.integers(0, 300)))
            chans.append(self.channel(60 + k, f"ovr{k}", cc, st))
        a, b, c, e, f = chans
        plan = plan_round_robin(chans[:4], 1, rng, 20, 40)
        # The slots without a word (e, c) follow a slot of b, whose code state is still on its
        # way to the write-back register when they end.
        plan += [PlannedSlot(ch=a, words=30, overrun_at=11),
                 PlannedSlot(ch=b, words=25),
                 PlannedSlot(ch=e, words=30, overrun_at=0),
                 PlannedSlot(ch=b, words=25),
                 PlannedSlot(ch=c, words=20, kind=1),
                 PlannedSlot(ch=f, words=30, overrun_at=0),
                 PlannedSlot(ch=b, words=25)]
        await self.run_slots(plan)
        self.logger.info(f"{self.slots_done} slots, {self.closes} epochs closed")
        if self.closes < 4:
            self.error(f"only {self.closes} overrun closes checked")
        conts = [(gs.ch.name, gs.cont) for gs in self.slot_log if gs.kind == 0]
        if ("ovr3", 1) not in conts or ("ovr4", 0) not in conts:
            self.error(f"read commands by cont: {conts}")
