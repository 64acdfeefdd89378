Common cells
============

This chapter specifies the cells in ``rtl/common`` that every unit uses: synchronizers and
the register bridge (every clock or reset crossing of the block goes through them), FIFOs and
the pipeline slice, arbiters, the RAM and clock-gate wrappers with their ASAP7 mapping, the
leading-zero count, the vectoring CORDIC and the divider. The tests of these cells are written
from this chapter and from the module headers; where the RTL and this chapter differ, the RTL
is wrong.

Notation: ``>>>`` is an arithmetic (sign-preserving, flooring) right shift of a two's
complement integer; ``floor`` rounds towards minus infinity; ``trunc`` rounds towards zero;
``[a:b]`` is a bit field. A *cycle* is a period of the clock named; an *edge* is a rising edge.

1. Conventions
--------------

* Reset: ``rst_ni`` (and ``src_rst_ni``, ``dst_rst_ni``, ``wr_rst_ni``, ``rd_rst_ni``) is
  active low and asynchronous; it comes from ``acg_reset_sync`` of the domain. Control state
  (valid flags, pointers, counters, state registers) is reset. Datapath registers are not
  reset and load only when their stage is valid; nothing relies on an initial value.
* Streams use valid/ready: a word moves in a cycle in which valid and ready are both high.
  Where a cell says that its output is held, valid stays high and the data stay unchanged
  until the word is taken. Pipelined arithmetic cells (``acg_cordic_vec``, ``acg_div``) are
  valid-only: they accept one input every cycle and never stall.
* Register ports use the ``acg_pkg`` register-port protocol: the requester raises ``valid``
  with the access and holds it unchanged until the responder raises ``ready`` for one cycle,
  with ``rdata`` and ``err`` valid in that cycle.
* Every cell checks its parameters at elaboration (``$error`` in a generate block) and ends
  with a ``// Assertions`` section (concurrent SVA, not synthesized). Multi-cycle checks use
  previous-cycle copies in the assertion section, so every property is a same-cycle
  implication under ``disable iff``.
* Type parameters (``data_t``, ``tag_t``, ``req_t``, ``rsp_t``) must be packed types.
  ``req_t`` must have the fields ``valid`` (and any payload fields); ``rsp_t`` the fields
  ``ready``, ``rdata`` (``acg_pkg::REG_DATA_W`` bits) and ``err``.

2. Clock-domain crossing rules
------------------------------

* A quasi-static level (configuration, status, an enable) crosses through ``acg_sync_2ff``.
  A multi-bit value through ``acg_sync_2ff`` must be gray coded (at most one bit changes
  between two destination edges) or be held stable by a handshake while it is sampled.
* A one-cycle event crosses through ``acg_sync_pulse``; events closer together than its
  spacing rule must be counted in the source and the count carried as a gray-coded level or
  through a FIFO.
* A data stream crosses through ``acg_fifo_async``; a register access through
  ``acg_reg_bridge``.
* Each domain's reset is released through its own ``acg_reset_sync``.
* Nothing else crosses: no combinational path joins two clock domains, and every crossing
  signal leaves its source domain directly from a flop (never from a decode of a state
  register, which may glitch).
