Sample buffer
=============

The sample buffer (``rtl/sbuf``, top module ``acg_sbuf``) stores each front-end port's
stream of packed sample words in a circular band buffer and serves several readers that
address the buffers by sample index at independent offsets. It runs on the core clock only.
This chapter is the specification that the reference model and the unit testbench are written
from; the RTL implements it.

.. contents::
   :local:

Function
--------

* One band buffer per front-end port (``CFG.num_ports`` bands). Band ``b`` is written by the
  words that arrive on write port ``b``. The buffer never back-pressures a writer.
* Each band buffer holds the most recent ``N = CFG.sbuf_words`` words of eight samples. It is
  split into ``B = CFG.sbuf_banks`` single-port RAM banks interleaved by word address. A write
  has absolute priority over every read of its bank.
* Each band keeps a write sample index ``W`` of ``acg_pkg::SIDX_W`` = 48 bits, wider than the
  buffer, so a sample index is never ambiguous. ``W`` starts at 0 at reset and advances by 8
  per word written.
* ``NUM_RD = CFG.num_lanes + 2`` read ports: ports ``0 .. num_lanes - 1`` serve the correlator
  lanes, port ``num_lanes`` the acquisition reader, port ``num_lanes + 1`` the snapshot
  reader. Every port can read every band (crossbar). A read command asks for a number of
  eight-sample words starting at any sample index; the port aligns the samples, waits for
  samples that are not yet written, and flags words that were overwritten or that span a
  stream discontinuity (overrun).
* Registers report the write index, the current segment's base index and base time, the
  discontinuity count, per-reader overrun counters and status; a per-band time-mapping
  register (decimation, group delay) is kept for software.

Configuration figures
---------------------

================================== ========================= =========================
Quantity                           main (``ACG_CFG_MAIN``)   smallest (``ACG_CFG_SMALL``)
================================== ========================= =========================
bands (``num_ports``)              4                         1
bits per sample component ``SB``   4                         2
words per band ``N``               8,192                     2,048
samples per band ``8N``            65,536                    16,384
banks per band ``B``               4 (2,048 words each)      1 (2,048 words)
RAM word width ``16 SB + 1``       65 bits                   33 bits
sample storage per band            64 KiB                    8 KiB
RAM instances (``acg_ram_sp``)     16                        1
read ports ``NUM_RD``              4 (lane 0, lane 1,        3 (lane 0, acquisition,
                                   acquisition, snapshot)    snapshot)
prefetch depth ``P`` per port      8 words                   8 words
================================== ========================= =========================

Module structure
----------------

================== ==============================================================
Module             Function
================== ==============================================================
acg_sbuf           top: writers, bank arbiters and RAMs, read ports, registers
acg_sbuf_writer    one per band: input register, packing, write index, segment
                   base, discontinuity count, writer status
acg_sbuf_bank_arb  one per bank: write-first fixed-priority arbitration of the
                   read requests (two per port), RAM control
acg_sbuf_reader    one per read port: command, distance to the writer, RAM read
                   issue, return path, prefetch FIFO
acg_sbuf_align     inside each reader: sample alignment, overrun and
                   discontinuity marking, end of stream
acg_sbuf_regs      register block
================== ==============================================================

Parameters
----------

============ ========================== =====================================================
Parameter    Default                    Meaning
============ ========================== =====================================================
CFG          ``acg_pkg::ACG_CFG_MAIN``  configuration (``num_ports``, ``smp_bits``,
                                        ``num_lanes``, ``sbuf_words``, ``sbuf_banks``)
req_t        ``acg_pkg::acg_reg_req_t`` register request type
rsp_t        ``acg_pkg::acg_reg_rsp_t`` register response type
BASE_ADDR    20'h2_0000                 byte address of the unit's register range
============ ========================== =====================================================

The configuration is checked at elaboration (``acg_pkg::cfg_ok``); in addition
``sbuf_words / sbuf_banks`` must be at least 2.

Ports
-----

