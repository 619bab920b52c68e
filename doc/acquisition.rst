Acquisition path
================

Of the acquisition path, only the snapshot decimator is in the RTL so far.
This document holds its specification and the rules that are already
settled for the rest, so that the register interface and the tests can be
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

Snapshot
--------

The snapshot decimator ``hwk_snap_top`` records 20 ms of each band at
2.048 Msps. It takes the sample pairs that the sample port writes into the
rings, mixes each band to zero IF with its own IF NCO, integrates and dumps
with a fractional NCO, requantizes every output to a 4-bit complex sample and
stores four outputs per 32-bit word in a 10,240-word RAM per band. The
arithmetic below is exact, and a reference model that follows it reproduces
every stored word.

Capture window
~~~~~~~~~~~~~~

A capture with start block B has the start sample s0 = 256B and uses, in each
selected band, the 327,360 input samples with indices s0 + n for n = 0 to
327,359. These give exactly 40,960 outputs, because 327,360 = 320 x 1023 and
every 1023 inputs give 128 outputs. The IF rate W and the shift h of a band
are taken when the capture command is accepted and hold for the whole
capture.

Mixing
~~~~~~

Input n has the levels xI = 2cI+1 and xQ = 2cQ+1 of its codes. The IF phase
is a 32-bit fraction of a cycle that starts at zero on the start sample::

    theta(0)   = 0
    theta(n+1) = theta(n) + W                     (mod 2^32)

W is the band's signed IF rate in 2^-32 cycle per sample (two's complement,
wrapping). The table index takes the correlator's carrier dither, the
bit-reversed low byte of the sample index. Because s0 is a multiple of 256,
that byte is n mod 256::

    k(n) = ((theta(n) + bitrev8(n mod 256) * 2^16) mod 2^32) >> 24

C[k] and S[k] are the 256-entry carrier table of the correlator (see the
replica definition in the interface specification). The input is rotated by
the negated IF phase::

    yI(n) = xI C[k] + xQ S[k]
    yQ(n) = xQ C[k] - xI S[k]

Every yI and yQ lies within +-3810.

Integrate and dump
~~~~~~~~~~~~~~~~~~

Input n is added into output m = floor(128 n / 1023). Output m is therefore
the sum of yI(n) and of yQ(n) over the inputs n with
floor(128 n / 1023) = m, which are 8 inputs for most outputs and 7 inputs for
one output in every 128. In the RTL a 10-bit phase f starts at zero on the
start sample, every input adds 128 to it, and an input at which f + 128
reaches 1023 or more is the last input of its output, after which f becomes
f + 128 - 1023. The sums AI(m) and AQ(m) lie within +-30,480.

Requantization
~~~~~~~~~~~~~~

With the band's shift h (0 to 15), each sum A is mapped to the 4-bit code::

    c = clamp(floor(A / 2^(h+1)), -8, 7)

The level 2c+1 is the odd integer nearest to A / 2^h, with a tie (A / 2^h an
even integer) going to the larger level, and it saturates at -15 and +15. The code
keeps the project's sample format, so the stored stream has no DC term.

Storage
~~~~~~~

Output m is stored in word floor(m / 4) of the band's RAM, in lane m mod 4.
A word is a ``snap_word_t``: lane j occupies bits 8j+7 to 8j, and within a
lane the I code is in the upper four bits and the Q code in the lower four,
as in the sample rings. Word 0 holds outputs 0 to 3.

Control
~~~~~~~

A capture command names the start block B and the bands to record. Both bands
of one command start on the same sample s0, and the start is offered to the
scheduler on ``snap_next_valid_o`` and ``snap_next_o`` until ``snap_take_i``
pulses. The scheduler then latches every enabled L1 channel at s0 (latch kind
``LatchSnapshot``) as the round of block B passes it. A band shows
``capturing`` from the command until its last word is written, and then
``valid`` until the release. The acquisition controller reads a band only
while it is valid, one word per cycle, and the data appears
``SnapReadLatency`` (two) cycles after the request.

