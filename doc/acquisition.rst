Acquisition path
================

The acquisition controller ``hwk_acq_top`` searches a 20 ms snapshot held by
the snapshot decimator for a set of PRNs over a grid of Doppler bins. It
correlates every millisecond of the snapshot against the code in the
frequency domain with the FFT engine, adds the squared correlations of
successive milliseconds on one scale, and reports for each PRN the strongest
code phase and Doppler bin in a 64-byte record. An L2 search for one PRN
uses the CM code by zero-padded partial correlation over a window of code
phases, described under "CM search". This document defines both searches bit
for bit, so that a reference model reproduces every record field.

Every quantity below is an integer. sat16(v) clips v to -32768 to 32767,
sat32u(v) clips v to 0 to 2^32 - 1, and rnd(v, k) is floor((v + 2^(k-1)) /
2^k) for k >= 1 and v for k = 0. FFT frames, block exponents and the
engine's arithmetic are those of the FFT engine document.

Search request
--------------

A search is described by the request registers (see Registers below):

.. list-table::
   :header-rows: 1

   * - Field
     - Meaning
   * - band, code
     - the snapshot band and the code searched (C/A on L1, CM on L2)
   * - PRN mask
     - bit p-1 set searches PRN p, for p = 1 to 32
   * - R_c, R_s
     - Doppler centre and step as signed 32-bit carrier rates in cycles per
       sample times 2^32 at 2.048 Msps (2097.152 per Hz)
   * - N_b
     - number of Doppler bins, 1 to 63
   * - N_m
     - noncoherent length, 1 to 20 (milliseconds for C/A, code segments
       for CM)
   * - S_f, S_i
     - FFT stage-shift schedules for forward and inverse frames
   * - k_p
     - product rounding shift, 0 to 31

PRNs are searched in ascending order. Bin b, for b = 0 to N_b - 1, has the
carrier rate

    R_b = (R_c + (b - floor(N_b / 2))·R_s) mod 2^32

taken as a signed 32-bit value.

Code spectrum
-------------

For PRN p the code frame is the C/A code of PRN p sampled at 2.048 Msps. Its
sample m, for m = 0 to 2047, takes chip j = floor(m·1023 / 2048) of the code,
where chip 0 is the first chip after the G1 and G2 registers are loaded with
all ones. A chip value of 0 gives the sample 127 + 0j and a chip value of 1
gives -127 + 0j. These are the values the wipe-off below gives for the levels
x_i = ±1 and x_q = 0 at phase zero, because the code frame takes the same
path.

The code frame goes through a forward frame with schedule S_f. Its output
X_c[k] and block exponent E_c are kept, and the multiply below uses the
conjugate

    C[k] = Re X_c[k] + j·sat16(-Im X_c[k])

so that only the value -32768 changes (to 32767) and nothing else is
rounded.

Wipe-off
--------

Millisecond n of the snapshot, n = 0 to N_m - 1, is snapshot samples 2048n
to 2048n + 2047 of the searched band, read from snapshot words 512n to
512n + 511 (sample 4a + i in lane i of word a). A snapshot sample with 4-bit codes
(c_i, c_q) stands for the levels x_i = 2c_i + 1 and x_q = 2c_q + 1.

For bin b, the carrier phase at snapshot sample s is

    phi_b(s) = (R_b·s) mod 2^32

with s counted from the first sample of the snapshot, so the phase is
continuous across the milliseconds of one bin. The table index is t =
floor(phi_b(s) / 2^24), and (c, d) are the cosine and sine entries of the
256-entry carrier table of the correlator, c = round(127·cos(2πt/256)) and
d = round(127·sin(2πt/256)). The forward frame of bin b and millisecond n
has the sample

    y[m] = (x_i·c + x_q·d) + j·(x_q·c - x_i·d)

for s = 2048n + m, which is the snapshot sample times c - jd. No value
exceeds 3810 in magnitude. The frame goes through a forward frame with
schedule S_f and gives F[k] with block exponent E_f.

Conjugate multiply
------------------

As F[k] leaves the engine it is multiplied by C[k]:

    P_r = Re F[k]·Re C[k] - Im F[k]·Im C[k]
    P_i = Re F[k]·Im C[k] + Im F[k]·Re C[k]

formed exactly, and the inverse frame is fed with

    Z[k] = sat16(rnd(P_r, k_p)) + j·sat16(rnd(P_i, k_p))