All signals are in the core clock domain. ``NP = CFG.num_ports``.

================= ==== ================================ ======================================
Port              Dir  Type / width                     Function
================= ==== ================================ ======================================
*Clock, reset*
clk_i             in   1                                core clock
rst_ni            in   1                                active-low asynchronous reset
                                                        (released synchronously to clk_i)
*Write ports*                                           one per band
wr_valid_i        in   [NP-1:0]                         a word arrives on band b
wr_ready_o        out  [NP-1:0]                         always 1 (never back-pressures)
wr_word_i         in   ``acg_sword_t`` [NP-1:0]         eight samples, time tag, disc flag
*Writer status*                                         one per band
wstat_o           out  ``acg_sbuf_wstat_t`` [NP-1:0]    write index and active flag, every
                                                        cycle
*Read ports*                                            one per read port
cmd_valid_i       in   [NUM_RD-1:0]                     read command valid
cmd_ready_o       out  [NUM_RD-1:0]                     read command accepted
cmd_i             in   ``acg_sbuf_cmd_t`` [NUM_RD-1:0]  band, start sample index, words
data_valid_o      out  [NUM_RD-1:0]                     aligned word valid
data_ready_i      in   [NUM_RD-1:0]                     consumer takes the word
data_o            out  ``acg_sbuf_data_t`` [NUM_RD-1:0] eight samples, overrun, last
*Register port*
reg_req_i         in   req_t                            register request
reg_rsp_o         out  rsp_t                            register response
*Events*
overrun_evt_o     out  1                                one-cycle pulse: a read port delivered
                                                        an overrun word
================= ==== ================================ ======================================

``overrun_evt_o`` goes to the interrupt controller as source ``IRQB_SBUF_OVERRUN``.

Write path
----------

Timing. A word presented with ``wr_valid_i[b] = 1`` in cycle ``t`` is registered at the end of
``t``, written into its bank in cycle ``t + 1`` (the write always wins the bank), and counted
in the write index at the end of ``t + 1``: ``wstat_o[b].wr_sidx`` shows the new value from
cycle ``t + 2``, and from that cycle the word can be read. A band can take one word every
cycle.

Write index. ``W`` (``wstat_o[b].wr_sidx``) is the sample index of the next sample to be
written; all samples with index below ``W`` are in the RAM (or were, and have been
overwritten). The word written with write index ``W`` holds samples ``W .. W + 7``
(``smp[0]`` is sample ``W``). ``W`` is always a multiple of 8. ``wstat_o[b].active`` is 0
after reset and 1 from the cycle in which ``W`` first becomes non-zero.

Words dropped by the front end do not take sample indices: the index space is the sequence
of words written, and a gap in time is marked only by the discontinuity.

Segments. A word starts a new segment when its ``disc`` bit is 1 or when it is the first word
written after reset. When such a word is written with write index ``W``:

* the band's segment base index becomes ``W`` and its segment base time becomes the word's
  ``ttag`` (registers SEG_SIDX and SEG_TIME, updated in the same edge as ``W``);
* the segment-start flag is stored with the word in the RAM (bit ``16 SB`` of the RAM word);
* if ``disc = 1``: the discontinuity counter (DISC_COUNT) increments and the band's sticky
  DISC status bit is set. The first word after reset with ``disc = 0`` starts segment 0
  without counting.

Time mapping. Within the current segment, software maps a band sample index ``i`` to
sample-clock time as

  ``t(i) = SEG_TIME + (i - SEG_SIDX) * DECIM - GDELAY``

with DECIM and GDELAY from the band's TMAP register. The buffer stores TMAP for software and
does not use it.

Storage layout
--------------

Word ``w`` of band ``b`` (the word written with write index ``W = 8 w``) is stored at

* bank ``w mod B``,
* row ``(w mod N) / B`` of that bank.

So consecutive words fall in consecutive banks, and word ``w`` shares its RAM location with
words ``w +- N``. Within a RAM word (``SB`` bits per component, sample ``j`` = 0 .. 7):

