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
acg_sbuf_bank_arb  one per bank: write-first arbitration of the read requests (two
                   per port) in the cycle's port order, RAM control
acg_sbuf_reader    one per read port: command, distance to the writer, RAM read
                   issue
acg_sbuf_prefetch  inside each reader: return path (read data select and
                   register), alignment, prefetch FIFO, data port
acg_sbuf_align     inside each prefetch block: sample alignment, overrun and
                   discontinuity marking, end of stream
acg_sbuf_regs      register block
acg_sbuf_snap      snapshot capture (beside acg_sbuf, on read port
                   ``num_lanes + 1``): control, read commands, record packing
acg_sbuf_snap_cmd  inside snapshot capture: read-command sequencer and open
                   stream count
acg_sbuf_snap_regs snapshot capture registers
acg_sbuf_snap_tmap snapshot start index and time tag (sequential division and
                   product)
================== ==============================================================

The two register blocks (``acg_sbuf_regs`` and ``acg_sbuf_snap_regs``) form
their responses in the common ``acg_reg_resp`` (ready one cycle after valid). After the
return path and prefetch FIFO moved out of ``acg_sbuf_reader`` into ``acg_sbuf_prefetch``, the
command sequencer out of ``acg_sbuf_snap`` into ``acg_sbuf_snap_cmd`` and the responses onto
``acg_reg_resp``, test_sbuf passed on both configurations (24 cases), with the smallest
configuration's printed figures (read rates, back-to-back gaps, snapshot drops) equal to
those of the RTL before the change; the main configuration's were not compared.

Parameters
----------

============ ========================== =====================================================
Parameter    Default                    Meaning
============ ========================== =====================================================
CFG          ``acg_pkg::ACG_CFG_MAIN``  configuration (``num_ports``, ``smp_bits``,
                                        ``num_lanes``, ``sbuf_words``, ``sbuf_banks``)
req_t        ``acg_pkg::acg_reg_req_t`` register request type
rsp_t        ``acg_pkg::acg_reg_rsp_t`` register response type
word_t       ``acg_pkg::acg_sword_t``   write-port word type (fields ``smp``, ``ttag``,
                                        ``disc``)
cmd_t        ``acg_sbuf_cmd_t``         read command type, in ``acg_pkg`` (fields ``band``,
                                        ``start``, ``words``)
data_t       ``acg_sbuf_data_t``        read data type, in ``acg_pkg`` (fields ``smp``,
                                        ``overrun``, ``last``)
BASE_ADDR    20'h2_0000                 byte address of the unit's register range
============ ========================== =====================================================

The request and response structs of the ports are type parameters whose defaults are the
``acg_pkg`` types in the table above; a type given instead must have the same fields
(the unit reads and writes them by name) and the same widths. ``acg_sbuf_reader`` takes
``cmd_t`` and ``data_t``, ``acg_sbuf_writer`` takes ``word_t``, and ``acg_sbuf_snap``
takes ``req_t``, ``rsp_t``, ``cmd_t``, ``data_t`` and ``rec_t`` (record beat, default
``acg_pkg::acg_rec_beat_t``) the same way.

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
wr_word_i         in   word_t [NP-1:0]                  eight samples, time tag, disc flag
*Writer status*                                         one per band
wstat_o           out  ``acg_sbuf_wstat_t`` [NP-1:0]    write index and active flag, every
                                                        cycle
*Read ports*                                            one per read port
cmd_valid_i       in   [NUM_RD-1:0]                     read command valid
cmd_ready_o       out  [NUM_RD-1:0]                     read command accepted
cmd_i             in   cmd_t [NUM_RD-1:0]               band, start sample index, words,
                                                        continuation bit
cmd_cancel_i      in   [NUM_RD-1:0]                     end every stream of the port at once
                                                        (section Read ports, Cancel)
data_valid_o      out  [NUM_RD-1:0]                     aligned word valid
data_ready_i      in   [NUM_RD-1:0]                     consumer takes the word
data_o            out  data_t [NUM_RD-1:0]              eight samples, overrun, last
*Register port*
reg_req_i         in   req_t                            register request
reg_rsp_o         out  rsp_t                            register response
*Snapshot*
seg_o             out  ``sbuf_seg_t`` [NP-1:0]          per band: segment base index and time,
                                                        TMAP DECIM and GDELAY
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