The product's exponent is E_p = E_f + E_c. The constant k_p is not added,
because it is the same for every frame of a search. A value changed by
sat16 sets the product saturation flag of the PRN.

The inverse frame goes through the engine with schedule S_i and gives z[l]
with block exponent E_i. Output index l is the code delay in samples: a
snapshot that holds the code frame delayed by l samples gives its peak at
lag l.

Squared magnitude and alignment
-------------------------------

Each lag gives the unsigned 32-bit power

    q[l] = (Re z[l])^2 + (Im z[l])^2

which is at most 2^31 and never clips. The frame's total exponent is

    T = E_f + E_c + E_i

and the reference T_ref is the total exponent of the first inverse frame of
the PRN (bin 0, millisecond 0). The alignment shift is

    d = 2·(T - T_ref) - H,   H = 6

and the aligned power is

    a[l] = sat32u(q[l]·2^d)       for d >= 0
    a[l] = floor(q[l] / 2^(-d))   for d < 0

so that a[l] is zero for d <= -32. The headroom H keeps the sum of 20
milliseconds of equal exponent below full scale. A value changed by sat32u
sets the accumulation saturation flag of the PRN.

Accumulation
------------

The sums of bin b are

    A_0[l] = a_0[l]
    A_n[l] = sat32u(A_(n-1)[l] + a_n[l])    for n = 1 to N_m - 1

where a_n is the aligned power of millisecond n. The sum of the bin is S_b[l]
= A_(N_m - 1)[l]. A value changed by sat32u sets the accumulation
saturation flag of the PRN.

Peak, second peak and noise floor
---------------------------------

For bin b:

- the peak P_b is the largest S_b[l], and its lag L_b is the smallest l at
  which S_b[l] = P_b,
- the second peak Q_b is the largest S_b[l] over the lags l whose circular
  distance min(|l - L_b|, 2048 - |l - L_b|) from L_b is more than 2 (one chip
  either side),
- the noise floor N_b is floor((S_b[0] + ... + S_b[2047]) / 2048).

The PRN's result is the bin with the largest P_b, the lowest such bin on a
tie. The record carries that bin's P_b, Q_b, N_b, L_b, b and R_b.

Record
------

Every searched PRN gives one 64-byte record to the acquisition ring, in PRN
order. A record is eight 64-bit words, word 0 at the lowest address, each
little endian. Unlisted bits are zero.