======================================= =====================================================
RAM word bits                           Contents
======================================= =====================================================
``[2 SB j + 2 SB - 1 : 2 SB j + SB]``   I code of sample j
``[2 SB j + SB - 1 : 2 SB j]``          Q code of sample j
``[16 SB]``                             segment-start flag (1: the word starts a segment)
======================================= =====================================================

Codes. ``SB = 4`` (main): the code is ``{sign, mag[2:0]}`` as in ``acg_smp_code_t``. The main
configuration's bits ``[63:0]`` are thus the packed ``smp`` field of ``acg_sword_t``.
``SB = 2`` (smallest): the code is ``{sign, mag[2]}``; ``mag[1:0]`` of the input are not
stored, and on the read port they are 0.

Read ports
----------

Protocol (as in ``acg_pkg``). A command (``acg_sbuf_cmd_t``: ``band``, ``start``,
``words``) opens a stream of ``words`` aligned words: word ``k`` holds samples
``start + 8k .. start + 8k + 7`` of band ``band``, ``smp[0]`` first. ``last = 1`` marks the
final word of the stream. Both handshakes are valid/ready: a word or command moves in a cycle
with valid and ready both high; ``cmd_valid_i`` and ``cmd_i`` must stay stable until accepted
(asserted); ``data_valid_o`` and ``data_o`` stay stable until taken. ``words`` must be at
least 1 (asserted; a command with ``words = 0`` is served as 65,536 words).

Command acceptance. ``cmd_ready_o[r]`` is 1 while port ``r`` has no stream requesting RAM
entries, which includes the cycles after reset. It falls in the cycle after the command is
accepted and rises again in the cycle after the stream's last entry request (or after the
aligner has ended the stream at an overwritten entry or a discontinuity, below), while the
stream's prefetched words are still being delivered. A consumer that offers the next command
early (the lanes offer it as soon as they hold the next grant) therefore has the next stream's
distance computed and its first entries requested while the previous stream drains: its first
word follows the previous stream's last word on ``data_o`` with no idle cycle whenever the
prefetch FIFO held at least as many words as the next stream's first-word latency. Each entry
carries its stream's offset and parity through the return pipeline, so the aligner switches
streams at the new stream's first entry; at most two streams are open at a port (asserted).

Command to band ``band >= CFG.num_ports``: the stream is one word with ``overrun = 1`` and
``last = 1``.

RAM entries. Let ``off = start mod 8``, ``w0 = floor(start / 8)`` and ``u = 1`` if
``off != 0`` else 0. The port reads the ``words + u`` RAM words ``w0 .. w0 + words - 1 + u``
("entries" ``j = 0 ..``) in order, at most two per cycle (at most one with a single bank, see
cycle behaviour). Output word ``k`` is entry ``k`` if
``u = 0``; if ``u = 1`` it is samples ``off .. 7`` of entry ``k`` followed by samples
``0 .. off - 1`` of entry ``k + 1`` (so ``data_o.smp[i]`` = entry ``k`` sample ``off + i`` for
``off + i < 8``, else entry ``k + 1`` sample ``off + i - 8``). Each entry is read once; the
second entry of word ``k`` is reused as the first entry of word ``k + 1``.

Cycle behaviour. Call ``A`` the cycle in which the command is accepted.

* ``A + 1``, ``A + 2``: the port computes the 46-bit signed distance ``d = W/8 - w0`` (the
  number of words between the writer and entry 0) in two stages of 23 bits.
* ``A + 3``: the distance is loaded into a narrow exact counter and corrected for the words
  written during ``A + 1 .. A + 3``. If entry 0 lies more than ``N`` words ahead of the writer
  (``d < -N``) the port repeats ``A + 1 .. A + 3`` until it does not; this only delays a
  stream whose samples are not yet written anyway.