Protocol (as in ``acg_pkg``). A command (``acg_sbuf_cmd_t``: ``cont``, ``band``, ``start``,
``words``) opens a stream of ``words`` aligned words: word ``k`` holds samples
``start + 8k .. start + 8k + 7`` of band ``band``, ``smp[0]`` first. ``cont = 1`` marks a
continuation: the command goes on with a read that an earlier command of the same reader
ended at ``start``; it changes only the discontinuity rule (below). ``last = 1`` marks the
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

Cancel. ``cmd_cancel_i[r] = 1`` in a cycle C ends every stream of port ``r``: the streams
accepted and not yet delivered to their last word (the one requesting entries, also one that
waits for its samples to be written, and the one delivering), the entries in the return
pipeline (their RAM reads, granted in C or before, are discarded) and the words in the prefetch
FIFO. ``cmd_ready_o[r]`` is 0 in C, so a command offered in C is not accepted; the consumer
may withdraw it from C + 1 (the stability rule above does not apply across a cancel). From
C + 1 ``data_valid_o[r]`` is 0, the port has no stream open and ``cmd_ready_o[r]`` is 1. A
word presented in C belongs to a cancelled stream: the consumer must not use it, taken or not,
and an overrun word presented in C is not counted (no overrun event). A cancel with no stream open has no effect. The
acquisition reader cancels at the end of every pass (its last dump, an abort, an overrun), so
a stream that waits for samples the writer has not written (a job aborted before its start
sample arrived) never holds the port; the lanes and snapshot capture do not cancel (their
inputs are 0).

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

Read priorities. The lanes are served first so that each keeps one word a cycle; the two
other ports (the acquisition reader, port ``num_lanes``, and the snapshot reader, port
``num_lanes + 1``, together the *background ports*) share the remaining bank cycles in turn,
and a background port that has waited too long is served before the lanes, so that no port
can be starved. Per bank, per cycle, the bank is given to:

1. the band's writer, if it writes this bank in this cycle (absolute priority);
2. otherwise the first request in the cycle's *port order*, a port's second request ranking
   directly after its first. The port order of a cycle is:

   a. the *aged* background ports (below), in the cycle's background order;
   b. the lanes, lane 0 first;
   c. the background ports that are not aged, in the cycle's background order.

   The background order alternates every cycle: acquisition reader first in the cycles in
   which the one-bit register ``bg_swap`` is 0, snapshot reader first when it is 1;
   ``bg_swap`` is 0 after reset and inverts at every clock edge.

Ageing. Each background port has a wait count of ``AGE_W = clog2(AGE + 1)`` bits, 0 after
reset. In a cycle in which the port makes a first request that is not granted, the count
increments (saturating at ``AGE``); in a cycle in which its first request is granted, or in
which it makes no request, the count becomes 0. The port is *aged* in a cycle when its count
is ``AGE`` (the value registered at the start of that cycle), that is, after ``AGE``
consecutive refused requests. The port order is formed from registers only (``bg_swap`` and
the two counts), in parallel with the bank requests. The ageing limit ``AGE`` is a
configuration constant, ``acg_sbuf_pkg::sbuf_age(CFG.sbuf_banks)``, set by the number of banks:

=============================== ======= ===== ======= ============================================
Configuration                   banks   AGE   AGE_W   reason
=============================== ======= ===== ======= ============================================
two or more banks (main)        4       15    4       a lane makes up a cycle lost to an aged
                                                      port with its second request
one bank (smallest)             1       255   8       every aged grant is a cycle the lane loses
=============================== ======= ===== ======= ============================================