The bands and the latches form one snapshot, which is held until the host
releases it. A capture command is refused with SLVERR and sets the refusal
bit in ``SNAP_STATUS`` when any of these holds:

- a band is valid or capturing, so the snapshot has not been released,
- ``search_busy_i`` is set for a selected band,
- block B has begun, which is the case when ``sample_index_i`` is at or
  above 256B in the cycle the command is decoded,
- no band is selected.

A release command frees both bands and the latches, pulses ``release_o`` for
one cycle and clears the start offered to the scheduler. It is refused with
SLVERR while ``search_busy_i`` is set for either band. A release with nothing
held is accepted and only pulses ``release_o``. A release during a capture
stops it. Note that the snapshot latches of a start that the scheduler has
already taken can reach the latch store after ``release_o``, so the store
should accept a snapshot latch only while the L1 band is capturing and its
sample equals the band's start.

A sample loss (``sample_loss_i`` asserted in any cycle while the band is
capturing, which is how a sample-domain reset or a FIFO overflow shows in the
core domain) sets the band's ``invalid`` bit. The capture still runs to its end and the band
becomes valid, but its data must not be searched. The bit clears at the
release. A core reset returns both bands to idle, clears the start offered to
the scheduler and clears every status bit, and the RAM contents are then
undefined.

The command check relies on the sample port delivering pairs at least four
core cycles apart. At the specified clocks they are about 32 cycles apart.

Ports
~~~~~

Types are defined in ``hwk_pkg``. Index 0 of a per-band port is L1 and
index 1 is L2.

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Type
     - Meaning
   * - ``clk_i``, ``rst_ni``
     - in
     - logic
     - core clock, asynchronous active-low core reset
   * - ``stream_valid_i``, ``stream_i``, ``sample_index_i``
     - in
     - logic, ``band_pair_t``, ``sample_index_t``
     - sample pairs and the sample index from the sample port
   * - ``sample_loss_i``
     - in
     - logic
     - sample loss, asserted with the first pair after a gap
   * - ``snap_next_valid_o``, ``snap_next_o``
     - out
     - logic, ``sample_index_t``
     - capture start offered to the scheduler
   * - ``snap_take_i``
     - in
     - logic
     - the scheduler has taken the offered start
   * - ``search_busy_i``
     - in
     - logic [1:0]
     - per band, a search of the snapshot runs or is queued
   * - ``rd_valid_i``, ``rd_req_i``
     - in
     - logic, ``snap_rd_req_t``
     - read request (band and word address), one per cycle
   * - ``rd_data_o``
     - out
     - ``snap_word_t``
     - read data, ``SnapReadLatency`` cycles after the request
   * - ``status_o``
     - out
     - ``snap_status_t`` [1:0]
     - per band: valid, capturing, invalid and start sample index
   * - ``release_o``
     - out
     - logic
     - one-cycle pulse on an accepted release
   * - ``reg_req_i``, ``reg_rsp_o``
     - in, out
     - ``reg_req_t``, ``reg_rsp_t``
     - registers 0x1000 to 0x10FF

Implementation
~~~~~~~~~~~~~~

Each band has its own datapath and RAM, so both samples of a pair enter in
the same cycle. The datapath is a pipeline with one stage each for the IF
phase and dither, the table index, the table lookup into the correlator's
5 x 8 multipliers (three stages), the I and Q sums, the integrate and dump,
the requantization and the packing. A word reaches the RAM nine cycles after
its last pair. The RAM is a ``hwk_ram_sp`` of 10,240 x 32 (five 2048-word
macros). A write takes the port, so the acquisition controller must not read
a band while it is capturing, and an assertion checks this.

A register request is answered three cycles after it arrives. The first
cycle holds the request, the second compares the two halves of the sample
index with the start sample, and the third decides and answers. A capture
or release takes effect in the cycle after the answer.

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
