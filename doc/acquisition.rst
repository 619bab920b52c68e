Acquisition path
================

The acquisition path is not yet in the RTL. This document holds the rules
that are already settled, so that the register interface and the tests can be
written against them.

Snapshot ownership
------------------

A capture records 20 ms of each band at 2.048 Msps from a chosen block
onward, and the snapshot start latches every L1 channel into the snapshot
latch store. The snapshot and its latches stay valid until the host issues a
release command. Hardware never releases them on its own, because it cannot
know whether another search of the same snapshot (for example a CM search
that needs the L1 window after an L1 search) will follow.

A capture is refused with SLVERR while a snapshot is held. A release is
refused with SLVERR while a search is running or queued. A release with no
snapshot held is accepted and does nothing.

Block exponents in noncoherent accumulation
-------------------------------------------

Every FFT frame is normalized on entry, and its block exponent counts the
stage shifts less the input normalization. An inverse frame of the search is
the product of a forward frame and a stored code spectrum, so its scale
depends on three exponents. The exponent used to align its squared output is
the sum of the forward frame's exponent, the code spectrum's exponent and the
inverse frame's own exponent. Squared outputs are aligned by twice the
difference of that sum from the reference before they are added. Two
milliseconds of equal signal power therefore add with equal weight, whatever
the peaks of their frames were.