Choice of ``AGE``. The fastest band write rate is one word every 160 core cycles
(``f_max = 1/160``: 81.84 Msps decimated by 4 is 20.46 Msps, eight samples a word, five core
cycles per sample-clock cycle). With two or more banks ``AGE`` only sets the background ports'
share: 15 gives ``(1 - f) / 17``, 0.058 words a cycle at ``f_max``, more than nine times the
write rate. With one bank every bank cycle that an aged port takes is a cycle the lane loses,
and with every port streaming the lane reads ``1 - f - 2 / (AGE + 1)`` words a cycle. The lane
keeps 0.98 at ``f_max`` if ``2 / (AGE + 1) <= 0.02 - 1/160 = 0.01375``, that is ``AGE >= 145``;
``AGE = 255`` (an 8-bit count) gives ``1 - 1/160 - 2/256 = 0.986`` (0.992 with the writer
idle). A background share above ``f_max`` would need ``(1 - 1/160) / (AGE + 2) > 1/160``, that
is ``AGE <= 156``. Both hold only for ``145 <= AGE <= 156``, each with less than 0.001 words a
cycle of margin when the writes come exactly at their mean rate (``AGE = 150``: lane 0.9805,
background 0.0065); a run of the rate test (section *Throughput and timing*) with
``AGE = 150`` left the lane 0.977 at 1/160, its random writes putting 9 words in the lane's
stream of 819 cycles. The single-bank limit is therefore set for the
lane (255), and the background guarantee there is below ``f_max`` (next paragraphs; known
issues). The RTL checks at elaboration that ``1 <= AGE <= 255``, that with two or more banks
``AGE + 3 < 160`` (background share above ``f_max``) and that with one bank
``(AGE + 1) * (2 * 160 - 100) >= 200 * 160`` (lane at least 0.98 at ``f_max``).

A port that loses its bank retries the same entry in the next cycle; a second request granted
while the first is not is a wasted read of its bank and is requested again. A port's second
request is withdrawn (not presented to the bank) when the writer takes the first request's
bank, or when a request of a port earlier in the cycle's port order asks for that bank. The
writer takes one bank access per word: at the front end's highest output rate (20.46 Msps, one
word every 160 core cycles) that is 0.625 % of one bank's cycles. A burst of words from the
conditioner's FIFO at one word a cycle takes the banks in turn and, with a single bank, holds
off every read for its duration. Two lanes that stream the same band in the same bank phase
collide once and then fall into different banks.

Guaranteed read rates. Let every port stream continuously (``data_ready_i`` high, samples
written) on one band, and consider one port's stream from its first word to its last, ``S``
cycles in which the band's writer writes ``w`` words (write rate ``f = w / S``). Rates are
words delivered per cycle over that span; the bounds hold for ``f <= 1/8`` with the writes
spread over the stream as the front end delivers them (on average at most one word every 160
cycles, the front end's fastest output rate; the unit test writes at random with probability
1/160 and 1/8 per cycle). The last two columns give the rate for long spans at ``f = 1/160``
and ``f = 1/8``:

=============================== ==================================================== ====== ======
Port                            Guaranteed words in the span                         1/160  1/8
=============================== ==================================================== ====== ======
lane (main, 4 banks)            ``0.98 S``: a cycle lost to the writer or to an aged 0.98   0.98
                                port is made up by the second request
lane (smallest, 1 bank)         ``S - w - 2 ceil(S / (AGE + 1))``: the writer's      0.986  0.867
                                cycles and at most one grant per background port in
                                every ``AGE + 1`` cycles (``AGE = 255``)
background port (main,          ``floor((S - w) / (AGE + 2)) - 1``: an aged port is  0.058  0.051
``AGE = 15``)                   granted after at most ``AGE`` refusals and one cycle
                                for the other aged port, not counting the writer's
                                cycles; one entry more than words for an unaligned
                                start
background port (smallest,      as above                                             0.0039 0.0034
``AGE = 255``)
=============================== ==================================================== ====== ======

With two or more banks the background guarantee, 0.058 words a cycle at ``f_max``, is more
than nine times the fastest write rate, so a snapshot capture that follows the writer never
falls behind it on bank cycles, and a capture that starts on samples already in the buffer
gains on the writer by at least 0.05 words a cycle. With one bank the guarantee,
``(1 - f) / 257``, is above the write rate of a band decimated by ``D >= 7`` (one word every
``40 D`` cycles; GPS L1 C/A at D = 20 writes one word every 800 cycles) but not at D = 4 to 6:
while the lane reads a word in every cycle, a capture that follows such a writer can fall
behind it and overrun. In the main configuration the background ports in practice share the
bank cycles that the two lanes leave (about ``2 - f`` a cycle) and read close to one word a
cycle each (measured figures in section Throughput and timing); in the smallest configuration
they read in the cycles that the lane leaves (its datapath takes four samples, half a word, a
cycle, ``lane_smp = 4``, so its prefetch FIFO fills and it leaves about half of the bank
cycles free) and in their aged cycles; only the aged share is guaranteed by the arbitration.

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
``overrun = 1``; with ``cont = 1`` and ``u = 0`` so does entry 0 (``D = start``): word 0.
In sample indices: output word ``k`` is overrun when a segment starts at an index ``D`` with
``start < D <= start + 8k + 7``, or with ``cont = 1`` at ``D = start``. A stream with
``cont = 0`` that starts exactly at a segment base index, and any stream that starts after
one, is not affected. The flag travels with the RAM data, so this rule does not depend on
timing. Because the flag is only seen when the entry returns, the port may have requested up
to five further entries; they are discarded.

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
0x01000 - 0x1FFFF (at the top level 0x01000 - 0x01FFF is decoded to snapshot capture, section
*Snapshot capture*, before it reaches this unit).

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
then; register requests held until the response; the port order a permutation of the ports
and an aged background port served whenever no write and no earlier port takes its bank.
Snapshot capture: records of at most 16 beats ending with ``last``; a read command held
stable until accepted, of 1 to 30 words, offered only with its samples written; data only
with a stream open and at most two streams open; no word beyond the capture's length;
padding only in an open record; the time-capture FIFO never full when written; the mapping
unit's remainder below DECIM and its done a one-cycle pulse.

