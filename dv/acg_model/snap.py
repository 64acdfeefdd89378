"""Snapshot-capture model: the start index and time tag of a capture (trigger modes NOW, SIDX,
TIME, TCAP with the exact time mapping), and the ring-3 records it writes (header, data
records of up to 240 samples, end record) from the band samples of the front-end model.

Written from the sample-buffer chapter (section Snapshot capture) and the formats chapter
(section Snapshot records). A capture's samples are the band samples that the front-end and
sample-buffer models give for the band (dv/acg_model/top.py band_samples), stored as the
buffer keeps them (smallest configuration: mag[1:0] = 0).
"""

from dataclasses import dataclass, field

MASK32 = (1 << 32) - 1
MASK48 = (1 << 48) - 1
MASK64 = (1 << 64) - 1

# Registers (0x21000 block, offsets), as the sample-buffer model names them
from .sbuf import (CMD_ABORT, CMD_START, SNAP_BASE, SNAP_BLOCKS, SNAP_CMD,  # noqa: E402,F401
                   SNAP_CTRL, SNAP_DROP, SNAP_SAMPLES, SNAP_SIDX_HI, SNAP_SIDX_LO,
                   SNAP_START_HI, SNAP_START_LO, SNAP_STATUS, SNAP_TIME_HI, SNAP_TIME_LO,
                   SNAP_TTAG_HI, SNAP_TTAG_LO)

ST_IDLE, ST_ARMED, ST_RUNNING, ST_DONE = range(4)
STATUS_OVERRUN = 1 << 8
STATUS_ABORTED = 1 << 9
STATUS_DROPPED = 1 << 10
STATUS_TTAG_VALID = 1 << 11

from .sbuf import MODE_NOW, MODE_SIDX, MODE_TCAP, MODE_TIME  # noqa: E402,F401
END_COMPLETE, END_OVERRUN, END_ABORT = range(3)
TYPE_HDR = 0x04
TYPE_DATA = 0x05
TYPE_END = 0x06
REC_SAMPLES = 240  # samples of a full data record (15 beats of 16)
BEAT_SAMPLES = 16


def ctrl(mode, band):
    return (mode & 3) | (band & 3) << 4


def status_state(v):
    return v & 3


def status_id(v):
    return (v >> 16) & 0xFF


def s64(x):
    x &= MASK64
    return x - (1 << 64) if x >> 63 else x


