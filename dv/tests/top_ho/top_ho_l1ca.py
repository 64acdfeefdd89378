"""Top level, acquisition with hardware handover and closed-loop tracking of the new channel
(dv/tests/top_ho/top_ho_case.py): the job is submitted once the writer has passed band sample
2450, beyond the job's search and verification data, so the engine works on buffered samples
and the new channel catches up from its start in the buffer. Measurement on the line
TOP_HO_MEAS."""

import pyuvm

from top_ho.top_ho_case import TopHoCase


@pyuvm.test()
class TopHoL1ca(TopHoCase):
    SEED = 7101
    SUBMIT_AT = 2450