Snapshot capture
----------------

Snapshot capture (``acg_sbuf_snap``, a unit of the sample buffer, instantiated beside
``acg_sbuf`` at the top level) copies a programmed number of samples of one band, in sample
order, from the snapshot read port (port ``num_lanes + 1``) into DMA ring 3 (RING_SNAP), for
software acquisition. It runs on the core clock; only the time-capture crossing has a
sample-clock side. Record layouts: ``doc/formats.rst``, section *Snapshot records*.

Function
~~~~~~~~

* One capture at a time: ``16 * BLOCKS`` consecutive samples of band BAND, starting at the
  sample index ``S`` (the *start index*) that the trigger mode gives (below).
* The capture emits on ring 3 one header record, then data records of up to 240 samples in
  sample order, then one end record.
* The unit never back-pressures its read port (``data_ready`` is always 1) and never waits
  for the DMA (the record port has no ready). A record that finds the ring-3 staging full is
  dropped whole by the DMA and counted by the unit (DROP).
* If the read port returns an overrun word (the samples were overwritten before they were
  read, or a stream discontinuity lies in the capture, validity rule above) the capture stops:
  status OVERRUN, end record with END = 1, and the read port's overrun word raises the error
  interrupt (IRQ_STATUS bit SBUF_OVERRUN, RD_OVERRUN bit ``num_lanes + 1``).

Trigger modes (SNAP_CTRL.MODE) and the start index
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A write of SNAP_CMD with START = 1 while STATE is IDLE or DONE and SNAP_BLOCKS is not 0
*accepts* a capture (otherwise the START bit is ignored). Call ``c0`` the cycle in which the
register write is applied (the cycle in which the register port sees the request; the response
follows in the next cycle). In ``c0`` the unit copies MODE, BAND, BLOCKS, SNAP_SIDX and
SNAP_TIME, clears the status flags, DROP and SAMPLES, and increments SNAP_ID. ``W`` below is
the band's write index (``wstat_o[BAND].wr_sidx``) and SEG_SIDX, SEG_TIME, DECIM and GDELAY
are the band's segment base index and time and its TMAP fields (DECIM = 0 acts as 1), all as
they are in the *mapping cycle* ``c1``.

========= ===== ====================================================== ======================
MODE      Value Start index ``S``                                      Mapping cycle ``c1``
========= ===== ====================================================== ======================
NOW       0     ``S = W``: the next sample to be written               ``c0``
SIDX      1     ``S = SNAP_SIDX`` (any index, in the buffer or ahead)  ``c0``
TIME      2     ``S = map(T)`` with ``T = SNAP_TIME``                  ``c0``
TCAP      3     ``S = map(T)`` with ``T = CAP + SNAP_TIME`` (64-bit    the cycle in which the
                sum, wrapping: SNAP_TIME is a signed offset), CAP the  first strobe event after
                time base's captured time of the first time-capture    ``c0`` reaches the
                strobe whose event reaches the core after ``c0``       core (below)
========= ===== ====================================================== ======================

Time mapping, exact: with ``D = T + GDELAY - SEG_TIME`` as a signed 66-bit value,

  ``map(T) = SEG_SIDX`` if ``D <= 0``, else ``map(T) = SEG_SIDX + ceil(D / DECIM)``
  (48 bits, wrapping)