* From ``A + 4``: in each cycle a RAM request for the next entry, when the entry is written
  (below), the prefetch FIFO has room and the bank is granted. With ``B >= 2`` the port
  requests in the same cycle also the entry after it, which is in the next bank, when that
  entry is written too, the prefetch FIFO has room for both, the stream has at least two
  entries left and the first entry is not entry 0. This second request counts only when the
  first one is granted in the same cycle (entries are read in order); it is withdrawn when
  the writer takes the first request's bank or a request of higher priority (below) asks for
  that bank. So a port can read two entries a cycle and refill its prefetch FIFO after a
  cycle lost to a write or to another port. The RAM is read at the end of the request cycle,
  its output is registered in the next cycle, the aligner writes the aligned words (one or
  two) into the prefetch FIFO in the cycle after that, and the word is at ``data_o`` in the
  following cycle: request in cycle ``t`` gives ``data_valid_o`` in ``t + 3`` at the
  earliest.
* First word latency with the samples written and no bank conflict: ``data_valid_o`` in
  cycle ``A + 7`` when ``off = 0``, ``A + 8`` when ``off != 0``. After that one word per cycle
  while ``data_ready_i`` is high and the banks are free; with ``B >= 2`` words delivered late
  because of lost bank cycles are made up while the prefetch FIFO is below ``P - 1``.
* Writer to reader: a word on ``wr_valid_i`` in cycle ``t`` can be requested from ``t + 2``
  and delivered from ``t + 5``.

Prefetch. Each port has a prefetch FIFO of ``P = 8`` aligned words (two interleaved halves of
``P / 2`` words, so that it takes two words a cycle). A RAM request is made only if the words
in the FIFO plus the entries in flight (requested, not yet through the aligner; at most 4)
are fewer than ``P``, and a second request in the same cycle only if they are at most
``P - 2``. So, when the consumer stalls, the port reads at most ``P``
entries beyond the words already taken, plus the one entry held by the aligner. Precisely:
entry ``j`` is not requested before the consumer has taken output word ``j - u - P``
(for ``j >= u + P``).

Arbitration. Per bank, per cycle, the bank is given to:

1. the band's writer, if it writes this bank in this cycle (absolute priority);
2. otherwise the read request with the lowest index, a port's second request ranking
   directly after its first: lane 0 first, lane 0 second, lane 1 first, lane 1 second, then
   the acquisition reader's and then the snapshot reader's (fixed priority).

A port that loses its bank retries the same entry in the next cycle; a second request granted
while the first is not is a wasted read of its bank and is requested again. The writer takes
one bank access per word: at the front end's highest rate (81.84 Msps, one word every 40 core
cycles) that is 2.5 % of one bank's cycles. A burst of words from the conditioner's FIFO at one
word a cycle takes the banks in turn and, with a single bank, holds off every read for its
duration. Two lanes that stream the same band in the same bank phase collide once and then fall
into different banks. In the main configuration (4 banks) two lanes on one band use on average
2 of the 4 bank accesses a cycle (up to 4 while refilling their prefetch FIFOs) and the
acquisition and snapshot readers share the rest; in the smallest configuration (1 bank) a port
reads one entry a cycle at most, the lane has priority and the other readers use the cycles it
leaves.

Validity rule
-------------

All comparisons are between sample indices of band ``band``. Let ``R(j)`` be the cycle in
which entry ``j`` (RAM word ``w = w0 + j``, samples ``8w .. 8w + 7``) is requested and
``W(t)`` the write index in cycle ``t`` (``wstat_o[band].wr_sidx``).

Waiting. Entry ``j`` is requested only in a cycle with ``8w + 8 <= W(t)``, that is, once all
of its samples are written. Until then the port waits, and ``data_valid_o`` stays low for the
word that needs the entry.

Overwrite. Entry ``j`` is overwritten when ``W(t) - 8w > 8N`` in the cycle ``t`` in which it
would be requested. The port then makes no RAM request for it; the output word that needs
the entry as its last entry, word ``k = max(j - u, 0)``, comes back with ``overrun = 1``.
An entry with ``W(t) - 8w <= 8N`` is read as valid.

