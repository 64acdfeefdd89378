"""Sample-buffer model (acg_sbuf), from the sample-buffer chapter of the specification
(doc/units/sbuf.rst): write index, segments (base index, base time, discontinuity count),
stored codes, and the checker rules for read streams (valid data, waiting, overwrite and
discontinuity overrun, stream length).

Cycles are core-clock cycles numbered by the caller. A word presented on the write port in
cycle t is counted in the write index from cycle t + 2 (W(t) of the chapter).
"""

from dataclasses import dataclass

from .smp import SMP_PER_WORD

SIDX_MASK = (1 << 48) - 1
PREFETCH = 8
WR_TO_W = 2  # cycles from wr_valid_i to the new write index on wstat_o
WR_TO_DATA = 5  # cycles from wr_valid_i to the earliest data_valid_o of a word reading it

# Register offsets from BASE_ADDR.
SBUF_CONFIG = 0x000
RD_BUSY = 0x004
RD_OVERRUN = 0x008
RD_OVR_COUNT = 0x040
BAND = 0x100
BAND_STRIDE = 0x40
WIDX_LO = 0x00
WIDX_HI = 0x04
SEG_SIDX_LO = 0x08
SEG_SIDX_HI = 0x0C
SEG_TIME_LO = 0x10
SEG_TIME_HI = 0x14
DISC_COUNT = 0x18
TMAP = 0x1C
STATUS = 0x20
STATUS_ACTIVE = 1
STATUS_DISC = 2


# Read priorities: a background port refused age(cfg) consecutive cycles is served first.
AGE_BANKS = 15  # two or more banks
AGE_ONE_BANK = 255  # one bank
LANE_MAIN_MIN = 0.98  # lanes with two or more banks: one word a cycle


def num_readers(cfg):
    return cfg["num_lanes"] + 2


def age(cfg):
    """Ageing limit AGE of a configuration (sample-buffer chapter, read priorities)."""
    return AGE_BANKS if cfg["sbuf_banks"] >= 2 else AGE_ONE_BANK