so ``S`` is the first sample of the current segment whose time ``t(i)`` (section *Write
path*, time mapping) is at or after ``T``.

Time tag. The unit computes the start sample's sample-clock time with the same segment base
and TMAP values (those of ``c1``):

  ``TTAG = SEG_TIME + (S - SEG_SIDX) * DECIM - GDELAY`` (64 bits, wrapping), TTAG_VALID = 1,

if ``S >= SEG_SIDX``; otherwise (a start index before the current segment, possible in MODE
SIDX) ``TTAG = 0`` and TTAG_VALID = 0. In MODE TIME and TCAP, ``T <= TTAG < T + DECIM`` when
``D > 0``.

Time-capture strobe. The time base (``acg_timebase``, front-end chapter) latches the sample
count into CAP at each strobe and presents CAP with a one-cycle event in the sample domain. The
unit carries CAP into the core domain through an ``acg_fifo_async`` of 4 entries (written at
the event, read in the core domain every cycle). Events that reach the core side while the
unit is not waiting for one (any state other than ARMED in MODE TCAP before the event) are
discarded. The event is written into the FIFO one sample cycle after CAP is latched and
reaches the core side 2 to 3 core cycles later; strobes are at least 4 sample cycles apart (time-base rule), so the FIFO never
fills.

Start-up. After ``c1`` the unit (``acg_sbuf_snap_tmap``, one wide addition a cycle) computes
``S`` (MODE TIME, TCAP: ``D`` in two cycles, the rounding in one, a restoring division of the
66-bit rounded dividend by DECIM with one quotient bit a cycle, 66 cycles, and the addition of
SEG_SIDX) and TTAG (a shift-and-add product of ``S - SEG_SIDX`` and DECIM, one bit of the
48-bit operand a cycle, 48 cycles, then the two 64-bit additions). The first header beat is
presented in cycle ``c1 + 54`` (MODE NOW, SIDX), ``c1 + 124`` (TIME, TCAP) or ``c1 + 57``
(TIME, TCAP with ``D <= 0``), the second in the next cycle; then the unit starts reading.
SNAP_START and SNAP_TTAG hold ``S`` and TTAG from the first header beat on.

Reading
~~~~~~~

The capture reads ``2 * BLOCKS`` words as a sequence of read commands on the snapshot port:
command ``k`` (k = 0, 1, ...) has ``start = S + 240 k``, ``words = min(30, words left)`` and
``cont = 1`` for ``k >= 1``, so each command covers exactly the samples of data record ``k``
and a segment start at a command's first sample stops the capture like any other after
``S``. Command ``k`` is offered only when all its samples are written
(``W >= start + 8 * words``, compared with a copy of ``W`` registered in the previous cycle:
``W`` only grows, so the copy is a safe bound); the read port accepts it when it has fewer
than two streams open; once offered it is held until accepted (read-port protocol). So every
stream the unit opens ends without waiting for the writer, and an ABORT completes within the
two open streams' reads.

A capture whose start index is ahead of the writer waits (STATE ARMED) until the writer has
written its first 240 samples (or all of them if fewer); a capture that starts on samples in
the buffer reads them at the port's rate (at least the background guarantee ``g`` of section
*Read priorities*: 0.058 words a cycle with two or more banks, 0.0039 with one; one word a
cycle within a stream, with the first-word latency of 7 or 8 cycles of each 30-word command
partly hidden by the early command; the catch-up rate is not measured). It overruns if the
samples are overwritten before they are read: for a start index ``S`` that is ``A`` words
behind the writer, an overrun is certain if ``A > N`` at ``c1`` and, for a write rate
``f < g``, cannot occur on bank cycles if ``(N - A) / A`` exceeds ``f / (g - f)``; between
those bounds, and with one bank for ``f >= g`` (decimation 4 to 6), it depends on the other
readers.

Packing. Each word from the port (eight samples, ``smp[0]`` first) goes into half a beat: the
even word of a beat (words 0, 2, 4, ... of the capture) into bytes 0 .. 7, the odd word into
bytes 8 .. 15. Byte ``j`` of a data beat is sample ``j`` of the beat as ``acg_smp_iq_t``: bits
[7:4] the I code, [3:0] the Q code (smallest configuration: ``mag[1:0] = 0``). Data record
``k`` is one record header beat and ``n_k = min(15, beats left)`` data beats: 30 words, or the
rest of the capture. Its header beat is presented in the cycle after the record's first word
arrives, each data beat in the cycle after its second word arrives, so beats leave as the words
come, at most one beat a cycle.

