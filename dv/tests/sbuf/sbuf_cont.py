"""Continuation commands (acg_sbuf_cmd_t.cont; sample-buffer chapter, Read ports,
Discontinuity): on every band a segment starts at D = 8 * 300 (a word with disc = 1), and
segment 0 at index 0 (the first word after reset). Streams on every read port, each checked
here against the count of words and the overrun word the chapter gives, and by the read-port
checker against the model:
* start = D: with cont = 0 the stream is not affected (all its words), with cont = 1 the
  segment start lies in the read and word 0 is an overrun word;
* start = D - 8k (k = 1 .. 3): word k is the overrun word with cont = 0 and with cont = 1;
* unaligned starts with cont = 1: after D (D + 3, D + 5, D + 11) the segment base of the
  first entry lies before 'start', in samples an earlier command read, so no overrun; before
  D (D - 5, D - 13) the word that spans D is the overrun word, as with cont = 0;
* start = D + 8 with cont = 1: no segment start at 'start', no overrun;
* start = 0 (segment 0): no overrun with cont = 0, word 0 overrun with cont = 1.
RD_OVR_COUNT of each port counts the overrun words its streams delivered here."""

import pyuvm

from acg_env.sbuf_env import SbufTestBase, make_words
from acg_model import sbuf as sbm

KD = 300


def cases(d):
    """((start, words, cont), (words delivered, last word overrun)) from the chapter's rule:
    word k is overrun when a segment starts at D with start < D <= start + 8k + 7, or with
    cont = 1 also D = start."""
    out = [((d, 5, 0), (5, 0)), ((d, 5, 1), (1, 1)),
           ((d + 3, 4, 1), (4, 0)), ((d + 5, 4, 1), (4, 0)), ((d + 11, 2, 1), (2, 0)),
           ((d - 5, 3, 1), (1, 1)), ((d - 13, 3, 1), (2, 1)), ((d + 8, 3, 1), (3, 0)),
           ((0, 3, 0), (3, 0)), ((0, 3, 1), (1, 1))]
    for k in (1, 2, 3):
        for cont in (0, 1):
            out.append(((d - 8 * k, k + 3, cont), (k + 1, 1)))
    return out


@pyuvm.test()
class SbufCont(SbufTestBase):
    SEED = 1451
    WATCHDOG_CYCLES = 100000

    async def body(self):
        b = self.bench
        for band in range(b.np):
            b.write_words(band, make_words(self.rng, 600, 100 * band, 160, disc_at={KD}))
        await self.wait_writer()
        await self.cycles(3)
        d = 8 * KD
        todo = cases(d)
        ovr_before = [await self.rd(sbm.RD_OVR_COUNT + 4 * r.port) for r in b.readers]
        ovr_exp = [0] * b.nrd
        for band in range(b.np):
            marks = [len(r.done) for r in b.readers]
            for k, ((start, words, cont), exp) in enumerate(todo):
                port = (k + band) % b.nrd
                b.issue(port, sbm.ReadCmd(band, start, words, cont))
                ovr_exp[port] += exp[1]
            await self.wait_idle()
            done = [x for r, m in zip(b.readers, marks) for x in r.done[m:]]
            got = {(c.start, c.words, c.cont): (len(t), t[-1][2]) for c, _, t, _ in done}
            for key, exp in todo:
                if got.get(key) != exp:
                    self.error(f"band {band}: stream start {key[0]} (segment at {d}), words "
                               f"{key[1]}, cont {key[2]}: (words, overrun) {got.get(key)}, "
                               f"expected {exp}")
        for r in b.readers:
            v = await self.rd(sbm.RD_OVR_COUNT + 4 * r.port)
            if v - ovr_before[r.port] != ovr_exp[r.port]:
                self.error(f"RD_OVR_COUNT_{r.port} counted {v - ovr_before[r.port]} overrun "
                           f"words, {ovr_exp[r.port]} expected")