def guaranteed_words(cfg, port, span, writes):
    """Words a port is guaranteed to deliver over a span of `span` cycles in which the band's
    writer wrote `writes` words, with every port streaming continuously (sample-buffer
    chapter, read priorities: guaranteed read rates)."""
    lim = age(cfg)
    if port < cfg["num_lanes"]:
        if cfg["sbuf_banks"] >= 2:
            return LANE_MAIN_MIN * span
        return span - writes - 2 * -(-span // (lim + 1))
    return (span - writes) // (lim + 2) - 1


def config_reg(cfg):
    """SBUF_CONFIG value of a configuration."""
    v = cfg["num_ports"] & 7
    v |= (1 if cfg["smp_bits"] == 4 else 0) << 3
    v |= (num_readers(cfg) & 0xF) << 4
    v |= (cfg["sbuf_words"].bit_length() - 1) << 8
    v |= (cfg["sbuf_banks"].bit_length() - 1) << 13
    v |= PREFETCH << 16
    return v


def stored_mask(smp_bits):
    """Per-sample byte mask of what the buffer keeps (2-bit: sign and mag[2] of I and Q)."""
    return 0xFF if smp_bits == 4 else 0xCC


@dataclass
class WrittenWord:
    smp: int
    ttag: int
    disc: int
    cycle: int  # cycle in which it was presented on wr_valid_i
    seg_start: bool


class BandModel:
    """One band buffer: the words written, in order, with their write cycles."""

    def __init__(self, words, smp_bits):
        self.N = words
        self.mask = stored_mask(smp_bits)
        self.words = []
        self.seg_sidx = 0
        self.seg_time = 0
        self.disc_count = 0
        self.disc_sticky = False
        self.seg_starts = []  # sample indices of segment starts

    def reset(self):
        self.__init__(self.N, 4 if self.mask == 0xFF else 2)

    def write(self, smp, ttag, disc, cycle):
        first = not self.words
        seg = bool(disc) or first
        w_idx = 8 * len(self.words)
        if seg:
            self.seg_sidx = w_idx
            self.seg_time = ttag
            self.seg_starts.append(w_idx)
        if disc:
            self.disc_count += 1
            self.disc_sticky = True
        self.words.append(WrittenWord(int(smp), int(ttag), int(disc), cycle, seg))

    def w_at(self, cycle):
        """Write index W in a cycle (words presented at cycles <= cycle - 2)."""
        lo, hi = 0, len(self.words)
        while lo < hi:
            mid = (lo + hi) // 2
            if self.words[mid].cycle + WR_TO_W <= cycle:
                lo = mid + 1
            else:
                hi = mid
        return 8 * lo

    def active_at(self, cycle):
        return self.w_at(cycle) > 0

    def sample(self, idx):
        """Stored iq byte of sample idx (must be written)."""
        w = self.words[idx // SMP_PER_WORD]
        return ((w.smp >> (8 * (idx % SMP_PER_WORD))) & 0xFF) & self.mask

    def expected_smp(self, start):
        """64-bit smp field of the aligned word starting at sample index start."""
        v = 0
        for k in range(SMP_PER_WORD):
            v |= self.sample(start + k) << (8 * k)
        return v

    def written_cycle(self, idx):
        """Cycle in which the word holding sample idx was presented."""
        return self.words[idx // SMP_PER_WORD].cycle

    def seg_in(self, lo, hi):
        """First segment start D with lo < D <= hi, or None."""
        for d in self.seg_starts:
            if lo < d <= hi:
                return d
        return None


@dataclass
class ReadCmd:
    band: int
    start: int
    words: int
    cont: int = 0  # continuation: a segment start at 'start' itself ends the stream


def check_stream(band, cmd, accept_cycle, taken, num_bands, cancelled=False):
    """Check one finished read stream against the checker rules of the chapter.

    band: BandModel of cmd.band (None if the band does not exist); taken: list of
    (cycle, smp, overrun, last) for every word taken, in order. cancelled: the port's cancel
    ended the stream (Read ports, Cancel): the words taken before the cancel cycle are a
    prefix of the stream, none of them last, and any number of them (also none) is correct.
    Returns a list of error strings (empty when the stream is correct)."""
    errs = []
    if not taken:
        return [] if cancelled else ["stream ended without words"]
    words = cmd.words if cmd.words else 65536
    if cmd.band >= num_bands:
        if len(taken) != 1 or not taken[0][2] or not taken[0][3]:
            errs.append(f"band {cmd.band} does not exist: expected one overrun word with last")
        return errs
    n = band.N
    off = cmd.start % 8
    u = 1 if off else 0
    w0 = cmd.start // 8
    w_a = band.w_at(accept_cycle)
    must_by = None  # an overrun is required at or before this word
    if w_a - 8 * w0 > 8 * n:
        must_by = 0
    # A continuation also sees a segment that starts at its first sample (D = start).
    d = band.seg_in(cmd.start - 1 if cmd.cont else cmd.start, cmd.start + 8 * words - 1)
    seg_word = None
    if d is not None:
        # word k spans D when start < D <= start + 8k + 7: k = ceil((D - start - 7) / 8)
        seg_word = max(0, -(-(d - cmd.start - 7) // 8))
        must_by = seg_word if must_by is None else min(must_by, seg_word)
    for k, (cyc, smp, ovr, last) in enumerate(taken):
        lo = cmd.start + 8 * k
        end = k == len(taken) - 1 and not cancelled
        if last != end:
            errs.append(f"word {k}: last = {last} (stream has {len(taken)} words)")
        if ovr:
            if smp != 0:
                errs.append(f"word {k}: overrun word with non-zero samples 0x{smp:016x}")
            if not end:
                errs.append(f"word {k}: overrun word is not the last one")
            spans = seg_word is not None and k == seg_word
            j = k + u if k >= 1 else 0
            ow = band.w_at(cyc) - 8 * (w0 + j) > 8 * n
            if not (spans or ow):
                errs.append(f"word {k}: overrun not justified (W={band.w_at(cyc)}, start "
                            f"{cmd.start}, no segment start in the word)")
            continue
        if must_by is not None and k >= must_by:
            errs.append(f"word {k}: returned as valid, an overrun was required at or before "
                        f"word {must_by}")
        if lo + 8 > 8 * len(band.words):
            errs.append(f"word {k}: samples {lo} .. {lo + 7} returned before they were written")
            continue
        exp = band.expected_smp(lo)
        if smp != exp:
            errs.append(f"word {k}: samples 0x{smp:016x}, expected 0x{exp:016x} "
                        f"(index {lo})")
        t_wr = band.written_cycle(lo + 7)
        if cyc < t_wr + WR_TO_DATA:
            errs.append(f"word {k}: taken in cycle {cyc}, its last sample was written in "
                        f"cycle {t_wr} (earliest delivery {t_wr + WR_TO_DATA})")
    if cancelled:
        if len(taken) > words:
            errs.append(f"cancelled stream has {len(taken)} words, command asked {words}")
    elif not taken[-1][2] and len(taken) != words:
        errs.append(f"stream without overrun has {len(taken)} words, command asked {words}")
    if taken[-1][2] and len(taken) > words:
        errs.append("stream longer than the command")
    return errs


# --------------------------------------------------------------------------------------------
# Snapshot capture (sample-buffer chapter, section Snapshot capture; formats chapter, section
# Snapshot records)
# --------------------------------------------------------------------------------------------
SNAP_BASE = 0x21000  # block address of the snapshot registers
SNAP_CTRL = 0x00
SNAP_CMD = 0x04
SNAP_BLOCKS = 0x08
SNAP_SIDX_LO = 0x0C
SNAP_SIDX_HI = 0x10
SNAP_TIME_LO = 0x14
SNAP_TIME_HI = 0x18
SNAP_STATUS = 0x1C
SNAP_START_LO = 0x20
SNAP_START_HI = 0x24
SNAP_TTAG_LO = 0x28
SNAP_TTAG_HI = 0x2C
SNAP_SAMPLES = 0x30
SNAP_DROP = 0x34
CMD_START = 1
CMD_ABORT = 2
MODE_NOW, MODE_SIDX, MODE_TIME, MODE_TCAP = 0, 1, 2, 3
ST_IDLE, ST_ARMED, ST_RUNNING, ST_DONE = 0, 1, 2, 3
END_COMPLETE, END_OVERRUN, END_ABORTED = 0, 1, 2
TYPE_HDR, TYPE_DATA, TYPE_END = 0x04, 0x05, 0x06
REC_BEATS = 15
REC_SAMPLES = 240
CMD_WORDS = 30
TIME_MASK = (1 << 64) - 1


def seg_at(band, cycle):
    """(SEG_SIDX, SEG_TIME) of a band in a cycle: the last segment whose first word is counted
    in the write index by then."""
    sidx, stime = 0, 0
    for k, w in enumerate(band.words):
        if w.cycle + WR_TO_W > cycle:
            break
        if w.seg_start:
            sidx, stime = 8 * k, w.ttag
    return sidx, stime


def map_time(t, seg_sidx, seg_time, decim, gdelay):
    """Start index of a time start: the first sample of the segment at or after time t."""
    decim = decim or 1
    d = t + gdelay - seg_time
    if d <= 0:
        return seg_sidx
    return (seg_sidx + -(-d // decim)) & SIDX_MASK


def start_ttag(s, seg_sidx, seg_time, decim, gdelay):
    """(TTAG, TTAG_VALID) of a start index."""
    if s < seg_sidx:
        return 0, 0
    return (seg_time + (s - seg_sidx) * (decim or 1) - gdelay) & TIME_MASK, 1


def split_records(beats):
    """Group record beats [(last, data), ...] into records (lists of 128-bit data)."""
    recs, cur = [], []
    for last, data in beats:
        cur.append(data)
        if last:
            recs.append(cur)
            cur = []
    return recs, cur


def fld(v, lo, w):
    return (v >> lo) & ((1 << w) - 1)


def check_capture(recs, exp, band):
    """Check the records one capture presented, in order, against the expectation `exp`
    (dict: snap_id, mode, band, blocks, start, ttag, ttag_valid, trig, decim, end; optional
    samples, drops, records). Samples are compared with the band model. Returns (errors,
    summary dict with the end record's fields)."""
    errs = []
    summary = {}
    if not recs:
        return ["no records"], summary
    hdr = recs[0]
    if len(hdr) != 2 or fld(hdr[0], 0, 8) != TYPE_HDR or fld(hdr[0], 8, 4) != 1:
        errs.append(f"first record is not a 2-beat header: {[hex(b) for b in hdr]}")
        return errs, summary
    h0, h1 = hdr
    want = {"mode": (12, 2), "band": (14, 2), "snap_id": (16, 8), "ttag_valid": (24, 1),
            "blocks": (32, 24), "start": (64, 48), "decim": (112, 16)}
    for k, (lo, w) in want.items():
        if fld(h0, lo, w) != exp[k] & ((1 << w) - 1):
            errs.append(f"header {k} = {fld(h0, lo, w)}, expected {exp[k]}")
    if fld(h0, 25, 7) or fld(h0, 56, 8):
        errs.append("header reserved bits not 0")
    if fld(h1, 0, 64) != exp["ttag"]:
        errs.append(f"header TTAG = {fld(h1, 0, 64)}, expected {exp['ttag']}")
    if fld(h1, 64, 64) != exp["trig"] & TIME_MASK:
        errs.append(f"header TRIG_TIME = {fld(h1, 64, 64)}, expected {exp['trig']}")
    end = recs[-1]
    if len(end) != 1 or fld(end[0], 0, 8) != TYPE_END:
        errs.append("last record is not an end record")
        return errs, summary
    e = end[0]
    summary = {"end": fld(e, 12, 2), "samples": fld(e, 32, 32), "drops": fld(e, 64, 32),
               "records": fld(e, 96, 32)}
    if fld(e, 8, 4) != 0 or fld(e, 16, 8) != exp["snap_id"]:
        errs.append(f"end record LEN_M1 {fld(e, 8, 4)}, SNAP_ID {fld(e, 16, 8)}")
    if summary["end"] != exp["end"]:
        errs.append(f"end code {summary['end']}, expected {exp['end']}")
    total = 16 * exp["blocks"]
    samples = summary["samples"]
    if exp["end"] == END_COMPLETE and samples != total:
        errs.append(f"complete capture with SAMPLES {samples}, expected {total}")
    if samples % 8 or samples > total:
        errs.append(f"SAMPLES {samples} not a multiple of 8 or above {total}")
    for k in ("samples", "drops", "records"):
        if k in exp and exp[k] is not None and summary[k] != exp[k]:
            errs.append(f"end record {k} = {summary[k]}, expected {exp[k]}")
    data = recs[1:-1]
    n_exp = -(-samples // REC_SAMPLES)  # a record is opened by its first word
    if len(data) != summary["records"]:
        errs.append(f"{len(data)} data records, end record says {summary['records']}")
    if len(data) != n_exp:
        errs.append(f"{len(data)} data records for {samples} samples, expected {n_exp}")
    bad = 0
    for seq, rec in enumerate(data):
        b0 = rec[0]
        n = min(REC_BEATS, exp["blocks"] - REC_BEATS * seq)
        first = (exp["start"] + REC_SAMPLES * seq) & SIDX_MASK
        if (fld(b0, 0, 8) != TYPE_DATA or fld(b0, 8, 4) != n or fld(b0, 16, 8) !=
                exp["snap_id"] or fld(b0, 32, 32) != seq or fld(b0, 64, 48) != first or
                len(rec) != n + 1 or fld(b0, 12, 4) or fld(b0, 24, 8) or fld(b0, 112, 16)):
            errs.append(f"data record {seq}: header 0x{b0:032x}, {len(rec)} beats; expected "
                        f"LEN_M1 {n}, FIRST_SIDX {first}")
            continue
        for p, beat in enumerate(rec[1:]):
            for j in range(16):
                pos = REC_SAMPLES * seq + 16 * p + j
                got = fld(beat, 8 * j, 8)
                want_s = band.sample(exp["start"] + pos) if pos < samples else 0
                if got != want_s:
                    bad += 1
                    if bad <= 5:
                        errs.append(f"data record {seq} beat {p + 1} sample {j} (index "
                                    f"{exp['start'] + pos}): 0x{got:02x}, expected "
                                    f"0x{want_s:02x}")
    if bad > 5:
        errs.append(f"{bad} sample mismatches in all")
    summary["data_records"] = len(data)
    return errs, summary