Overrun and abort. On an overrun word, or when an ABORT is applied, the unit stops offering
commands. The overrun word and every later word of the open streams are discarded; words
received before it are kept. If a data record is open, the rest of it (a half-filled beat and
the beats up to its ``n_k``) is filled with zero samples, presented at one beat a cycle, so
every record has the length its header gives; SAMPLES counts the samples received, not the
padding. Then the end record is presented, and the unit waits until both open streams have
delivered their last word (discarding them) before STATE becomes DONE.

End. After the last data record (or the padding), the unit waits 3 cycles, so that the
DMA's drop decision for every earlier record of the capture has been counted in DROP, and
presents the end record (one beat) with END (0 complete, 1 overrun, 2 aborted), SAMPLES, DROP
and the number of data records presented. STATE becomes DONE in the cycle after the end record
when no stream is open, else when the last one ends.

Dropped records. The DMA's ring-3 staging decides at each record's first beat whether the
record fits (DMA chapter, record port); a dropped record gives a one-cycle pulse on the DMA's
per-ring drop output, one cycle after the record's first beat, which increments DROP. DROP
counts the records of the current capture, the end record excepted (its own drop is counted in
the DMA's DROP.STAGE register only). A dropped data record leaves a gap that software finds from
the SEQ and FIRST_SIDX fields of the records it receives.

Status
~~~~~~

STATE (SNAP_STATUS[1:0]): IDLE (0) after reset until the first capture is accepted; ARMED (1)
from ``c0`` until the first read command is accepted (waiting for the strobe, mapping, header,
waiting for the writer); RUNNING (2) until the capture's last word was received or it stopped;
then (padding, end record, draining) still RUNNING until DONE (3). DONE holds until the next
accepted START. Flags, cleared at ``c0``: OVERRUN [8] the capture stopped on an overrun word;
ABORTED [9] the capture was aborted; DROPPED [10] DROP is not 0; TTAG_VALID [11].

ABORT (SNAP_CMD[1] = 1) in ARMED or RUNNING: the capture ends as above with END = 2 (if an
overrun word arrived first, END = 1 and the abort only sets ABORTED). An ABORT in ARMED before
the header record was presented ends the capture without any record (no header, no end record)
and STATE becomes DONE with ABORTED set; after the header, the end record is presented. ABORT in
IDLE or DONE is ignored; an ABORT after the capture's last word was received (padding, end
record, draining) only sets ABORTED. START and ABORT in the same write: START is applied if the
state allows it, ABORT is ignored.

Registers
~~~~~~~~~

Offsets from the snapshot block's base, the sample buffer's ``BASE_ADDR + 0x1000`` (parameter
``BASE_ADDR`` of ``acg_sbuf_snap``; block addresses 0x21000 .. 0x21FFF, and 0x22000 .. 0x3FFFF
answers SLVERR). Access rules as for the sample-buffer registers above (32-bit, ``wstrb`` per
byte, response in the cycle after the request, unlisted offsets answer ``err = 1``).

====== ============= ====== =========== =========================================================
Offset Name          Type   Reset       Description
====== ============= ====== =========== =========================================================
0x00   SNAP_CTRL     RW     0x0000_0000 [1:0] MODE (0 NOW, 1 SIDX, 2 TIME, 3 TCAP); [5:4] BAND;
                                        others reserved. Copied at ``c0``: a write during a
                                        capture affects the next one.
0x04   SNAP_CMD      WO     (reads 0)   [0] START, [1] ABORT (write 1; section Status)
0x08   SNAP_BLOCKS   RW     0x0000_0000 [23:0] BLOCKS: the capture is ``16 * BLOCKS`` samples
0x0C   SNAP_SIDX_LO  RW     0x0000_0000 start index for MODE SIDX [31:0]
0x10   SNAP_SIDX_HI  RW     0x0000_0000 [15:0] start index [47:32]
0x14   SNAP_TIME_LO  RW     0x0000_0000 MODE TIME: start time [31:0]; MODE TCAP: offset [31:0]
0x18   SNAP_TIME_HI  RW     0x0000_0000 [31:0] start time or offset [63:32]
0x1C   SNAP_STATUS   RO     0x0000_0000 [1:0] STATE, [8] OVERRUN, [9] ABORTED, [10] DROPPED,
                                        [11] TTAG_VALID, [23:16] SNAP_ID of the current or last
                                        capture