In-flight margin: 0 words. The comparison is made in the RAM access cycle itself, on a
word distance that the port keeps exact in every cycle (loaded from the 46-bit subtraction,
then plus 1 for each word written to the band and minus 1 for each entry requested). The
word that a write in cycle ``t`` overwrites is in the bank that the write takes in cycle
``t``, so no read can collect it in that cycle; a read granted in cycle ``t`` collects the
RAM contents at the end of ``t``, and later writes cannot change data already read. No word
overwritten before it was read is ever returned with ``overrun = 0``.

Discontinuity. If entry ``j >= 1`` has the segment-start flag (its first sample ``8w`` is a
segment base index ``D`` with ``start < D``), output word ``k = j - u`` comes back with
``overrun = 1``. In sample indices: output word ``k`` is overrun when a segment starts at an
index ``D`` with ``start < D <= start + 8k + 7``. A stream that starts exactly at a segment
base index, or after it, is not affected. The flag travels with the RAM data, so this rule
does not depend on timing. Because the flag is only seen when the entry returns, the port
may have requested up to five further entries; they are discarded.

Overrun word. ``smp`` all zero (codes 0), ``overrun = 1``, ``last = 1``; it is the last word
of the stream, which thus has ``k + 1`` words instead of ``words``. The port counts it in
RD_OVR_COUNT, sets its RD_OVERRUN bit and pulses ``overrun_evt_o`` in the cycle after the
word is taken (one pulse if several ports deliver overrun words in the same cycle).

Checker rules (for the scoreboard, which does not see ``R(j)``):

* A word with ``overrun = 0`` holds exactly the samples written at its indices (2-bit
  configuration: ``mag[1:0] = 0``).
* An overrun word ``k`` is justified only if word ``k`` spans a segment start (rule above) or
  entry ``j`` satisfies ``W(t) - 8(w0 + j) > 8N`` in the cycle ``t`` in which the word is
  taken, with ``j = k + u`` for ``k >= 1`` and ``j = 0`` for ``k = 0`` (``R(j)`` is never
  later than that cycle, and ``W`` only grows).
* An overrun is required at or before word ``max(j - u, 0)`` if entry ``j`` was already
  overwritten in cycle ``A``, or if a segment start lies in the stream (``W`` only grows, so
  such an entry can never be read).
* Between those bounds the outcome depends on the port's read timing (arbitration and
  prefetch); directed tests keep the stream either at least ``P + 2`` words clear of the
  overwrite point while the consumer runs, or stop the consumer long enough for the writer to
  pass.
* A stream without overrun has exactly ``words`` words with ``last = 1`` on the final one
  only.

Registers
---------

The unit answers byte addresses ``BASE_ADDR .. BASE_ADDR + 0x1FFFF`` (0x20000 - 0x3FFFF in the
block). It follows the block's access rules (``doc/registers.rst``): 32-bit registers, address
bits [1:0] ignored, reads without side effects, ``wstrb`` honoured per byte, writes to RO
registers ignored and answered without error, reserved bits read 0. Any offset not listed
below answers ``err = 1`` (a write then changes nothing); this includes the band blocks of
bands ``b >= CFG.num_ports``, reader counters of ports ``r >= NUM_RD``, and offsets
0x01000 - 0x1FFFF (kept for snapshot capture).

Register port timing: the response (``ready = 1`` for one cycle, with ``rdata`` and ``err``)
comes in the cycle after ``valid`` rises; the requester holds the request through the ready
cycle (``acg_pkg`` register-port protocol). A write is applied at the edge that raises
``ready``, so a read that follows sees it. Each access takes two cycles.

Global registers (offsets from ``BASE_ADDR``):

====== ============== ==== ============= ======================================================
Offset Name           Type Reset         Description
====== ============== ==== ============= ======================================================
0x000  SBUF_CONFIG    RO   see below     configuration of this instance
0x004  RD_BUSY        RO   0x0000_0000   [r] port r has a stream open (``cmd_ready_o[r] = 0``);
                                         [31:NUM_RD] reserved