def map_time(t, seg_sidx, seg_time, decim, gdelay):
    """Start index of a time T: the first sample of the current segment at or after T
    (D = T + GDELAY - SEG_TIME as a signed value; DECIM 0 acts as 1)."""
    dec = decim if decim else 1
    d = s64(t) + gdelay - s64(seg_time)
    if d <= 0:
        return seg_sidx & MASK48
    return (seg_sidx + -(-d // dec)) & MASK48


def start_ttag(s, seg_sidx, seg_time, decim, gdelay):
    """(TTAG, TTAG_VALID) of start index s."""
    dec = decim if decim else 1
    if s < seg_sidx:
        return 0, 0
    return (seg_time + (s - seg_sidx) * dec - gdelay) & MASK64, 1


@dataclass
class Capture:
    """One capture as the host programs it and the start values the trigger gives."""

    snap_id: int
    mode: int
    band: int
    blocks: int
    start: int  # start index S
    ttag: int = 0
    ttag_valid: int = 0
    decim: int = 1
    trig_time: int = 0
    extra: dict = field(default_factory=dict)

    @property
    def samples(self):
        return BEAT_SAMPLES * self.blocks

    def n_records(self):
        return -(-self.samples // REC_SAMPLES)


def header(c):
    b0 = (TYPE_HDR | 1 << 8 | (c.mode & 3) << 12 | (c.band & 3) << 14 | (c.snap_id & 0xFF) << 16
          | (c.ttag_valid & 1) << 24 | (c.blocks & 0xFFFFFF) << 32 | (c.start & MASK48) << 64
          | (c.decim & 0xFFFF) << 112)
    b1 = (c.ttag & MASK64) | (c.trig_time & MASK64) << 64
    return [b0, b1]


def sample_byte(i_code, q_code, smp_bits):
    v = (int(i_code) & 0xF) << 4 | (int(q_code) & 0xF)
    return v & (0xFF if smp_bits == 4 else 0xCC)


def data_record(c, seq, smp_i, smp_q, smp_bits, valid=None):
    """Data record seq of a capture: header beat and n data beats; valid = number of samples
    of the record that were received (the rest are zero padding), None for all."""
    first = c.start + REC_SAMPLES * seq
    n_smp = min(REC_SAMPLES, c.samples - REC_SAMPLES * seq)
    n = -(-n_smp // BEAT_SAMPLES)
    b0 = (TYPE_DATA | (n & 0xF) << 8 | (c.snap_id & 0xFF) << 16 | (seq & MASK32) << 32
          | (first & MASK48) << 64)
    beats = [b0]
    for p in range(n):
        v = 0
        for j in range(BEAT_SAMPLES):
            k = BEAT_SAMPLES * p + j
            if valid is not None and k >= valid:
                continue
            idx = first + k
            v |= sample_byte(smp_i[idx], smp_q[idx], smp_bits) << (8 * j)
        beats.append(v)
    return beats


def end_record(c, end, samples, drops, records):
    return [TYPE_END | (end & 3) << 12 | (c.snap_id & 0xFF) << 16 | (samples & MASK32) << 32
            | (drops & MASK32) << 64 | (records & MASK32) << 96]


def records(c, smp_i, smp_q, smp_bits, end=END_COMPLETE, samples=None, drops=0):
    """The records of a capture in ring order: header, data records, end record. samples:
    samples received (a stopped capture: records up to the one that holds the last received
    sample, that one padded), None for a complete capture."""
    got = c.samples if samples is None else samples
    out = [("hdr", header(c))]
    n_rec = c.n_records() if samples is None else -(-got // REC_SAMPLES)
    for seq in range(n_rec):
        valid = None
        if samples is not None and got < REC_SAMPLES * (seq + 1):
            valid = got - REC_SAMPLES * seq
        out.append((("data", seq), data_record(c, seq, smp_i, smp_q, smp_bits, valid)))
    out.append(("end", end_record(c, end, got, drops, n_rec)))
    return out


def split_records(beats):
    """Ring-3 memory as 128-bit beats (ring order) to records by their LEN_M1 fields:
    list of (type, beats)."""
    out = []
    k = 0
    while k < len(beats):
        b0 = beats[k]
        typ = b0 & 0xFF
        n = ((b0 >> 8) & 0xF) + 1
        out.append((typ, beats[k:k + n]))
        k += n
    return out


def rec_fields(beats):
    """Decoded fields of beat 0 (and beat 1 of a header)."""
    b0 = beats[0]
    typ = b0 & 0xFF
    f = dict(type=typ, len_m1=(b0 >> 8) & 0xF, snap_id=(b0 >> 16) & 0xFF)
    if typ == TYPE_HDR:
        f.update(mode=(b0 >> 12) & 3, band=(b0 >> 14) & 3, ttag_valid=(b0 >> 24) & 1,
                 blocks=(b0 >> 32) & 0xFFFFFF, start=(b0 >> 64) & MASK48,
                 decim=(b0 >> 112) & 0xFFFF)
        if len(beats) > 1:
            f.update(ttag=beats[1] & MASK64, trig_time=beats[1] >> 64)
    elif typ == TYPE_DATA:
        f.update(seq=(b0 >> 32) & MASK32, first=(b0 >> 64) & MASK48)
    elif typ == TYPE_END:
        f.update(end=(b0 >> 12) & 3, samples=(b0 >> 32) & MASK32, drops=(b0 >> 64) & MASK32,
                 records=(b0 >> 96) & MASK32)
    return f


def self_check():
    """Time mapping and record layouts on small cases worked by hand."""
    # D = 1000 + 5 - 900 = 105, DECIM 4: ceil(105 / 4) = 27
    assert map_time(1000, 64, 900, 4, 5) == 91
    assert map_time(800, 64, 900, 4, 5) == 64
    assert map_time(1000, 64, 900, 0, 5) == 64 + 105
    tt, v = start_ttag(91, 64, 900, 4, 5)
    assert v == 1 and tt == 900 + 27 * 4 - 5 and 1000 <= tt < 1004
    assert start_ttag(10, 64, 900, 4, 5) == (0, 0)
    smp_i = [k & 0xF for k in range(2000)]
    smp_q = [(k >> 4) & 0xF for k in range(2000)]
    c = Capture(snap_id=1, mode=MODE_SIDX, band=0, blocks=31, start=100)
    recs = records(c, smp_i, smp_q, 4)
    assert [r[0] for r in recs] == ["hdr", ("data", 0), ("data", 1), ("data", 2), "end"]
    assert len(recs[1][1]) == 16 and len(recs[3][1]) == 1 + 1  # 496 = 240 + 240 + 16
    f = rec_fields(recs[2][1])
    assert f["seq"] == 1 and f["first"] == 340 and f["len_m1"] == 15
    assert (recs[1][1][1] & 0xFF) == sample_byte(smp_i[100], smp_q[100], 4)
    e = rec_fields(recs[-1][1])
    assert e["samples"] == 496 and e["records"] == 3 and e["end"] == 0
    flat = [b for _, bs in recs for b in bs]
    assert [t for t, _ in split_records(flat)] == [4, 5, 5, 5, 6]
    part = records(c, smp_i, smp_q, 2, end=END_OVERRUN, samples=248)
    assert len(part) == 4 and (part[2][1][1] >> 64) == 0  # samples 248 .. 255 padded 0
    assert sample_byte(0xF, 0xB, 2) == 0xC8
    return True