.. list-table::
   :header-rows: 1

   * - Word
     - Bits
     - Field
   * - 0
     - 31:0
     - search number (``ACQ_COUNT`` after this search ends)
   * - 0
     - 37:32
     - PRN
   * - 0
     - 40
     - band (0 L1, 1 L2)
   * - 0
     - 41
     - code (0 C/A, 1 CM)
   * - 0
     - 51:48
     - status (0 searched)
   * - 0
     - 56
     - accumulation saturated
   * - 0
     - 57
     - product saturated
   * - 0
     - 58
     - an FFT frame of the PRN saturated (the engine's flag)
   * - 1
     - 63:0
     - snapshot start sample index
   * - 2
     - 31:0
     - peak P_b
   * - 2
     - 63:32
     - second peak Q_b
   * - 3
     - 31:0
     - noise floor N_b
   * - 3
     - 42:32
     - lag L_b in samples
   * - 3
     - 53:48
     - bin b
   * - 4
     - 31:0
     - carrier rate R_b of the bin
   * - 4
     - 38:32
     - reference exponent T_ref, signed
   * - 4
     - 44:40
     - product shift k_p
   * - 5
     - 5:0
     - N_b, the number of bins
   * - 5
     - 12:8
     - N_m, the noncoherent length

Words 6 and 7 are zero in a C/A record. A CM record uses them as given
under "Record fields" of the CM search.

The newest record is also readable in the result view (``ACQ_RESULT``), and
``IrqAcqDone`` (cause 9) is raised once after the last record of a search.

Search schedule
---------------

A search of one PRN feeds the engine with one code frame and then, for each
item (b, n), a forward frame and an inverse frame. Items are taken in the
order bin 0 millisecond 0, bin 0 millisecond 1, and so on. They are fed in
groups of up to four. The forward frames of a group are fed back to back, and
each inverse frame follows as its forward frame leaves the engine and passes
the multiplier, so the input carries four forward frames, then four inverse
frames. The next group starts after the last inverse frame of the group has
been fed. The code frame is fed directly before the first group, and its
spectrum is stored as it leaves, just before the first product needs it. The
next PRN starts with its code frame after the last inverse frame of the PRN
before it has been fed, and its code is generated while that PRN runs.

A frame slot is 512 cycles and the engine's latency is four slots, so one PRN
takes about 2·N_b·N_m + 1 slots plus the time to drain the last group. A
search of 32 PRNs, 21 bins and 10 ms took 6,961,214 cycles in the smoke
bench (``acq_smoke budget``), against the budget of 8,000,000.

The accumulation buffers are two single-port RAMs used in ping-pong. Every
inverse frame writes its sums into one buffer and reads the previous frame's
sums from the other. The sums of the last millisecond of a bin are written as
well, and the next inverse frame, which starts a new bin and reads no sums,
reads them back for the second peak. After the last bin of a PRN this read is
made without an inverse frame.

CM search
---------

A CM search takes the L2 snapshot and one PRN. The CM code (10,230 chips at
511.5 kchip/s) has a period of 20 ms, which is 40,960 snapshot samples, so a
search over the whole period is neither possible with 2048-point frames nor
needed. The search covers a window of N_w = 2^w code phases instead (w from 0
to 10, so up to 1024 lags), placed either by the host or by the L1 channel
that tracks the same satellite. It follows the C/A search in every step
except the ones given here.

Code positions
~~~~~~~~~~~~~~

A code position u is a sample of the CM period at 2.048 Msps, 0 to 40,959.
Position u lies in composite chip k(u) = floor(1023·u / 2048), 0 to 20,459.
An even k is a CM slot carrying CM chip k/2, and an odd k is a CL slot. CM
chip j is therefore floor(1023·u / 4096).

A snapshot whose sample s carries the code at position (s + D) mod 40960 is
said to have code position D. The search hypotheses are positions D, and the
window is the N_w consecutive positions D_lo to D_lo + N_w - 1 (mod 40960).
The anchor of the code segments is

    P_0 = (D_lo + N_w - 1) mod 40960

Window from the host
~~~~~~~~~~~~~~~~~~~~

With ``ACQ_CM_SOURCE`` bit 0 clear, the window starts at the first sample of
CM chip W from ``ACQ_CM_WINDOW``, and the Doppler centre is R_c from
``ACQ_CENTRE``:

    D_lo = floor((4096·W + 1022) / 1023)

Window from the L1 channel
~~~~~~~~~~~~~~~~~~~~~~~~~~

With ``ACQ_CM_SOURCE`` bit 0 set, L1 channel c from ``ACQ_CM_SOURCE`` places
the window and the Doppler centre, using its entry in the snapshot latch
store. The entry was latched at the snapshot start sample, so it gives the
received L1 code phase at snapshot sample 0. Once bit synchronization has
moved the channel's period count, code_period is 0 at every data bit edge,
and every bit edge is also a CM code epoch on L2 (both are 20 ms apart and
aligned). With p = code_period, c = code_chip and f = code_frac of the
entry, the time since the bit edge is 1023p + c + f/2^32 C/A chips, the CM
chip is half of it, and the code position is

    U   = 2048·p + floor((2048·c + floor(f / 2^21)) / 1023)
    D_lo = (U - floor(N_w / 2)) mod 40960

so the window is centred on the predicted position. The width exponent w
still comes from ``ACQ_CM_WINDOW``, and W is not used.

The Doppler centre is exactly 60/77 of the L1 Doppler, rounded to the
acquisition's rate unit. With R1 the entry's carrier rate and R1_IF the
``L1_IF_RATE`` register (the same pair that L2 aiding uses), both in 2^-32
cycle per 16.368 Msps sample,

    D1  = R1 - R1_IF                            (signed, 33 bits)
    R_c = wrap_32(floor((1395·D1 + 112) / 224))

because 1395/224 is 60/77 times the ratio 1023/128 of the two sample rates.
The value is rounded to the nearest unit, with halves rounded up. Note that
the L2 snapshot must have been mixed with the L2 IF, so that its residual
carrier is the L2 Doppler alone.

The channel is checked before any frame is fed. The controller keeps the
phase lock flag, the bit sync flag and the generation of the newest epoch
fields of every L1 channel (the fields that the back end hands to the
measurement unit), and uses those received before the cycle in which the
start is answered. The search of the PRN is replaced by a record with a
status other than 0 when the first of these holds, in this order:

.. list-table::
   :header-rows: 1

   * - Status
     - Condition
   * - 1
     - the channel's entry in the snapshot latch store is not held
   * - 2
     - no epoch fields of the entry's generation have been received, or
       their phase lock flag is clear
   * - 3
     - their bit sync flag is clear

Such a record carries words 0, 1 and 5 and the source fields of word 6, and
every other field is zero. A core reset clears the kept flags.

Code segments
~~~~~~~~~~~~~

Item (b, n) of a CM search is Doppler bin b and code segment n, for n = 0
to N_m - 1, and it is taken in the same order as the C/A items. Its code
frame has the sample

    v[m] = 0                          for m = 1024 to 2047
    v[m] = 0                          for an odd k(u)
    v[m] = 127 or -127                for an even k(u), chip value 0 or 1

with u = (P_0 + 1024n + m) mod 40960 for m = 0 to 1023. The chip value of CM
chip j is the output s[0] of the 27-stage generator (polynomial from
``LFSR_POLY``, the same generator as in the correlator) after j steps from
the state in ``ACQ_CM_STATE``, which the host loads with the PRN's CM
initial state. The segments of one bin are contiguous in the code, and
chip 10,229 is followed by chip 0.

Every item has its own code frame and code spectrum, with its own exponent
E_c, computed as in "Code spectrum".

Signal frames
~~~~~~~~~~~~~

The forward frame of item (b, n) holds the L2 snapshot samples s = 1024n + m
for m = 0 to 2047 (words 256n to 256n + 511), wiped off as in "Wipe-off"
with the phase phi_b(s) = (R_b·s) mod 2^32. Successive segments therefore
overlap by 1024 samples, and each segment advances code and signal by
1024 samples.

Only lags l = 0 to 1023 of the inverse frame are free of wrapped products,
and lag l is the hypothesis

    D(l) = (P_0 - l) mod 40960

so lag 0 is the last position of the window and lag N_w - 1 the first.
Alignment, the reference T_ref (bin 0, segment 0) and accumulation are those
of the C/A search, with segments in place of milliseconds.

Peak, second peak and noise floor
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Only the window's lags l = 0 to N_w - 1 take part:

- P_b is the largest S_b[l], and L_b the smallest l at which S_b[l] = P_b,
- Q_b is the largest S_b[l] with |l - L_b| > 4 (one CM chip either side),
  or 0 when there is none,
- N_b = floor((S_b[0] + ... + S_b[N_w - 1]) / N_w).

The best bin is chosen as for C/A.

Record fields
~~~~~~~~~~~~~

A CM record has code 1 and band 1 in word 0 and fills words 0 to 5 as a C/A
record does, with the lag L_b from the table above. Words 6 and 7 hold the
CM fields:

.. list-table::
   :header-rows: 1

   * - Word
     - Bits
     - Field
   * - 6
     - 15:0
     - code position D(L_b) of the peak
   * - 6
     - 29:16
     - CM chip of the peak, floor(1023·D(L_b) / 4096)
   * - 6
     - 47:32
     - window start D_lo
   * - 6
     - 51:48
     - width exponent w
   * - 6
     - 52
     - source (0 host, 1 L1 channel)
   * - 6
     - 60:56
     - source channel c (0 with the host source)
   * - 7
     - 31:0
     - Doppler centre R_c

CM search schedule
~~~~~~~~~~~~~~~~~~

Before its first frame the search derives the window and the Doppler
centre with serial dividers (under 100 cycles from an L1 channel) and steps
the code generator from chip 0 to the chip at P_0, one chip per cycle, so
the setup takes up to about 10,350 cycles. Items are fed in groups
of up to two, as code frame, signal frame, code frame, signal frame, and
each inverse frame follows its signal frame as it leaves the engine. The code
spectrum is written as the code frame leaves and read by the signal frame
directly behind it. A group therefore takes about eight frame slots, and a
search of N_b bins and N_m segments takes about 4·N_b·N_m slots of 512
cycles after the setup.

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
snapshot held is accepted and does nothing. The controller reports a search
as running on its band from the accepted start until its last record has
been handed to the DMA writer.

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
while it is valid, at most one word per cycle. Each word comes back on
``rd_data_o`` with ``rd_valid_o`` asserted, in request order and
``SnapReadLatency`` (three) cycles after the request. The request is
registered at the decimator's port before it reaches either RAM, the RAM
read takes the second cycle and the band select of the read data the third.
The controller matches each returned word to its request by ``rd_valid_o``
alone and never counts on the latency, so a register added on the read path
in either direction changes no result.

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
core domain) sets the band's ``invalid`` bit. The input is the sticky
sample-loss flag, so the host clears ``SP_STATUS`` bit 1 before a capture,
or the capture is marked invalid. The capture still runs to its end and the band
becomes valid, but its data must not be searched. The bit clears at the
release. A core reset returns both bands to idle, clears the start offered to
the scheduler and clears every status bit, and the RAM contents are then
undefined.

