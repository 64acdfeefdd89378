"""Channel-start latency: contexts with INIT_PENDING presented to an idle generator, the
cycles from the take (the first cycle of nxt_valid_i) to nxt_ready_o against the bound of the
code-generator chapter (Channel start): ready in T + 3 + N with N <= ceil((X + 32) / 8) + the
restarts in the run, X = (P - 8) mod CODE_LEN; the restarts (code end, short cycles) are
counted here from the LFSR definition. The longest codes (GPS L5 with its XA short cycle,
Galileo E5a; 10,230 chips, X = 10,229) must be ready within 1,288 cycles. Each channel then
runs slots (started again under load) with every finger value checked against the model."""

import math

import pyuvm
from cocotb.triggers import ReadOnly, RisingEdge

from acg_env.codegen_env import (CodegenTestBase, ca_cfg, e5a_cfg, l5_cfg, prompt_fingers,
                                 round_robin)
from acg_model import codegen as cg
from acg_model import codes

PREP_CYCLES = 3  # take, step multiples and tap rows, LFSR position (chapter)
START_CHIPS = 8  # chips a cycle of the start run
LONG_CODE_LIMIT = 1288  # ready within this many cycles for a 10,230-chip code


def start_restarts(cfg, run):
    """Restarts in the first `run` steps from code index 0: both registers at the code end,
    a register with SHORT != 0 when its count of chips since its last restart reaches
    SHORT. Each one can end a cycle of the run early."""
    count = 0
    idx = 0
    cnt = [0, 0]
    shorts = [cfg.l1_short, cfg.l2_short]
    for _ in range(run):
        idx += 1
        code_rst = idx == cfg.code_len
        if code_rst:
            idx = 0
        hit = code_rst
        for r in range(2):
            cnt[r] += 1
            if code_rst or (shorts[r] and cnt[r] == shorts[r]):
                cnt[r] = 0
                hit = True
        count += int(hit)
    return count


@pyuvm.test()
class CodegenStart(CodegenTestBase):
    SEED = 7106
    WATCHDOG_CYCLES = 60000

    async def measure_start(self, ch):
        """Present ch's context to the idle generator; return the cycles from the take to
        nxt_ready_o, then make it active with no word (swap_i alone)."""
        d = self.dut
        # A swapped-out bank drains for 2 cycles before it is free: present the context
        # only when a bank is free, so that the take is in the first cycle.
        for _ in range(4):
            await RisingEdge(d.clk_i)
        st_v, cfg_v = self.pack_context(ch)
        d.nxt_state_i.value = st_v
        d.nxt_cfg_i.value = cfg_v
        d.nxt_valid_i.value = 1
        cycles = 0
        while True:
            await ReadOnly()
            if int(d.nxt_ready_o.value):
                break
            await RisingEdge(d.clk_i)
            cycles += 1
            if cycles > 4 * LONG_CODE_LIMIT:
                self.error(f"{ch.name}: not ready after {cycles} cycles")
                break
        await RisingEdge(d.clk_i)
        d.nxt_valid_i.value = 0
        d.swap_i.value = 1
        await RisingEdge(d.clk_i)
        d.swap_i.value = 0
        return cycles

    async def body(self):
        extra = [cg.strobe_taps("early", 1), cg.strobe_taps("late", 1)]
        fing = prompt_fingers(self.F, extra)
        xb = codes.random_state(13, 61)
        r2 = codes.random_state(14, 62)
        short = cg.CodeCfg(code_len=77, epoch_chips=77,
                           l1_fb=cg.stage_mask([3, 14]), l1_out=cg.stage_mask([14]),
                           l1_init=0x2A5B, l1_short=3,
                           l2_fb=cg.stage_mask([1, 5, 14]), l2_out=cg.stage_mask([9, 14]),
                           l2_init=0x1C3D, l2_short=11, fingers=fing)
        cases = [
            ("L5_x10229", l5_cfg(xb, fingers=fing), 7, codes.gps_l5_primary(xb)),
            ("E5a_x10229", e5a_cfg(r2, fingers=fing), 7, codes.galileo_e5a_primary(r2)),
            ("L5_x8185", l5_cfg(xb, fingers=fing), 8193, codes.gps_l5_primary(xb)),
            ("E5a_x0", e5a_cfg(r2, fingers=fing), 8, codes.galileo_e5a_primary(r2)),
            ("CA_x1022", ca_cfg(5, fingers=fing), 7, codes.gps_ca(5)),
            ("CA_x1000", ca_cfg(5, fingers=fing), 1008, codes.gps_ca(5)),
            ("short3", short, 40, None),
        ]
        chans = []
        for name, cfg, cp, ref in cases:
            st = cg.CodeState(cp_frac=int(self.rng.integers(0, 1 << 32)), cp_idx=cp,
                              ep_chip=cp % cfg.epoch_chips, code_step=0xE000_0000)
            ch = self.channel(name, cfg, st, ref_code=ref)
            x = (cp - 8) % cfg.code_len
            run = x + 32
            bound = PREP_CYCLES + math.ceil(run / START_CHIPS) + start_restarts(cfg, run)
            got = await self.measure_start(ch)
            self.logger.info(f"{name}: X = {x}, ready {got} cycles after the take "
                             f"(bound {bound})")
            if got > bound:
                self.error(f"{name}: ready {got} cycles after the take, bound {bound}")
            if cfg.code_len == codes.L5_LEN and got > LONG_CODE_LIMIT:
                self.error(f"{name}: ready {got} cycles after the take, more than "
                           f"{LONG_CODE_LIMIT} for a {cfg.code_len}-chip code")
            chans.append(ch)
        # Function: the same starts under load (the next context prepares while the active
        # one runs), every word against the model, prompt chips against the references.
        await self.run_slots(round_robin(chans, 40, self.rng, 10, 40))
        self.logger.info(f"{self.words_checked} words checked, {self.slots_done} slots")