* ``acg_fifo_async`` and ``acg_sync_pulse`` expect both sides to be reset together (the
  block's three resets are asserted together at power-up and by the system reset); a reset
  of one side alone may lose or repeat words or events. ``acg_reg_bridge`` tolerates a reset
  of either side alone (section 5).

3. Synchronizers
----------------

3.1 ``acg_sync_2ff``
~~~~~~~~~~~~~~~~~~~~

Parameters: ``WIDTH`` (>= 1, default 1), ``RESET_VAL`` (``WIDTH`` bits, default 0).

===========  =====  ==========  =================================================
port         dir    width       function
===========  =====  ==========  =================================================
``clk_i``    in     1           destination clock
``rst_ni``   in     1           destination reset; both flops load ``RESET_VAL``
``d_i``      in     ``WIDTH``   asynchronous input (a flop output of the source)
``q_o``      out    ``WIDTH``   synchronized output
===========  =====  ==========  =================================================

Two flops per bit, nothing between them. ``q_o`` follows ``d_i`` after two edges of
``clk_i``; a change close to an edge may be seen one edge later (2 to 3 edges in all).

3.2 ``acg_reset_sync``
~~~~~~~~~~~~~~~~~~~~~~

Ports: ``clk_i``, ``rst_ni`` (asynchronous request, active low), ``test_mode_i``, ``rst_no``
(domain reset, active low). ``rst_no`` goes low together with ``rst_ni`` (no clock needed)
and rises at the second ``clk_i`` edge after ``rst_ni`` rises. With ``test_mode_i`` high
``rst_no`` is ``rst_ni`` (scan controls the reset). A simulation must drive ``rst_ni`` from
high to low (an edge) for the asynchronous reset to act from a random initial state.

3.3 ``acg_sync_pulse``
~~~~~~~~~~~~~~~~~~~~~~

Ports: ``src_clk_i``, ``src_rst_ni``, ``src_pulse_i``; ``dst_clk_i``, ``dst_rst_ni``,
``dst_pulse_o``.

Each source cycle with ``src_pulse_i`` high flips a source toggle flop; the toggle crosses
through ``acg_sync_2ff``; each change of the synchronized level gives one ``dst_pulse_o``
cycle (XOR of the synchronized level with a third flop, so the pulse is combinational from
the synchronizer's output). Latency: ``dst_pulse_o`` is high after the second destination edge
that follows the source edge registering the pulse, or the third when the first synchronizer
stage resolves late in silicon (2 to 3 destination edges).

Spacing rule: two source pulses must be at least 4 destination cycles plus 4 source cycles
apart. The assertion ``a_pulse_spacing`` checks it with a feedback synchronizer (assertion
section only) that returns the destination level to the source: a pulse while the toggle and
the returned level differ fails. A pulse held high for several source cycles is several
events and must also obey the rule.

4. FIFOs and the pipeline slice
-------------------------------

4.1 ``acg_fifo_async``
~~~~~~~~~~~~~~~~~~~~~~

Parameters: ``data_t`` (default ``logic``), ``DEPTH`` (power of two, >= 4, default 8).

Ports: write side ``wr_clk_i``, ``wr_rst_ni``, ``wr_valid_i``, ``wr_ready_o``, ``wr_data_i``;
read side ``rd_clk_i``, ``rd_rst_ni``, ``rd_valid_o``, ``rd_ready_i``, ``rd_data_o``.

Storage is ``DEPTH`` flop words written in the write domain. Each side keeps a binary pointer
of ``log2(DEPTH) + 1`` bits and a registered gray copy; the gray copy crosses through
``acg_sync_2ff`` and is converted back to binary on the other side.

* ``wr_ready_o`` = not full: same address bits, opposite wrap bit against the synchronized
  read pointer. A write is ``wr_valid_i & wr_ready_o``. A writer that must never wait (the
  front end) drops the word when ``wr_ready_o`` is low.
* ``rd_valid_o`` = not empty: gray pointers equal. ``rd_data_o`` is the oldest word
  (first-word fall-through, read combinationally from the storage at the read pointer). While
  ``rd_valid_o`` is high and ``rd_ready_i`` low, ``rd_valid_o`` stays high and ``rd_data_o``
  stays unchanged.
* Latency: a word written at a write edge is visible at ``rd_valid_o`` after 2 to 3 read
  edges. Full and empty are pessimistic: a freed slot is seen by the writer 2 to 3 write
  edges after the read. With a read side that takes a word every read cycle, the FIFO
  sustains one word per write cycle when the read clock is faster than the write clock and
  ``DEPTH`` >= 8; with ``DEPTH`` = 4 the round trip of the pointers limits the rate.
* Assertions: no write when full, no read when empty, writer occupancy never above
  ``DEPTH``, presented word held until taken, each registered gray pointer changes in at most
  one bit per cycle of its own clock.

4.2 ``acg_fifo_sync``
~~~~~~~~~~~~~~~~~~~~~

Parameters: ``data_t``, ``DEPTH`` (>= 1, any value, default 4), ``RAM`` (default 0: flop
storage), ``RAM_WORDS`` (default ``DEPTH``; used with ``RAM`` = 1).

Ports: ``clk_i``, ``rst_ni``, ``flush_i``, ``in_valid_i``, ``in_ready_o``, ``in_data_i``,
``out_valid_o``, ``out_ready_i``, ``out_data_o``, ``count_o`` (``$clog2(DEPTH + 1)`` bits).

* Flop storage, first-word fall-through: a word written at an edge is at ``out_data_o``
  right after that edge (latency 1 cycle).
* ``in_ready_o`` = not full, with no path from ``out_ready_i``: a full FIFO does not accept a
  word in the cycle it releases one. A full FIFO of depth 1 therefore passes one word every
  two cycles; use ``DEPTH`` >= 2 (or ``acg_skid``) for one word a cycle.
* ``out_valid_o`` = not empty; the presented word is held until taken.
* ``count_o`` is the occupancy after the last edge.
* ``flush_i`` empties the FIFO at the next edge; a write or a read in that cycle is ignored
  (the write is lost, the read does not happen).
* Pointers wrap at ``DEPTH - 1``, so ``DEPTH`` need not be a power of two.
* Assertions: no write when full, no read when empty, count never above ``DEPTH``, presented
  word held until taken (except across a flush).
* ``RAM`` = 1: the storage is an ``acg_ram_1r1w`` of ``RAM_WORDS`` words (``RAM_WORDS`` >=
  ``DEPTH`` >= 2; a larger ``RAM_WORDS`` pads a small store in depth so that it maps onto a
  RAM macro). The output is then not first-word fall-through: a word is taken (read from the
  RAM) when ``out_valid_o`` and ``out_ready_i`` are high in cycle t, and ``out_data_o`` shows
  it in cycle t + 1 and holds it until the next word is taken. A word written at an edge can
  be taken in the cycle after that edge. Pointers, count, ready, valid and flush behave as
  with flops. The assertion on the output is then: read data unchanged in a cycle after no
  word was taken.

4.3 ``acg_skid``
~~~~~~~~~~~~~~~~

Parameter: ``data_t``. Ports: ``clk_i``, ``rst_ni``, ``in_valid_i``, ``in_ready_o``,
``in_data_i``, ``out_valid_o``, ``out_ready_i``, ``out_data_o``.

Registered valid/ready slice: a main register drives the output and a skid register catches
the word that arrives in the cycle the output stalls. ``in_ready_o`` (= skid register empty)
and ``out_valid_o`` are registers, so the slice cuts the forward and the backward
combinational paths. Latency 1 cycle; one word a cycle with no bubble; order kept; at most two
words held. The output word is held until taken.

5. Register bridge ``acg_reg_bridge``
-------------------------------------

Parameters: ``req_t`` (default ``acg_pkg::acg_reg_req_t``), ``rsp_t`` (default
``acg_pkg::acg_reg_rsp_t``), ``ALIVE_CYCLES`` (>= 2, default 4).

=================  =====  =========  ====================================================
port               dir    type       function
=================  =====  =========  ====================================================
``src_clk_i``      in     logic      requester clock (bus domain)
``src_rst_ni``     in     logic      requester reset
``src_req_i``      in     ``req_t``  access from the requester
``src_rsp_o``      out    ``rsp_t``  answer to the requester (``ready`` for one cycle)
``dst_clk_i``      in     logic      responder clock (core or sample domain)
``dst_rst_ni``     in     logic      responder reset
``dst_req_o``      out    ``req_t``  access to the responder (held until ``ready``)
``dst_rsp_i``      in     ``rsp_t``  answer of the responder
=================  =====  =========  ====================================================

5.1 Transfer
~~~~~~~~~~~~

Four-phase request/acknowledge on single flops that cross through ``acg_sync_2ff``:

1. Source, idle, sees ``src_req_i.valid``: copies the whole request into ``req_hold_q`` and
   raises ``req_lvl_q`` (same edge).
2. Destination sees the synchronized request level: only then copies ``req_hold_q`` (stable
   for at least two destination edges) into its own register and drives ``dst_req_o`` with
   ``valid`` high until ``dst_rsp_i.ready``.
3. Destination copies ``rdata`` and ``err`` into hold registers and raises ``ack_lvl_q``.
4. Source sees the synchronized acknowledge: copies the held response, answers
   ``src_rsp_o.ready = 1`` for one cycle, and lowers ``req_lvl_q``.
5. Destination sees the request level low and lowers ``ack_lvl_q``; the source is idle again
   when it sees the acknowledge low.

No multi-bit value is sampled while it changes: the request payload changes only while the
source is idle with the acknowledge low, the response payload only while the destination
runs an access with the request level high. For that reason neither payload register is
reset (an asynchronous reset must not change a value that the other side may be sampling).
The source takes a new request only when no answer is on its port (the requester still holds
``valid`` in the cycle it sees ``ready``).

Latency from ``src_req_i.valid`` to ``src_rsp_o.ready``: 1 source cycle, 2 to 3 destination
cycles of synchronization, 1 destination cycle to start the access, the responder's
latency, 1 destination cycle for the acknowledge, 2 to 3 source cycles of synchronization and
1 source cycle for the answer. The return to idle adds 2 to 3 destination and 2 to 3 source
cycles before the next access can start. Register accesses are not throughput-critical: the
bridge carries one access at a time.

5.2 Destination in reset
~~~~~~~~~~~~~~~~~~~~~~~~

The destination drives an *alive* level, a flop that is low in reset and rises
``ALIVE_CYCLES`` destination cycles after the reset is released; it crosses to the source
through ``acg_sync_2ff`` (reset value 0). Every destination reset, however short, therefore
gives a low level of at least ``ALIVE_CYCLES`` destination cycles, which the source is
certain to see when ``ALIVE_CYCLES`` destination periods exceed two source periods (the
default 4 covers a source period up to twice the destination period; bus to core and bus to
sample are both inside that). The formal proof of the bridge (test plan, Formal proofs)
assumes that ratio as at most two destination edges between two source edges.

While the source sees the alive level low it answers every access with ``err = 1`` and
``rdata = 0`` one cycle after ``valid`` (state ``S_DEAD``); an access waiting for its
acknowledge when the level drops is answered the same way. During the first 3 source cycles
after a source reset accesses wait (the synchronized alive level is not yet meaningful);
after a common reset release, accesses are answered ``err`` until the destination has been
out of reset for ``ALIVE_CYCLES`` destination cycles plus 2 to 3 source cycles.

5.3 Resets during a transfer
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

* After its own reset, and after it has seen the destination in reset, the source runs a
  resynchronization handshake before it accepts an access: it raises ``sync_req_lvl_q``,
  waits for ``sync_ack_lvl_q``, lowers the request and waits for both acknowledges low. The
  destination answers the sync request only from idle and only once it sees the access
  request level low, so an acknowledge of an access from before the reset is never taken for
  a new access.
* After a destination reset the destination ignores a request level that is still high
  (state ``D_WAIT_LOW``) until it has seen it low: an access that the source has already
  answered ``err`` is not performed afterwards.
* Effects: an access in flight when the source resets may still be performed by the
  destination; its answer is dropped. An access in flight when the destination resets is
  answered ``err`` (it may have been performed in part or whole). Neither side waits for
  ever in any order of resets.

5.4 States and assertions
~~~~~~~~~~~~~~~~~~~~~~~~~

Source: ``S_START`` (3 cycles after reset), ``S_DEAD``, ``S_SYNC_REQ``, ``S_SYNC_REL``,
``S_IDLE``, ``S_WAIT_ACK``, ``S_WAIT_REL``. Destination: ``D_WAIT_LOW`` (after reset),
``D_IDLE``, ``D_ACCESS``, ``D_ACK``, ``D_SYNC_LOW``, ``D_SYNC_ACK``. Assertions: both
register ports are checked by ``acg_reg_port_chk`` (section 5.5) on their own clocks; the
request level rises only with the acknowledge low; access and sync levels never high together
(each side).

5.5 Register-port checker ``acg_reg_port_chk``
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Simulation-only checker (whole body inside ```ifndef SYNTHESIS``) with the type parameters
``req_t`` and ``rsp_t``, a clock, a reset and the observed request and response as inputs.
The register-port units (each responder, the demux, the bridge, acg_regs, acg_axil_sub) instantiate it in their assertion sections.
It checks: ``valid`` and ``ready`` known; ``ready`` only with ``valid``; ``ready`` never high
on two consecutive cycles; a request not answered in a cycle is presented unchanged (valid,
``write``, ``addr``, ``wdata``, ``wstrb``) in the next cycle. Messages name the instance path.

6. Arbiters
-----------

6.1 ``acg_arb_rr``
~~~~~~~~~~~~~~~~~~

Parameter ``N`` (>= 2). Ports: ``clk_i``, ``rst_ni``, ``req_i[N-1:0]``, ``ack_i``,
``gnt_o[N-1:0]`` (one-hot, zero when no request), ``gnt_idx_o`` (``$clog2(N)`` bits, zero
when no request).

The grant is combinational from ``req_i`` and a pointer register (reset 0): the lowest request
at an index >= pointer wins; if there is none, the lowest request overall. In a cycle with
``ack_i`` high and at least one request, the pointer becomes ``gnt_idx_o + 1`` (wrapping from
``N - 1`` to 0) at the edge. A requester that keeps its request is granted within ``N - 1``
taken grants of others. ``ack_i`` without a request is ignored. Assertions: grant one-hot or
zero, grant only to a requester, some grant when any request, pointer below ``N``.

6.2 ``acg_arb_fixed``
~~~~~~~~~~~~~~~~~~~~~

Parameter ``N`` (>= 2). Ports: ``req_i``, ``gnt_o``, ``gnt_idx_o``. Combinational; the
lowest-index request wins (``gnt_o = req_i & -req_i``). Deferred immediate assertions check
one-hot, subset and "some grant when any request" whenever ``req_i`` is known.

7. RAM wrappers
---------------

7.1 Behaviour (both wrappers, every technology)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``acg_ram_sp #(WORDS, WIDTH)``: ports ``clk_i``, ``req_i``, ``we_i``, ``addr_i``
(``$clog2(WORDS)`` bits), ``wdata_i``, ``rdata_o``. One access a cycle: ``req_i`` with
``we_i`` writes, ``req_i`` without ``we_i`` reads. ``rdata_o`` is the read word from the edge
after the read until the next read; a write or an idle cycle leaves it unchanged (there is no
write-through). ``addr_i`` must be below ``WORDS`` when ``req_i`` is high (asserted).

``acg_ram_1r1w #(WORDS, WIDTH)``: ports ``clk_i``, ``wr_en_i``, ``wr_addr_i``,
``wr_data_i``, ``rd_en_i``, ``rd_addr_i``, ``rd_data_o``. A write and a read in the same cycle
at different addresses; read data from the edge after ``rd_en_i`` until the next read.
Reading the address written in the same cycle is not allowed (asserted); a caller that needs
the new value forwards the write data itself.

Contents and read data are undefined until written and read. No wrapper has a reset.
``WORDS`` >= 2, any value (not only powers of two).

7.2 Technology mapping
~~~~~~~~~~~~~~~~~~~~~~

Without ``ACG_ASAP7`` the wrappers are a behavioral array (this is the simulation model and
what the lint and elaboration flows see). With ``ACG_ASAP7`` an array of at most 4,096 bits
stays a behavioral array (the layout flow turns it into flops); a larger array is built from
ASAP7 macros by ``acg_ram_sp_asap7`` (fakeram7 and fakeram, single port, no write mask) or
``acg_ram_1r1w_asap7`` (fakeregfile, one read and one write port, bit write mask tied to all
ones for the used bits).

Tile shape: at elaboration ``acg_asap7_pkg::sp_choose`` / ``rf_choose`` takes, over every
shape of its kind in the table below, the one that tiles the array with the fewest macros,
``ceil(WORDS / words) * ceil(WIDTH / bits)``; ties go to the fewest unused macro bits
(``tiles * words * bits - WORDS * WIDTH``), then to the least footprint including the 2 um
placement halo on each side (``MACRO_PLACE_HALO``, ``tiles * (w + 4 um) * (h + 4 um)``), then to
the lower table index. The macro count decides first because every macro is placed on its own
by the floorplan with its halo and power ring, pays its own periphery, and loads the wrapper's
address, enable and write-data nets once more; a footprint rule would prefer many narrow
tiles (64 x 28 for a 64 x 512 array: 19 tiles, against 2 of 64 x 256 for about 7% more
footprint).

======================  =====  ====  ===================  ======
macro                   words  bits  footprint (um)       kind
======================  =====  ====  ===================  ======
fakeram7_64x21          64     21    5.51 x 11.2          1RW
fakeram7_64x25          64     25    13.11 x 6.0          1RW
fakeram7_64x28          64     28    14.63 x 6.0          1RW
fakeram7_64x256         64     256   33.25 x 46.8         1RW
fakeram7_128x64         128    64    16.72 x 21.6         1RW
fakeram7_256x32         256    32    8.36 x 42.0          1RW
fakeram7_256x34         256    34    8.93 x 42.0          1RW
fakeram7_256x256        256    256   33.25 x 84.0         1RW
fakeram7_2048x39        2048   39    20.33 x 166.6        1RW
fakeram_256x128         256    128   16.72 x 84.0         1RW
fakeram_256x64          256    64    16.72 x 42.0         1RW
fakeram_32x46           32     46    6.08 x 11.2          1RW
fakeram_512x8           512    8     4.18 x 42.0          1RW
fakeram_64x20           64     20    5.32 x 11.2          1RW
fakeram_64x22           64     22    5.89 x 11.2          1RW
fakeregfile_32x46       32     46    6.08 x 16.8          1R1W
fakeregfile_64x64       64     64    8.36 x 28.0          1R1W
fakeregfile_128x64      128    64    8.36 x 33.6          1R1W
======================  =====  ====  ===================  ======

The table holds every RAM macro of the platform (``$FLOW_HOME/platforms/asap7``, LEF and NLDM
Liberty): the ``fakeram_*`` shapes have the pins, pin directions and timing arcs of the
``fakeram7_*`` shapes (``clk``, ``ce_in``, ``we_in``, ``addr_in``, ``wd_in``, ``rd_out``; the same
Liberty delay and setup tables), so one tile module serves both. A single-port RAM takes only
single-port shapes and a one-read one-write RAM only the fakeregfile shapes (a single-port
macro cannot serve a read and a write in one cycle). Under the rule, the small shapes
(fakeram7_64x21, 64x25, 64x28, fakeram_32x46, 512x8, 64x20, 64x22) are never chosen for an
array above the flop threshold: some larger shape holds such an array in no more tiles with
fewer unused bits (found by evaluating a copy of the rule in Python over every array of 2 ..
4,096 words and 1 .. 1,024 bits above 4,096 bits; the SystemVerilog functions themselves were
checked on the shipped configurations' arrays, below). They stay in the table so that the rule
sees every shape the platform offers.

Tiling: ``BANKS = ceil(WORDS / words)`` depth banks selected by the address bits above the
macro address (only the addressed bank is enabled: ``ce_in`` for fakeram7 and fakeram,
``wen_in`` and ``ren_in`` for fakeregfile) and ``SLICES = ceil(WIDTH / bits)`` width slices
side by side (the last slice padded: write data zero, fakeregfile mask zero, read bits
unused). A macro deeper than the array takes the array's address zero-extended. The bank
index of a read is registered with the read and selects the bank outputs in the next cycle.
The macros drive undefined data after a write or an idle cycle, so each mapped wrapper keeps
a hold register of ``WIDTH`` bits: ``rdata_o`` is the selected macro output in the cycle after
a read and the hold register otherwise. Macro pins are active high (``ce_in``, ``we_in``,
``wen_in``, ``ren_in``, ``wmask_in`` bit = 1 writes); both fakeregfile clocks take ``clk_i``.
Macro read latency is one cycle, as the wrapper's.

Arrays of the shipped configurations and the macros built for them, as elaborated
(``python3 syn/acg_ram_tiles.py --cfg main`` and ``--cfg small``: slang elaborates ``acg_top``
with ``ACG_ASAP7`` and the script counts the macro instances under each wrapper). Count is the
number of wrappers of that shape in the configuration; "flops" is an array of at most 4,096
bits.

========================  ============  =====  =======================  ============  =====  =======================
array                     main          count  macros each              smallest      count  macros each
                          words x bits                                  words x bits
========================  ============  =====  =======================  ============  =====  =======================
sample buffer bank        2048 x 65     16     2 x fakeram7_2048x39     2048 x 33     1      1 x fakeram7_2048x39
memory-code RAM           4096 x 64     1      4 x fakeram7_2048x39     256 x 64      1      1 x fakeram_256x64
front-end coefficients    32 x 192      4      3 x fakeregfile_64x64    32 x 96       1      flops
front-end history         32 x 320      4      5 x fakeregfile_64x64    32 x 160      1      3 x fakeregfile_64x64
front-end monitor         256 x 25..29  12     2 x fakeregfile_128x64   128 x 33      3      1 x fakeregfile_128x64
channel state             1024 x 128    1      16 x fakeregfile_128x64  64 x 128      1      2 x fakeregfile_64x64
channel configuration     2048 x 128    1      32 x fakeregfile_128x64  128 x 128     1      2 x fakeregfile_128x64
channel NCO shadow        128 x 66      1      2 x fakeregfile_128x64   8 x 66        1      flops
scheduler START/END/SE    128 x 48      12     1 x fakeregfile_128x64   no RAM
scheduler EPS store       256 x 24      4      2 x fakeregfile_128x64   no RAM
scheduler grant store     64 x 112      4      2 x fakeregfile_64x64    no RAM
tracking message buffer   8 x 798       1      13 x fakeregfile_64x64   8 x 538       1      9 x fakeregfile_64x64
tracking state buffer     16 x 257      1      5 x fakeregfile_64x64    16 x 257      1      5 x fakeregfile_64x64
tracking beat buffers     64 x 128      3      2 x fakeregfile_64x64    64 x 128      3      2 x fakeregfile_64x64
tracking slot: filter     20 x 332      1      6 x fakeregfile_64x64    16 x 332      1      6 x fakeregfile_64x64
tracking slot: code       20 x 487      1      8 x fakeregfile_64x64    16 x 487      1      8 x fakeregfile_64x64
tracking slot: output     20 x 466      1      8 x fakeregfile_64x64    16 x 466      1      8 x fakeregfile_64x64
tracking slot: acc.       20 x 512      1      8 x fakeregfile_64x64    32 x 256      1      4 x fakeregfile_64x64
tracking slot: CF         40 x 193      1      4 x fakeregfile_64x64    32 x 193      1      4 x fakeregfile_64x64
tracking slot: CD         40 x 177      1      3 x fakeregfile_64x64    32 x 177      1      3 x fakeregfile_64x64
loop state                128 x 257     1      5 x fakeregfile_128x64   16 x 257      1      5 x fakeregfile_64x64
tracking active set       16 x 449      1      8 x fakeregfile_64x64    16 x 449      1      8 x fakeregfile_64x64
lock state                128 x 467     1      8 x fakeregfile_128x64   16 x 467      1      8 x fakeregfile_64x64
C/N0 average              128 x 45      1      1 x fakeregfile_128x64   128 x 45      1      1 x fakeregfile_128x64
bit-sync history/energy   256 x 64      1      2 x fakeregfile_128x64   128 x 64      1      1 x fakeregfile_128x64
integration memory bank   64 x 512      64     2 x fakeram7_64x256      64 x 256      4      1 x fakeram7_64x256
job descriptors           256 x 32      1      2 x fakeregfile_128x64   64 x 32       1      flops
DMA staging (per ring)    64 x 129      4      3 x fakeregfile_64x64    32 x 129      4      3 x fakeregfile_32x46
DMA ring beat buffer      128 x 128     1      2 x fakeregfile_128x64   64 x 128      1      2 x fakeregfile_64x64
macros, whole block                            399                                           106
========================  ============  =====  =======================  ============  =====  =======================

Files: ``rtl/common/tech/asap7/asap7.f`` (``acg_asap7_pkg``, the two mapping modul  es and their
tile modules) is added after ``rtl/common/common.f`` when ``ACG_ASAP7`` is defined  .
``rtl/common/tech/asap7/models/models.f`` holds simulation models written for this   project,
with the macros' pin names and read latency (``fakeram7_*``, ``fakeregfile_*`` and   the clock
gate cell ``ICGx1_ASAP7_75t_R``); they drive undefined read data whenever the macr  o would, so
a simulation with ``-DACG_ASAP7`` checks that the wrappers never rely on a held ma  cro output.
In the layout flow the macros come from the platform's LEF and Liberty and the mod  els are not
read (the flow reads the Liberty cells before the sources, so the macro and cell n  ames
resolve). The platform's own Verilog macro views are not used.

8. Clock gate ``acg_clock_gate``
--------------------------------

Ports: ``clk_i``, ``en_i``, ``test_en_i``, ``clk_o``. ``clk_o = clk_i & en`` where
``en = en_i | test_en_i`` is captured while ``clk_i`` is low and held through the high phase,
so a change of ``en_i`` never cuts or creates a pulse. ``en_i`` must come from a rising-edge
register of the ``clk_i`` domain; when it rises after the edge that starts cycle n, the gated
clock delivers the edge that starts cycle n + 1. With ``ACG_ASAP7`` the cell is
``ICGx1_ASAP7_75t_R`` (``CLK``, ``ENA`` = ``en_i``, ``SE`` = ``test_en_i``, ``GCLK``);
otherwise the enable is registered on the falling edge of ``clk_i`` (no latch in the
elaborated design, same gating for an enable from a rising-edge register).

9. Leading-zero count ``acg_lzc``
---------------------------------

Parameter ``WIDTH`` (>= 2). Ports: ``in_i[WIDTH-1:0]``, ``cnt_o`` (``$clog2(WIDTH + 1)``
bits), ``empty_o``. ``cnt_o`` is the number of zeros above the highest one (``in_i[WIDTH-1]``
is the most significant bit); for ``in_i = 0``, ``cnt_o = WIDTH`` and ``empty_o = 1``.
Combinational, a tree of ``$clog2(WIDTH)`` levels of 2:1 multiplexers (the input is padded
with zeros below bit 0 to a power of two).

10. Vectoring CORDIC ``acg_cordic_vec``
---------------------------------------

Parameters: ``IN_W`` (>= 2, default 16), ``ITER`` (1 .. 32, default 16), ``PH_W`` (4 .. 32,
default 16), ``GUARD`` (default 2), ``tag_t`` (default ``logic``).

Ports: ``clk_i``, ``rst_ni``; ``valid_i``, ``x_i``, ``y_i`` (signed ``IN_W``), ``tag_i``;
``valid_o``, ``mag_o`` (unsigned ``IN_W + 2``), ``phase_o`` (signed ``PH_W``), ``tag_o``.

Latency ``ITER + 1`` cycles (one register after the pre-rotation and one after each
micro-rotation, one add/subtract of ``DW = IN_W + 2 + GUARD`` bits per register stage); one
input every cycle; no back-pressure; ``tag_i`` travels with its sample.

Exact integer algorithm (a model matching it is bit-exact):

1. ``X = x * 2^GUARD``, ``Y = y * 2^GUARD`` (``DW``-bit signed).
2. Pre-rotation into the right half-plane, with ``Q = 2^(PH_W-2)`` (a quarter turn):

   * ``x >= 0``: ``(X, Y, Z) = (X, Y, 0)``;
   * ``x < 0`` and ``y >= 0``: ``(X, Y, Z) = (Y, -X, +Q)`` (rotation by -90 degrees);
   * ``x < 0`` and ``y < 0``: ``(X, Y, Z) = (-Y, X, -Q)`` (rotation by +90 degrees).

3. For ``i = 0 .. ITER - 1``, with ``A_i = floor(atan(2^-i) / (2 * pi) * 2^PH_W + 0.5)``
   (round to nearest of the table constant, computed at elaboration from ``atan(2^-i) /
   (2 * pi)`` typed in to 17 digits):

   * ``Y >= 0``: ``X' = X + (Y >>> i)``, ``Y' = Y - (X >>> i)``, ``Z' = Z + A_i``;
   * ``Y < 0``: ``X' = X - (Y >>> i)``, ``Y' = Y + (X >>> i)``, ``Z' = Z - A_i``

   (both shifts use the values before the stage; ``Z`` wraps modulo ``2^PH_W``).

4. ``phase_o = Z`` as a ``PH_W``-bit two's complement fraction of a full turn
   (``2^PH_W`` = 360 degrees, so ``-2^(PH_W-1)`` is -180 degrees); ``mag_o = X >>> GUARD``
   (``X`` is never negative).

``mag_o`` is ``K * sqrt(x^2 + y^2)`` with the CORDIC gain ``K = prod sqrt(1 + 2^-2i)``
(about 1.6468 for ``ITER`` >= 8) not compensated; the widths cannot overflow
(``K * sqrt(2) * 2^(IN_W-1) < 2^(IN_W+1)``). For ``PH_W = 16``: ``A_0 = 8192``,
``A_1 = 4836``, ``A_2 = 2555``. The input (0, 0) gives ``mag_o = 0`` and
``phase_o = sum of A_i`` (all rotations clockwise). Accuracy, from the bit-exact model on
20,000 random vectors with ``|(x, y)| >= 2^(IN_W-4)``: worst phase error 3.5 LSB for
``IN_W = ITER = PH_W = 16``, ``GUARD = 2``; the error grows as the vector gets shorter, so a
caller normalizes small vectors first (``acg_lzc``).

Assertion: ``X`` is non-negative after every stage.

``acg_cordic_iter`` is the same algorithm with one set of ``X``, ``Y``, ``Z`` registers: the
start cycle registers the pre-rotation, the next ``ITER`` cycles one micro-rotation each, so its
results equal ``acg_cordic_vec``'s with the same parameters bit for bit. Extra ports:
``ready_o`` (no rotation running; a start is accepted also in the cycle of ``valid_o``).
Latency ``ITER + 1`` cycles, one vector at a time; the results are held until the next start.
Assertion: ``valid_i`` only with ``ready_o``. Used by the loop engine's iterative form; its
equality with ``acg_cordic_vec`` was checked on 11,764 random and edge vectors in a stand-alone
Verilator bench (not committed) and is checked in every test_trk case of the iterative form
against the model.

11. Dividers ``acg_div`` and ``acg_div_iter``
--------------------------------------------

Parameters: ``NUM_W`` (>= 2, default 32), ``DEN_W`` (>= 1, default 32), ``Q_W`` (>= 2,
default 32), ``FRAC`` (default 16), ``tag_t``.

Ports: ``clk_i``, ``rst_ni``; ``valid_i``, ``num_i`` (signed ``NUM_W``), ``den_i`` (unsigned
``DEN_W``), ``tag_i``; ``valid_o``, ``quo_o`` (signed ``Q_W``), ``sat_o``,
``div_by_zero_o``, ``tag_o``.

Result: ``quo_o = trunc(num_i * 2^FRAC / den_i)`` saturated to
``[-2^(Q_W-1), 2^(Q_W-1) - 1]``; ``sat_o`` is high when the result was saturated.
``den_i = 0`` gives ``2^(Q_W-1) - 1`` for ``num_i >= 0`` (including 0) and ``-2^(Q_W-1)``
for ``num_i < 0``, with ``div_by_zero_o = 1`` and ``sat_o = 1``.

Algorithm (radix-2 restoring, one quotient bit per register stage):

1. Stage 1: ``N = |num_i| * 2^FRAC`` (``NUM_W + FRAC`` bits); ``H = N >> Q_W`` (the part
   above the quotient bits), ``L = N mod 2^Q_W``; sign and ``den_i == 0`` registered.
2. Overflow (beside the first quotient stage): ``H >= den_i`` means the magnitude needs more
   than ``Q_W`` bits; the result saturates.
3. Stages 2 .. ``Q_W + 1``: partial remainder ``R`` (``DEN_W`` bits) starts at ``H``; stage k
   forms ``R' = 2 * R + (bit Q_W - k of L)``; if ``R' >= den_i`` the quotient bit is 1 and
   ``R = R' - den_i``, else 0 and ``R = R'``. (Without overflow ``R < den_i`` throughout.)
4. Stage ``Q_W + 2``: with ``M`` the ``Q_W``-bit magnitude, a positive result saturates when
   ``M > 2^(Q_W-1) - 1``, a negative one when ``M > 2^(Q_W-1)``; otherwise
   ``quo_o = +M`` or ``-M``.

Latency ``Q_W + 2`` cycles; one input every cycle; no back-pressure. Each quotient stage is one
``DEN_W + 1``-bit subtraction and a multiplexer. Assertions: initial remainder below the
denominator when there is no overflow; divide by zero always saturates.

The operand preparation of step 1 (``acg_div_prep``) and the sign and saturation of step 4
(``acg_div_sat``) are combinational cells shared with ``acg_div_iter``.

Iterative divider ``acg_div_iter``. The same parameters and ports with one more, ``II`` (>= 1):
the results, flags and latency (``Q_W + 2`` cycles) of ``acg_div`` for callers whose starts are
at least ``II`` cycles apart. It holds ``UNITS = ceil((Q_W + 1) / II)`` iterative units; a start
loads the next unit in turn with the prepared operands and its tag, the unit produces one
quotient bit a cycle for ``Q_W`` cycles (the overflow compare beside the first), and one shared
output stage applies sign and saturation to the finishing unit. A unit is busy ``Q_W + 1``
cycles, so starts ``II`` cycles apart always find their unit free. ``II >= Q_W + 1`` gives one
unit for a caller that starts one division at a time. Users: the loop engine's DLL divider
(``II = 8``, three units for ``Q_W = 17``), the lock unit's two C/N0 dividers (``LOCK_II = 8``)
and the acquisition control's noise and ratio divider (one unit: its divisions run one at a
time).
Assertions: a start finds its unit idle or finishing; at most one unit finishes in a cycle;
divide by zero always saturates.

12. What was run
----------------

Lint: every cell with ``verilator --lint-only -Wall`` and ``slang`` on its own and in a
wrapper that instantiates each cell at two parameter sets, with and without ``ACG_ASAP7``.
The only Verilator warnings left are ``SYNCASYNCNET`` on every reset used both by
asynchronous-reset flops and by ``disable iff`` of the assertions (a Verilator 5.052 report on
the assertions, not on the logic), and ``UNUSEDPARAM`` on package constants. Elaboration:
``yosys read_slang; proc; check -assert`` reports no problem on each synthesizable cell;
the mapped RAM wrappers were elaborated against the platform Liberty views.
The tiling rule with the 15 single-port shapes: ``acg_top`` with ``ACG_ASAP7`` and the macro
models passes ``slang -Werror`` on both configurations, ``python3 syn/acg_ram_tiles.py`` lists
the macros of both (table in section 7.2), and the RAM cases of ``dv/tests/test_cc.py``
(``ACG_SUITE=full python3 -m pytest -p no:cacheprovider -q -n 1 dv/tests/test_cc.py -k ram``,
single-port 2048 x 64, 2048 x 32 and 100 x 50, one-read one-write 64 x 128 and 512 x 100 on
macros, 16 x 128 in flops) pass.
The unit tests of these cells are ``dv/tests/test_cc.py``, written from this chapter.