0x20   SNAP_START_LO RO     0x0000_0000 start index ``S`` [31:0] (valid from the header)
0x24   SNAP_START_HI RO     0x0000_0000 [15:0] ``S`` [47:32]
0x28   SNAP_TTAG_LO  RO     0x0000_0000 TTAG [31:0] (valid from the header)
0x2C   SNAP_TTAG_HI  RO     0x0000_0000 TTAG [63:32]
0x30   SNAP_SAMPLES  RO     0x0000_0000 samples received so far in the current capture
0x34   SNAP_DROP     RO     0x0000_0000 records of the current capture dropped at staging
====== ============= ====== =========== =========================================================

SNAP_ID is 0 after reset and increments (8 bits, wrapping) at each accepted START: the first
capture has SNAP_ID 1.

Host sequence: program TMAP of the band (DECIM, GDELAY) and the DMA ring 3 (base, size,
CTRL.EN), then SNAP_CTRL, SNAP_BLOCKS and SNAP_SIDX or SNAP_TIME, write SNAP_CMD = 1, and
poll SNAP_STATUS until STATE = DONE (or take ring-3 records until the end record).

Ports of acg_sbuf_snap
~~~~~~~~~~~~~~~~~~~~~~

================= ==== ================================ ========================================
Port              Dir  Type / width                     Function
================= ==== ================================ ========================================
clk_i, rst_ni     in   1                                core clock and reset
clk_smp_i         in   1                                sample clock (time-capture crossing)
rst_smp_ni        in   1                                sample-domain reset
cap_valid_i       in   1                                sample domain: the time base latched CAP
cap_time_i        in   [63:0]                           sample domain: CAP, stable with it
wstat_i           in   ``acg_sbuf_wstat_t`` [NP-1:0]    writer status of every band
seg_i             in   ``snap_seg_t`` [NP-1:0]          segment base index and time, TMAP
cmd_valid_o ..    out  read-port command and data       snapshot read port of ``acg_sbuf``
data_i                 (cmd_t, data_t)                  (``data_ready_o`` is always 1)
rec_o             out  rec_t                            ring-3 record port of the DMA
rec_drop_i        in   1                                DMA: a ring-3 record was dropped
reg_req_i         in   req_t                            register port (0x21000 .. 0x21FFF)
reg_rsp_o         out  rsp_t                            register response
================= ==== ================================ ========================================

``acg_sbuf`` gives ``seg_o`` (per band: SEG_SIDX, SEG_TIME, DECIM, GDELAY) for it.

