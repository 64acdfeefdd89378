"""Short programmable test codes from the dual LFSR: random 14-stage feedback and output taps,
short cycles on one or both registers, code lengths 32 .. 200, short epochs (so that the
epoch rolls over at every position of the word), code steps from 1/32 chip to almost one chip
per sample, every spacing code 0 .. 7, and random gaps in adv_i. Prompt chips against the
independent Gold generator of acg_model.codes, every finger value and the end-of-slot state
against the model."""

import pyuvm

from acg_env.codegen_env import CodegenTestBase, prompt_fingers, round_robin
from acg_model import codegen as cg
from acg_model import codes


def rand_taps(rng, k):
    return sorted(set(int(x) for x in rng.integers(1, 15, size=k)) | {14})


@pyuvm.test()
class CodegenShort(CodegenTestBase):
    SEED = 7103
    WATCHDOG_CYCLES = 80000

    async def body(self):
        rng = self.rng
        chans = []
        # Steps of simple ratios put every boundary of a channel at one word position;
        # the others spread the boundaries over the word.
        steps = [0x0800_0000, 0x9A00_0000, 0x3300_0000, 0xC700_0001, 0xFFFF_FFFF,
                 0x6666_6667, 0xE500_0000, 0x2AAA_AAAB]
        for k in range(8):
            # Software keeps EPOCH_CHIPS a multiple of CODE_LEN or the reverse.
            ep = int(rng.integers(32, 51))
            code_len = ep * int(rng.integers(1, 5))
            if k % 3 == 2:
                code_len, ep = ep + int(rng.integers(0, 40)), 0
                ep = 2 * code_len
            fb1 = rand_taps(rng, 3)
            fb2 = rand_taps(rng, 4)
            out2 = sorted(set(int(x) for x in rng.integers(1, 15, size=2)))
            init1 = codes.random_state(14, 300 + k)
            init2 = codes.random_state(14, 400 + k)
            short1 = int(rng.integers(5, code_len)) if k % 2 == 0 else 0
            short2 = int(rng.integers(3, code_len)) if k % 4 == 1 else 0
            extra = [cg.strobe_taps(s) for s in ("simple", "bipolar", "asym")] + \
                [cg.strobe_taps("early", 8), cg.strobe_taps("late", 7),
                 cg.strobe_taps("early", 2), cg.strobe_taps("late", 2)]
            cfg = cg.CodeCfg(code_len=code_len, epoch_chips=ep,
                             l1_fb=cg.stage_mask(fb1), l1_out=cg.stage_mask([14]),
                             l1_init=cg.state_field(init1), l1_short=short1,
                             l2_fb=cg.stage_mask(fb2), l2_out=cg.stage_mask(out2),
                             l2_init=cg.state_field(init2), l2_short=short2,
                             spacing=k, fingers=prompt_fingers(self.F, extra))
            ref = None
            if short2 == 0:
                ref = codes.gold_code(code_len, fb1, init1, fb2, init2, out_taps2=out2,
                                      stages=14, reset1_at=short1 or None)
            cp = int(rng.integers(0, code_len))
            st = cg.CodeState(cp_frac=int(rng.integers(0, 1 << 32)), cp_idx=cp,
                              ep_chip=int(rng.integers(0, ep)), code_step=steps[k])
            chans.append(self.channel(f"short{k}", cfg, st, ref_code=ref))
        # Directed: the first word of each of these channels has its boundary at r = 1 .. L
        # (the last epoch chip ends after sample r - 1).
        step = (1 << 32) // self.L
        for r in range(1, self.L + 1):
            cfg = cg.CodeCfg(**{**chans[r % 8].cfg.__dict__, "epoch_chips": 32,
                                "code_len": 64})
            st = cg.CodeState(cp_frac=(1 << 32) - r * step, cp_idx=int(rng.integers(0, 64)),
                              ep_chip=31, code_step=step)
            chans.append(self.channel(f"roll_r{r}", cfg, st))
        words = 160 if self.cfg_name == "main" else 200

        # A channel with a reference code is given the words that advance its prompt over
        # its whole code length (code_len chips at code_step / 2^32 chips a sample), so that
        # at least the half that the check below asks for is compared whatever the drawn
        # length: at 1/32 chip a sample (short0) the common word count covers only
        # words * L / 32 chips. The factor 2 covers the words a slot ending at a boundary
        # does not advance.
        def words_of(ch):
            if ch.ref_code is None:
                return words
            per_word = ch.state.code_step * self.L / (1 << 32)
            return max(words, int(ch.cfg.code_len / per_word) + 1)

        await self.run_slots(round_robin(chans, words, rng, 3, 30, adv_gap_prob=0.15,
                                         gap_max=3, words_of=words_of))
        want = set(range(self.L))
        if not want <= self.boundaries:
            self.error(f"epoch rollover positions seen {sorted(self.boundaries)}, "
                       f"expected all of 0 .. {self.L - 1}")
        for ch in chans:
            if ch.ref_code is not None and len(ch.ref_seen) < ch.cfg.code_len // 2:
                self.error(f"{ch.name}: only {len(ch.ref_seen)} reference chips checked")
        self.logger.info(f"{self.words_checked} words checked, {self.slots_done} slots, "
                         f"rollover positions {sorted(self.boundaries)}")