0x008  RD_OVERRUN     W1C  0x0000_0000   [r] sticky: port r delivered an overrun word
0x040  RD_OVR_COUNT_r RO   0x0000_0000   at 0x040 + 4r, r < NUM_RD: number of overrun words
                                         port r delivered, 32 bits, wraps
====== ============== ==== ============= ======================================================

SBUF_CONFIG fields: [2:0] BANDS (``num_ports``), [3] SMP4 (1 when ``smp_bits = 4``),
[7:4] READERS (``NUM_RD``), [12:8] LOG2_WORDS (log2 ``N``), [15:13] LOG2_BANKS (log2 ``B``),
[19:16] PREFETCH (``P``), [31:20] reserved. Values: main 0x0008_4D4C, smallest 0x0008_0B31.

Band registers, band ``b`` at offset ``0x100 + 0x40 b`` (offsets within the band block):

====== ============ ======= =========== =========================================================
Offset Name         Type    Reset       Description
====== ============ ======= =========== =========================================================
0x00   WIDX_LO      RO      0x0000_0000 write index ``W`` [31:0]
0x04   WIDX_HI      RO      0x0000_0000 [15:0] write index ``W`` [47:32]
0x08   SEG_SIDX_LO  RO      0x0000_0000 segment base index [31:0]
0x0C   SEG_SIDX_HI  RO      0x0000_0000 [15:0] segment base index [47:32]
0x10   SEG_TIME_LO  RO      0x0000_0000 segment base time [31:0] (``ttag`` of the segment's
                                        first word)
0x14   SEG_TIME_HI  RO      0x0000_0000 segment base time [63:32]
0x18   DISC_COUNT   RO      0x0000_0000 number of words written with ``disc = 1``, 32 bits,
                                        wraps
0x1C   TMAP         RW      0x0000_0001 [15:0] DECIM: decimation factor of the band's stream
                                        (sample-clock cycles per band sample); [31:16] GDELAY:
                                        group delay in sample-clock cycles; informational
0x20   STATUS       RO/W1C  0x0000_0000 [0] ACTIVE (RO): ``wstat_o[b].active``; [1] DISC (W1C):
                                        sticky, a word with ``disc = 1`` was written; [31:2]
                                        reserved
====== ============ ======= =========== =========================================================

Offsets 0x24 - 0x3C of a band block answer ``err = 1``.

Consistent wide reads: the registers are read live. Software reads WIDX_HI, WIDX_LO, WIDX_HI
and repeats if the two HI values differ; for the segment registers it reads DISC_COUNT and
STATUS before and after and repeats if a discontinuity happened in between. An event that
sets a sticky bit in the same cycle as the write that clears it leaves the bit set.

Event
-----

``overrun_evt_o``: one-cycle pulse, registered, in the cycle after a read port's data
handshake with ``overrun = 1``.

Reset
-----

Reset clears: write indices, active flags, segment base index and time, discontinuity
counters, sticky bits, overrun counters, TMAP (to its reset value), every read port's state
(no stream open, prefetch FIFO empty, no RAM request in flight). RAM contents and datapath
registers are not reset; nothing depends on their initial value (a word is read only after it
is written).

Assertions
----------

Each module ends with concurrent assertions (checked in Verilator): command held stable until
accepted and ``words != 0``; data held stable until taken; at most one grant per bank, no read
grant in a writer's cycle, a grant only to a requester, no bank left idle while a port asks for
it, at most one bank granting a request, a port's second request only with its first and in
another bank (never with a single bank), the second-slot address equal to the next entry's; the
narrow distance equal to the full-width distance ``W/8 - w`` (saturated above ``N``) in every
streaming cycle; a RAM request only for a written, not overwritten entry (``1 <= W/8 - w <=
N``; for the second entry ``2 <= W/8 - w``) and an overrun only for an overwritten one; the
prefetch FIFO never written when full, its two halves in word order, and the reservation count
never above ``P``; a second entry only with a readable first one; an overrun word always the
last; no word after the last; the write index advancing by exactly one word per write and only
then; register requests held until the response.