Verification status. Run in the unit testbench (``dv/tests/sbuf/sbuf_snap_*.py``, both
configurations, Verilator 5.052, fixed seeds, random initial state, assertions on; the
snapshot unit drives the snapshot read port and its records go through one ``acg_dma_stage``):
every record presented is checked field by field and sample by sample against the buffer
model (``dv/acg_model/sbuf.py``, which also gives the start index and time tag), every stream
of the snapshot port by the read-port checker, and DROP against the records that left the
staging. Covered: MODE NOW, SIDX, TIME (future, past, before the segment) and TCAP (negative
offset; a strobe before START ignored); TTAG_VALID = 0; overrun at the first word, at a
discontinuity and when the writer outruns the capture, with padding; ABORT while running and
while armed; staging drops (main: 14 of 21 records dropped with the staging output taken in
5 % of the cycles; smallest: 17 of 21); twelve random captures (modes NOW, SIDX, TIME, random
bands, lengths and starts, staging taken at random rates) with the writer at one word every
40 cycles on every band and the other ports streaming random commands; both resets in the
middle of a capture (registers back to their reset values, no record, a TCAP capture armed
after it, a new capture correct). Not run: the top-level path (DMA ring 3 to memory,
time-capture strobe at the block's port, IRQ_STATUS), a change of TMAP or a discontinuity
between ``c0`` and a TCAP strobe, SNAP_ID wrapping, BLOCKS above 600.

Throughput and timing
---------------------

Measured by the unit testbench (``dv/tests/sbuf/sbuf_rate.py``, run by
``python3 -m pytest -q dv/tests/test_sbuf.py``; Verilator 5.052, fixed seed, random initial
state, assertions on), in each configuration. After the first-word latency checks, every read
port streams band 0 at the same time, at different offsets (13 words apart; ports 1 to 3
unaligned), with ``data_ready_i`` always high: one stream of 1,500 words per port (main) or
800 words (smallest), with the writer idle, then writing with probability 1/160 per cycle
(decimation 4 at 81.84 Msps: the fastest port rate) and 1/8 per cycle (20 times that rate).
Rate = words delivered / cycles from the port's first ``data_valid_o`` to its last word taken;
for the background ports also the words delivered within lane 0's span, while every port
streams ("during lane 0"). Each figure is checked against the port's guarantee (section *Read
priorities*, guaranteed read rates), computed from the span and the words written in it; the
guarantee is in brackets (over the port's own stream / during lane 0 where they differ). With
the writer idle and at one word every 160 cycles every lane is also checked at 0.98 words a
cycle or more, in both configurations.

================================ =============== =============== =============== ===============
Case                             lane 0          lane 1          acq. (during    snapshot
                                                                 lane 0)         (during lane 0)
================================ =============== =============== =============== ===============
main, writer idle                1.000 (0.980)   1.000 (0.980)   1.000 / 0.996   0.997 / 0.996
                                                                 (0.058)         (0.058)
main, write every 160 cycles     1.000 (0.980)   1.000 (0.980)   0.984 / 0.983   0.982 / 0.977
                                                                 (0.058 / 0.057) (0.058 / 0.057)
main, write every 8 cycles       1.000 (0.980)   1.000 (0.980)   0.854 / 0.828   0.856 / 0.827
                                                                 (0.051)         (0.051)
smallest, writer idle            0.993 (0.990)   --              0.423 / 0.002   0.424 / 0.002
                                                                 (0.003 / 0.002) (0.003 / 0.002)
smallest, write every 160 cycles 0.982 (0.979)   --              0.420 / 0.002   0.420 / 0.002
                                                                 (0.003 / 0.002) (0.003 / 0.002)
smallest, write every 8 cycles   0.869 (0.866)   --              0.361 / 0.002   0.363 / 0.002
                                                                 (0.003 / 0.002) (0.003 / 0.002)
================================ =============== =============== =============== ===============

Main configuration: a lane loses a request cycle when the writer takes the bank it needs, when
the other lane (or, for lane 1, lane 0's second request) holds it, or when an aged background
port takes it; the port's second request makes the entry up in a later cycle while its
prefetch FIFO is below ``P - 1``, so the lanes keep one word a cycle with every reader active,
up to one write every 8 cycles. The four ports at one word a cycle need all four banks, so the
cycles taken by writes and by the lanes' refills come from the background ports, which share
them in turn: with the writer at one word every 8 cycles each reads about 0.85 words a cycle
(the snapshot reader read 0.750 under the earlier fixed priority).

Smallest configuration (one bank, ``AGE = 255``): a single-port bank gives one access a cycle
and each write takes one, so the ports share ``1 - f`` accesses a cycle for a write rate
``f``. With every port streaming, each background port is aged once in every 256 cycles and
takes one access, so the lane reads ``1 - f - 2/256``: 0.993 with the writer idle (6 cycles
lost in a stream of 806), 0.982 with the writer at random with probability 1/160 (9 words
written in the lane's stream of 815 cycles, one in 91, more than the mean). Each background
port delivers two words of its unaligned stream within lane 0's stream (0.002 words a cycle,
the guaranteed figure: not starved, but below the fastest write rate, section *Read
priorities*); after the lane's stream they share the bank, so over their own streams they read
about 0.42 words a cycle. The lane's datapath takes 4 samples a cycle (``lane_smp = 4``), one
word every two cycles, so in operation the lane leaves about half of the bank cycles to the
background ports; the test streams the lane at one word a cycle, its worst case.

Command turnaround: first word 7 cycles (aligned) or 8 cycles (unaligned) after the command
is accepted (checked by the same test), command ready in the cycle after the last word is
taken, so back-to-back streams of ``n`` words start every ``n + 7`` (aligned) or ``n + 8``
(unaligned) cycles.

Timing: measured before the read priorities (port order, ageing) and snapshot capture were
added and not re-run since; the port order adds one multiplexer level before and after each
bank's fixed-priority arbiter. ``acg_sbuf`` (main configuration, RAMs mapped onto the ASAP7
``fakeram7_2048x39``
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
