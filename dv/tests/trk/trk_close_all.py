"""Every channel of the configuration closes its epoch in the same cycle, several rounds in a
row: each lane offers its share back to back from one cycle (one message a lane at a time,
the closest to "all at once" that the close interface allows), in the first round with FIRST
epochs, then with the loop state of the round before. Measured per channel: epoch close to NCO
write-back (the lane's offer to the write-back, plus the lane's 9 cycles from the boundary
word to the message), and the engine's cycles per update: the gaps between consecutive
write-backs while messages wait (minimum, mean, maximum) and the whole round's span divided by
the channels. Checked: every channel's close to write-back within DP_ITER_BOUND (1,500 core
cycles, the requirements' target, acg_pkg) in both datapath forms, every message bit-exact
against the model. Prints TRK_CLOSE_ALL with the form, the figures and the bound, and one line
with each channel's worst close to write-back."""

import pyuvm

from acg_env.trk_env import Close, TrkTestBase
from acg_env.trk_stim import rand_cfg, rand_profile, rand_rsp, rand_sums, rint
from acg_model import cfg as acg_cfg

MASK32 = (1 << 32) - 1
LANE_CYCLES = 9  # lane: boundary word to epoch-close message (lane chapter)
ROUNDS = 3


@pyuvm.test()
class TrkCloseAll(TrkTestBase):
    SEED = 4811
    WATCHDOG_CYCLES = 40000

    def make(self, ch, epoch):
        rng = self.rng
        c = rand_cfg(rng, self.F, self.NPROF)
        self.chan_cfg[ch] = c
        msg = dict(acc=rand_sums(rng, c, self.F), sat=0, tag_sidx=2000 * (epoch + 1) + ch,
                   tag_cp_frac=rint(rng, 0, MASK32), tag_cp_idx=0, tag_sec_idx=0,
                   tag_car_phase=rint(rng, 0, MASK32),
                   car_fw=rint(rng, -(1 << 28), 1 << 28) & MASK32, code_step=0x4000_0000,
                   epoch_cnt=epoch, chan=ch, gen=3, band=0, first=int(epoch == 0), resume=0,
                   overrun=0, cfg_err=0)
        return Close(msg=msg, pess=int(rng.integers(0, 2)) if epoch else 0)

    async def body(self):
        rng = self.rng
        for p in range(self.NPROF):
            await self.load_profile(p, rand_profile(rng))
        self.rsp_policy = lambda cl: rand_rsp(rng, cl)
        bound = acg_cfg.DP_ITER_BOUND
        worst_ch = [0] * self.NCH
        per_round = []
        for r in range(ROUNDS):
            burst = [self.make(ch, r) for ch in range(self.NCH)]
            t0 = self.cycle + 1
            for cl in burst:
                self.offer(cl, lane=cl.msg["chan"] % self.NL)
            await self.run(limit=4 * bound)
            if any(cl.wb_cycle is None for cl in burst):
                self.error(f"round {r}: {sum(cl.wb_cycle is None for cl in burst)} messages "
                           f"without a write-back")
                return
            if min(cl.offer_cycle for cl in burst) != t0:
                self.error(f"round {r}: first offer in cycle {min(c.offer_cycle for c in burst)}"
                           f", expected {t0}")
            for cl in burst:
                lat = cl.wb_cycle - t0 + LANE_CYCLES
                ch = cl.msg["chan"]
                worst_ch[ch] = max(worst_ch[ch], lat)
            wbs = sorted(cl.wb_cycle for cl in burst)
            gaps = [b - a for a, b in zip(wbs, wbs[1:])]
            span = wbs[-1] - min(cl.accept_cycle for cl in burst)
            per_round.append(dict(worst=max(cl.wb_cycle - t0 for cl in burst) + LANE_CYCLES,
                                  first=wbs[0] - t0 + LANE_CYCLES, gaps=gaps,
                                  per_update=span / self.NCH))
        worst = max(worst_ch)
        gaps = [g for pr in per_round for g in pr["gaps"]]
        gmin, gmax = (min(gaps), max(gaps)) if gaps else (0, 0)
        gmean = sum(gaps) / len(gaps) if gaps else 0.0
        upd = max(pr["per_update"] for pr in per_round)
        self.logger.info(
            f"TRK_CLOSE_ALL cfg={self.cfg_name} form={self.form} channels={self.NCH} "
            f"rounds={ROUNDS}: worst epoch close to NCO write-back {worst} cycles (lane "
            f"{LANE_CYCLES} included; bound DP_ITER_BOUND {bound}); first write-back of a "
            f"round {min(pr['first'] for pr in per_round)}; cycles per update (consecutive "
            f"write-backs) min {gmin} mean {gmean:.2f} max {gmax}, round span per channel "
            f"{upd:.2f}; worst per round {[pr['worst'] for pr in per_round]}")
        self.logger.info(f"TRK_CLOSE_ALL per channel worst close to write-back: "
                         f"{' '.join(f'{c}:{w}' for c, w in enumerate(worst_ch))}")
        over = [c for c, w in enumerate(worst_ch) if w > bound]
        if over:
            self.error(f"{len(over)} channels above the {bound}-cycle bound, e.g. "
                       f"{[(c, worst_ch[c]) for c in over[:6]]}")
        if len(self.done) != ROUNDS * self.NCH:
            self.error(f"{len(self.done)} write-backs, expected {ROUNDS * self.NCH}")
        await self.check_state_readback(range(self.NCH))