From the capture command to its last sample, the sample port must deliver
pairs at least four core cycles apart. At the specified clocks they are about
32 cycles apart.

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
     - the sample port's sticky sample-loss flag (``SP_STATUS`` bit 1)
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
   * - ``rd_valid_o``, ``rd_data_o``
     - out
     - logic, ``snap_word_t``
     - read data and its valid, in request order, ``SnapReadLatency``
       cycles after the request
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

Registers
---------

The acquisition range is 0x1000 to 0x1FFF. Offsets 0x1000 to 0x10FF belong
to the snapshot decimator and are passed to it unchanged. The controller's
own registers are listed below. Every other address in the range answers
SLVERR.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Contents
   * - 0x1100
     - ``ACQ_START``
     - WO
     - 0
     - write 1 to start a search with the request registers (reads as 0)
   * - 0x1104
     - ``ACQ_MODE``
     - RW
     - 0
     - [0] band, [1] code
   * - 0x1108
     - ``ACQ_PRNS``
     - RW
     - 0
     - PRN mask, bit p-1 for PRN p
   * - 0x110C
     - ``ACQ_CENTRE``
     - RW
     - 0
     - Doppler centre R_c, signed
   * - 0x1110
     - ``ACQ_STEP``
     - RW
     - 1048576
     - Doppler step R_s, signed (1048576 is 500 Hz)
   * - 0x1114
     - ``ACQ_BINS``
     - RW
     - 21
     - N_b, 1 to 63
   * - 0x1118
     - ``ACQ_LENGTH``
     - RW
     - 10
     - N_m, 1 to 20
   * - 0x111C
     - ``ACQ_SCHED``
     - RW
     - 0x07AA02AB
     - [10:0] forward schedule S_f, [26:16] inverse schedule S_i
   * - 0x1120
     - ``ACQ_SHIFT``
     - RW
     - 16
     - [4:0] product shift k_p
   * - 0x1124
     - ``ACQ_STATUS``
     - RO
     - 0
     - [0] busy, [13:8] PRN being searched
   * - 0x1128
     - ``ACQ_COUNT``
     - RO
     - 0
     - searches finished since reset
   * - 0x112C
     - ``ACQ_CYCLES``
     - RO
     - 0
     - core cycles of the last finished search, from the accepted start to
       the last record
   * - 0x1130
     - ``ACQ_LATCH_HELD``
     - RO
     - 0
     - [19:0] snapshot latch of L1 channel ch held
   * - 0x1134
     - ``ACQ_CM_WINDOW``
     - RW
     - 0x000A0000
     - [13:0] window start chip W (0 to 10229), [19:16] width exponent w
       (0 to 10)
   * - 0x1138
     - ``ACQ_CM_SOURCE``
     - RW
     - 0
     - [0] source (0 host, 1 L1 channel), [12:8] L1 channel c (0 to 19)
   * - 0x113C
     - ``ACQ_CM_STATE``
     - RW
     - 0
     - [26:0] CM generator state at chip 0 of the PRN
   * - 0x1140 to 0x117C
     - ``ACQ_RESULT``
     - RO
     - 0
     - the newest record, word k at 0x1140 + 4k as in the record view of
       the measurement records
   * - 0x1200 to 0x16FC
     - ``ACQ_LATCH``
     - RO
     - 0
     - snapshot latch of L1 channel ch, word k at 0x1200 + 64 ch + 4k