Throughput and timing
---------------------

Measured by the unit testbench (``dv/tests/sbuf/sbuf_rate.py``, run by
``python3 -m pytest -q dv/tests/test_sbuf.py``; Verilator 5.052, fixed seed, random initial
state, assertions on), in each configuration. After the first-word latency checks, every read
port streams band 0 at the same time, at different offsets (13 words apart; ports 1 to 3
unaligned), with ``data_ready_i`` always high: one stream of 1,500 words per port (main) or
800 words (smallest), with the writer idle, then writing with probability 1/160 per cycle
(decimation 4 at 81.84 Msps: the fastest port rate) and 1/8 per cycle (20 times that rate).
Rate = words delivered / cycles from the port's first ``data_valid_o`` to its last word taken.
The lanes must read at least 0.98 words a cycle in the first two cases (checked); the third
case is measured only.

================================ ========== ========= ========= ==========
Case                             lane 0     lane 1    acq.      snapshot
================================ ========== ========= ========= ==========
main, writer idle                1.000      1.000     0.997     1.000
main, write every 160 cycles     1.000      1.000     0.997     0.969
main, write every 8 cycles       1.000      1.000     0.997     0.750
smallest, writer idle            1.000      --        1.000     1.000
smallest, write every 160 cycles 0.990      --        0.996     0.996
smallest, write every 8 cycles   0.874      --        0.897     0.870
================================ ========== ========= ========= ==========

Main configuration: a lane loses a request cycle when the writer takes the bank it needs, or
when the other lane (or, for lane 1, lane 0's second request) holds it; the port's second
request makes the entry up in a later cycle while its prefetch FIFO is below ``P - 1``, so
the lanes keep one word a cycle with every reader active, up to one write every 8 cycles. The
four ports at one word a cycle need all four banks, so the cycles taken by writes and by the
lanes' refills come from the lower-priority readers: the acquisition reader loses a few
words while the lanes fill their prefetch FIFOs at the start, and the snapshot reader, last
in priority, gets the bank cycles that are left.

Smallest configuration (one bank): a single-port bank gives one access a cycle and each
write takes one, so a port streaming continuously reads at most ``1 - f`` words a cycle for
a write rate ``f`` (0.994 at one write every 160 cycles; the stream measured above met 8
random writes in about 808 cycles). A lost cycle cannot be made up with one bank; the
smallest configuration's lane takes 4 samples a cycle (``lane_smp = 4``), one word every two
cycles, which the bank serves with that margin. The acquisition and snapshot ports read in the
cycles that the lane leaves, so their streams run mostly after the lane's; each rate is
measured over the port's own stream.

Command turnaround: first word 7 cycles (aligned) or 8 cycles (unaligned) after the command
is accepted (checked by the same test), command ready in the cycle after the last word is
taken, so back-to-back streams of ``n`` words start every ``n + 7`` (aligned) or ``n + 8``
(unaligned) cycles.

Timing: ``acg_sbuf`` (main configuration, RAMs mapped onto the ASAP7 ``fakeram7_2048x39``
macros through ``ACG_ASAP7``) was synthesized with Yosys (``read_slang``, ``synth -flatten``,
ABC with ``-D 2444``) onto ASAP7 RVT cells at the slow corner (40,432 cells) and timed with
OpenROAD before placement (``repair_design`` and ``repair_timing``, wire load models, ideal
clock, ports at 0 delay): worst setup slack +186 ps at 2,444 ps. This estimate is dominated by
the read ports' RAM-output and row select decodes, which drive 65-bit and 132-bit loads with
minimum-size cells (about 1 ns in one gate) and were not buffered at this stage; the buffer
trees that placement inserts are expected to shorten them, and the figure is to be confirmed
by the layout flow. The results for one and two entries read (distance, address, entries
left) are formed in parallel with the bank arbitration and the grants only select one. The
46-bit distance subtraction is split in two 23-bit stages.
