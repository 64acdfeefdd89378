"""Top level under the tracking-capacity load. Main configuration: 64 channels on band 0
(RF port 0 decimated by 4, 20.46 Msps, GPS L5, 330-chip epochs of 660 samples) and 64
channels on band 1 (RF port 1 decimated by 20, 4.092 Msps, GPS L1 C/A with data bits,
33-chip epochs of 132 samples), all 128 started before the front ends are enabled, each band
carrying eight satellites whose epochs are spread, each channel with its own start sample and
carrier and code errors; both lanes, the loop engine and ring 0 (BURST.LEN 16, coalescing
timeout) run for about 10 epochs of every channel. Smallest configuration: its 8 channels on
the one L1 C/A band, about 13 epochs each.

Checked: every channel's records in ring 0 are compared bit for bit with dv/acg_model/top.py
(the model runs every channel; each channel's records must be its epochs 0, 1, 2, ... in ring
order, so a dropped record fails), and independently of the model every record is
well-formed (type, length, channel, generation, band, no overrun or configuration-error flag,
FIRST only on epoch 0, monotonic TAG_SIDX per channel, write-back words carried into the next
record); the scheduler's OVERRUNS counter is 0, no error interrupt, ring-0 DROP is 0, each
channel has at least its model epochs minus three records; the lane words in the window
match the channels' sample rates (within one epoch per channel at each window edge).
Targets of the requirements checked (a miss fails): lane busy at most 50% of core cycles
(scheduler BUSY/CYCLE over a steady-state window, and the lanes' busy_o from the hierarchy),
epoch close to NCO write-back at most 1,500 core cycles (loop engine LAT_MAX over the run, and
from the hierarchy), ring-0 write-data utilization with coalescing at least 80% (AXI monitor).
Measured and printed (line TOP_LOAD_MEAS): the figures above, each lane's idle cycles between
back-to-back slots (min/mean/max) with the swap condition that held each idle cycle, the
overrun count and the loop engine's STALL_CNT. The idle gap is measured, not checked against
a target here.
The requirement's load is 1 ms epochs; these epochs are 32.3 us, so the loop engine and the
ring see about 30 times the record rate of that load, and each slot is at most one epoch.
"""

import pyuvm

from top_load.top_load_case import TopLoadCase


@pyuvm.test()
class TopLoadFull(TopLoadCase):
    """The short-epoch load of the module docstring."""