Snapshot latch store
--------------------

The controller keeps the snapshot latches of L1 channels 0 to 19 in its own
store, apart from the epoch latches of the measurement unit, so that a capture
and an epoch on one sample or in one block never overwrite each other. Every
latch of kind snapshot from the correlator is written into the entry of its
channel and marks the entry held, provided the L1 band is capturing and the
latch's sample index equals the band's start. Latches of kind epoch, latches
of channels 20 and above, and latches of any other start (such as one taken
just before a release) are ignored. A snapshot release clears every held
mark, and the next capture fills the store again. An entry that is not held
reads as zero.

.. list-table:: ``ACQ_LATCH`` words of one channel
   :header-rows: 1

   * - Word
     - Bits
     - Field
   * - 0, 1
     - 31:0
     - latch sample index, bits 31:0 and 63:32
   * - 2
     - 31:0
     - carr_frac
   * - 3
     - 31:0
     - carr_int
   * - 4
     - 31:0
     - code_frac
   * - 5
     - 14:0, 22:16, 30:24
     - code_chip, code_period, aiding remainder
   * - 6
     - 31:0
     - carrier rate
   * - 7
     - 31:0
     - code rate
   * - 8
     - 31:0
     - aiding term q (the stored term, also while aiding is off)
   * - 9
     - 6:0, 7, 12:8
     - aiding term r (the stored term, also while aiding is off), aiding
       enabled, integration length
   * - 10
     - 7:0, 13:8, 16
     - generation, channel, kind (1 for a snapshot latch)

