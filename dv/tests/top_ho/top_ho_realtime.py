"""Top level, acquisition with hardware handover and closed-loop tracking of the new channel
(dv/tests/top_ho/top_ho_case.py), the job submitted before the stream starts: the engine runs
in real time, waiting for the writer, and its handover trackers start at the verification
data's first sample before the writer has reached it. Same checks and measurement (line
TOP_HO_MEAS)."""

import pyuvm

from top_ho.top_ho_case import TopHoCase


@pyuvm.test()
class TopHoRealtime(TopHoCase):
    SEED = 7102
    SUBMIT_AT = None