Words 11 to 15 read as zero. A read of the store waits while latches are being
written, so its answer can take a few cycles longer than other registers.

The reset schedules are those chosen in the FFT engine document. With them a
product shift of 16 is the smallest that left every product of the smoke
bench's search unclipped (a strong satellite in noise). Smaller shifts keep
more bits of weak signals but clip strong ones, which the record flags.

Error outcomes
--------------

The request registers cannot be written while a search runs, and such a
write is refused with SLVERR. Writes of read-only registers and of values
outside a field's range (a bin count of 0 or over 63, a length of 0 or over
20, set bits outside the listed fields) are refused with SLVERR and change
nothing.

A write of 1 to ``ACQ_START`` is refused with SLVERR, and no search starts,
when any of the following holds:

- a search is running,
- the snapshot of the requested band is not valid (not captured, still
  capturing, or marked invalid by the decimator),
- the PRN mask is zero,
- the band and code are not C/A on L1 or CM on L2,
- the code is CM and the PRN mask has more than one bit set.

An L1 channel that cannot place a CM window does not refuse the start. It
gives a record with an error status, as listed under "Window from the L1
channel".

A write of 0 to ``ACQ_START`` does nothing. A start and a snapshot release in
the same cycle cannot meet, because the register port serves one access at a
time. Once a start is accepted the search runs to its end and cannot be
cancelled except by a core reset.

Accumulation and product saturation do not stop a search. They are flagged
in the record of the PRN. A record that meets a full or disabled acquisition
ring is dropped and counted by the DMA writer, and it stays readable in
``ACQ_RESULT`` until the next record replaces it. A core reset during a search
abandons it with no record and no interrupt, and returns every register to
its reset value.

Implementation
--------------

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``hwk_acq_top``
     - connections of the three parts below
   * - ``hwk_acq_feed``
     - feed side: registers, latch store, CM setup, controller, wipe-off, FFT
       input selection, record assembly
   * - ``hwk_acq_prod``
     - code spectrum RAM and conjugate multiply with rounding
   * - ``hwk_acq_search``
     - squared magnitude, accumulation and peak search (``hwk_acq_power`` and
       ``hwk_acq_peak``)
   * - ``hwk_acq_regs``
     - request, status, result view and latch view registers, decimator range
       forwarding
   * - ``hwk_acq_ctrl``
     - PRN selection, C/A code generation (``hwk_code_ca_gen``), item and
       group sequencing, carrier NCO, snapshot reads
   * - ``hwk_acq_wipe``
     - carrier table and rotation of four samples per clock
   * - ``hwk_acq_power``
     - squared magnitude, exponent alignment, accumulation RAMs
   * - ``hwk_acq_square``
     - pipelined square of a signed 16-bit value from three 8-bit products
   * - ``hwk_acq_peak``
     - first pass (peak and noise floor), second pass (second peak), best bin
   * - ``hwk_acq_latch``
     - snapshot latch store
   * - ``hwk_acq_cm_setup``
     - CM window and Doppler centre from the registers or the L1 latch, source
       checks
   * - ``hwk_acq_cm_code``
     - CM generator, code positions and the lanes of a CM code frame
   * - ``hwk_acq_divide``
     - serial division by a constant, one quotient bit per cycle

The unit is laid out as three parts, ``hwk_acq_feed``, ``hwk_acq_prod`` and
``hwk_acq_search``, which meet at registered, feed-forward points. The request
fields and the first bin's rate go from the feed part to the other two, the
products go back to the feed part for the FFT input, and the inverse-frame
count, flags and best bin go back for the sequencer and the record. Each of
these leaves its part from a flop, which ``syn/registered_outputs.py`` checks
on ``hwk_acq_top`` and on each part.

The feed part sends the request fields through a copy register that follows
the request registers one cycle later. The request registers also load the
sequencer, the CM setup and the record, and with that load their output
missed the 300 ps port budget. A request cannot be written while a search
runs, so the product and search parts never see the lag
(``req_copy_current_a``).

The FFT engine is a separate unit under ``hwk_top``. The controller drives
its input from either the wipe-off or the multiplier, never both in one cycle,
and reads its output into both the multiplier and the power stage. The
multipliers are the correlator's ``hwk_corr_mult``, except the squares of the
power stage, which use ``hwk_acq_square``. With a value split into a signed
high byte h and an unsigned low byte l, its square is h^2·2^16 + h·l·2^9 +
l^2, where h^2 and l^2 do not overlap. The conjugate multiply
forms each complex product from three real products, k0 = Re C (Re F + Im F),
k1 = Re F (Im C - Re C) and k2 = Im F (Re C + Im C), as Re = k0 - k2 and
Im = k0 + k1, which is exact in 33 bits and gives the same sums as four
products. The code
spectrum is four 512 x 32 RAMs, one per lane. They keep X_c as it arrives,
and the conjugate is formed as a word is read, so the registered FFT output
reaches the RAMs through no logic. The product shift, the bin count, the first
bin's rate, the bin step and the CM window hold for a whole search, and the
product and search parts take them through registers. Both parts also register
the FFT output before any logic, the product part ahead of its code spectrum
and multiplier and the search part ahead of the power stage. The chips of a code frame come
from the C/A generator as the frame is fed, one or two per word. After its
load the generator runs its whole period of 1023 chips, which brings it back
to chip 0 before the code frame starts. Each accumulation buffer is
eight 256 x 32 RAMs (four lanes, two halves). The halves are separate because
a frame reads its first words while the frame before it still writes its last
two words into the same buffer.

Every output of the unit and of each of its three parts comes from a flop.
The FFT input is registered after the choice between the wipe-off and the
multiplier, and the snapshot read request leaves from a register. The
controller reads the snapshot for every word it issues, code frames
included, and a code frame ignores its data. The side band of each word (tag,
code flag, chips, zero flags and carrier phases) waits in a seven-entry FIFO
(``hwk_fifo_sync``) that the returned ``rd_valid_o`` pops, so the side band
meets its data whatever the read latency is. The FIFO holds the four words in
flight, two more for registers added on the read path, and one because it
takes no push while full even when it pops in the same cycle. Assertions check
that it never overflows, is never popped empty and is empty while the
controller is idle. The register bus is
registered in both directions. The controller answers its own registers two
cycles after a request, forwards an access to the decimator's range one cycle
after it arrives, and passes the decimator's answer on one cycle later. The
search flags are registered from the controller's next state, so they change
on the cycle of the start and of the end of a search. The done interrupt is a
one-cycle pulse one cycle after the search ends.

An inverse frame enters the engine nine cycles after its forward frame left
it. The power stage writes a sum eight cycles after the engine gave the
inverse output, and the record leaves a few cycles after the second-peak pass
of the PRN's last bin. Every multiplier has registered operands, an internal
stage and a registered product. The alignment shift and the saturating add
each take one stage.

The CM search adds ``hwk_acq_cm_setup`` (window, Doppler centre and source
checks, with a serial divider by a constant) and ``hwk_acq_cm_code`` (the
27-stage generator and the code frame lanes) to the controller, and the
controller keeps the L1 flags from the epoch fields.

