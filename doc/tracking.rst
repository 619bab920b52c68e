Tracking back end
=================

The back end takes the correlator's dumps, epoch tokens and round markers in
queue order. For every dump it forms the carrier and code discriminators,
passes them to the lock unit, runs the channel's carrier and code loops, and
writes the new NCO rates into the channel's control context as an update that
takes effect from the block after the dump. For an L1 channel it also writes
the aiding terms of the channel's L2 partner. For every epoch token it reports
the prompt, lock flags and C/N0 that the measurement record needs, and it
forwards round markers behind them.

Every quantity in this document is an integer. Widths are in bits, signed
values are two's complement, ``>>>`` is an arithmetic right shift (a floor
division by a power of two), ``sat_n(x)`` clamps x to the n-bit signed range,
and ``wrap_n(x)`` keeps the low n bits of x and reads them as signed. No
operation rounds unless a rounding is written out.

Dump fields
-----------

A dump carries the five arms with CM-slot and CL-slot sums (``acc_t``). The
discriminators use one slot per dump:

.. list-table::
   :header-rows: 1

   * - Mode
     - Slot used
     - Carrier discriminator
     - FLL discriminator
   * - C/A, CM, CL search, CL verify
     - CM slot
     - Costas (two-quadrant)
     - two-quadrant
   * - CL
     - CL slot
     - PLL (four-quadrant)
     - four-quadrant

P, E and L are the (I, Q) sums of the prompt, early and late arms in that
slot. The very early and very late arms are not used by the loops. They stay
in the dump buffer for multipath monitoring and for the CL handover.

CORDIC
------

One pipelined CORDIC in vectoring mode serves every angle and magnitude. It
takes a vector (x, y) of two 33-bit signed values and returns an angle z in
2^-16 cycle and a magnitude m.

The input is pre-rotated into the right half-plane and scaled by four::

    if x < 0:  x0 = -4x,  y0 = -4y,  z0 = 2^23
    else:      x0 =  4x,  y0 =  4y,  z0 = 0

x, y and z are then carried at 38, 38 and 24 bits. Sixteen iterations
i = 0 to 15 follow::

    if y_i >= 0:  x' = x + (y >>> i),  y' = y - (x >>> i),  z' = z + T_i
    else:         x' = x - (y >>> i),  y' = y + (x >>> i),  z' = z - T_i

with z in 2^-24 cycle modulo 2^24 and the angle table T_i =
round(2^24 atan(2^-i) / 2 pi):

.. list-table::
   :header-rows: 1

   * - i
     - T_i
     - i
     - T_i
   * - 0
     - 2097152
     - 8
     - 10430
   * - 1
     - 1238021
     - 9
     - 5215
   * - 2
     - 654136
     - 10
     - 2608
   * - 3
     - 332050
     - 11
     - 1304
   * - 4
     - 166669
     - 12
     - 652
   * - 5
     - 83416
     - 13
     - 326
   * - 6
     - 41718
     - 14
     - 163
   * - 7
     - 20860
     - 15
     - 81

The outputs are::

    angle = wrap_16((z_16 + 128) >>> 8)        in 2^-16 cycle
    m     = x_16                               38 bits, non-negative

The iterations run on four stages that form a ring, one iteration per stage
and cycle. A vector enters the first stage and goes round the ring four
times, and stage u performs iteration i = 4 lap + u on lap 0 to 3. The angle
and magnitude leave 18 cycles after the vector enters. A vector in flight
holds the first stage every fourth cycle, so no vector may enter 4, 8 or 12
cycles after another. Four vectors that enter in consecutive cycles meet this
rule for any spacing of at least 16 cycles between their groups.

The magnitude is not compensated for the CORDIC gain (about 1.6468) and
carries the factor 4 of the pre-scaling. Both cancel in the code
discriminator, which is the only user of m. Against ``$atan2`` the angle is
within 2^-15 cycle for any input with a magnitude of at least 2^14, and m is
within 0.1 % plus 4 of 4 x 1.6468 x sqrt(x^2 + y^2).

Discriminators
--------------

The discriminators produce three signed 16-bit errors (``disc_t``).

.. list-table::
   :header-rows: 1

   * - Error
     - Unit
     - Positive means
   * - ``phase_err`` (e_p)
     - 2^-16 cycle
     - the signal leads the carrier replica
   * - ``code_err`` (e_c)
     - 2^-15 of the normalized discriminator
     - the signal leads the prompt code replica
   * - frequency error (e_f)
     - 2^-16 cycle per dump
     - the signal frequency is above the replica

Carrier
~~~~~~~

For the Costas modes the CORDIC input is (|I_P|, Q_P s) with s = +1 when
I_P >= 0 and -1 otherwise, which gives atan(Q/I) from -1/4 to +1/4 cycle and
ignores data bits. In CL mode the input is (I_P, Q_P), which gives the full
four-quadrant phase. In both cases e_p is the CORDIC angle.

Code
~~~~

The early and late envelopes are the CORDIC magnitudes of (I_E, Q_E) and
(I_L, Q_L), written |E| and |L|. With n = |E| - |L| and d = |E| + |L| (40
bits), a shift-subtract divider forms q = floor(|n| 2^15 / d). It starts
from the remainder |n| and at each step k = 0 to 15 sets bit 15-k of q when
the remainder is at least d, subtracts d if so, and doubles the remainder.
The divider has one subtract stage and takes one step per cycle, so it starts
at most one division every 16 cycles. Then::

    e_c = 0                          if d = 0
    e_c = min(q, 32767)              if n >= 0
    e_c = -min(q, 32767)             if n < 0

e_c is the ratio (|E| - |L|) / (|E| + |L|) in 2^-15. For an early spacing of e1
chip (E at +e1, L at -e1) and an unfiltered triangular correlation, the code
error in chip is e_c (1 - e1) 2^-15.

In CL search and CL verify the code loop is held, so e_c is replaced by zero
at the loop input. The lock unit still receives the discriminator value.

Frequency
~~~~~~~~~

The FLL uses the prompt of this dump (c) and of the previous dump of the same
channel (p). Both are first brought to 16 bits with one common shift::

    M = max(|I_p|, |Q_p|, |I_c|, |Q_c|)        as 32-bit unsigned
    s = max(0, bitlen(M) - 15)                 bitlen(0) = 0
    a = I_p >>> s,  b = Q_p >>> s,  u = I_c >>> s,  v = Q_c >>> s

with bitlen(M) the position of the highest set bit plus one. Then::

    dot   = a u + b v
    cross = a v - b u

both 33 bits. The four products share one pipelined 16 x 16 multiplier and
are formed in the order a u, b v, a v, b u. In the Costas modes the CORDIC input is (|dot|, cross t) with
t = +1 when dot >= 0 and -1 otherwise. In CL mode it is (dot, cross). e_f is
the CORDIC angle. The first dump after an install has no previous prompt, and
its e_f is zero.

Order of CORDIC use
~~~~~~~~~~~~~~~~~~~

Each dump issues its four vectors into the CORDIC in consecutive cycles,
with the frequency vector last, as soon as its products are formed. The
errors of a dump leave the discriminators 54 cycles after the dump enters
them. Cycles in the table are counted from the dump's entry, and a new dump
can enter every 16 cycles.

.. list-table:: Discriminator schedule
   :header-rows: 1

   * - Cycle
     - Step
   * - 1 to 3
     - prompt magnitudes, common shift, normalized prompts
   * - 4 to 7
     - products a u, b v, a v, b u issued
   * - 9, 11
     - dot and cross ready
   * - 8, 9, 10, 11
     - E, L, carrier and frequency vectors enter the CORDIC
   * - 26 to 29
     - their angles and magnitudes leave the CORDIC
   * - 27 to 45
     - division of the code discriminator
   * - 43
     - carrier and frequency errors held for the output
   * - 54
     - e_p, e_c and e_f leave the discriminators

Only the timing inside the back end depends on this order, never a result.

Loop filters
------------

Coefficients
~~~~~~~~~~~~

Every loop gain is a coefficient register with a signed 16-bit value c in
[15:0] and a shift s (0 to 31) in [20:16]. The term of a gain applied to an
error x is::

    term(c, s, x) = ((c x) << 16) >>> s

The back end holds eight coefficient sets. A dump uses set
k = 2 ``coef_set`` + p, where ``coef_set`` comes from the channel's control
context at install and p is 1 when the lock unit's state for this dump is PLL
(``LockPll``) and 0 otherwise (FLL pull-in). The lock state is the one in the
lock unit's output for this same dump.

.. list-table:: Gains in a set
   :header-rows: 1

   * - Gain
     - Loop
     - Feeds
   * - C1
     - carrier
     - rate, from e_p
   * - C2
     - carrier
     - frequency integrator, from e_p
   * - C3
     - carrier
     - acceleration integrator, from e_p
   * - F2
     - carrier
     - frequency integrator, from e_f
   * - F3
     - carrier
     - acceleration integrator, from e_f
   * - D1
     - code
     - rate, from e_c
   * - D2
     - code
     - code integrator, from e_c

Integration time
~~~~~~~~~~~~~~~~

N is the dump length in milliseconds: the channel's integration length for
C/A and 20 for the L2 modes. The gains are per millisecond. The integrator
inputs from e_p and e_c use N e_p and N e_c (21 bits), and the acceleration
integrator enters the frequency integrator N times. e_f is already a phase
change over the whole dump, so its terms do not use N.

Carrier loop
~~~~~~~~~~~~

Per channel the carrier loop keeps an acceleration integrator A (32 bits) and
a frequency integrator W (48 bits, in 2^-48 cycle per sample). For a dump, in
this order::

    A' = sat_32(A + sat_32(term(C3, N e_p)) + sat_32(term(F3, e_f)))
    W' = wrap_48(W + term(C2, N e_p) + term(F2, e_f) + N A')
    R  = wrap_32(((W' + term(C1, e_p)) mod 2^48) >> 16) + IF      (mod 2^32)

R is the carrier rate written into the control context. IF is ``l1_if_rate_i``
for channels 0 to 19 and ``L2_IF_RATE`` for channels 20 to 39, read when the
dump is processed.

Code loop
~~~~~~~~~

The code loop is carrier aided. It keeps one integrator Z (48 bits, in 2^-48
chip per sample)::

    Z' = wrap_48(Z + term(D2, N e_c))
    S  = 2^28 + G + wrap_32(((Z' + term(D1, e_c)) mod 2^48) >> 16)
    V  = min(max(S, 2^27), 2^29)

G is the carrier aiding from the Doppler D of the new carrier rate::

    D = R - IF                              L1, 34 bits
    D = R - IF + q                          L2 with aiding enabled
    D = R - IF                              L2 without aiding
    G = (D K) >>> 32

with K = 2788940 for L1 (2^32 / 1540) and K = 3579139 for L2 (2^32 / 1200),
both rounded to the nearest integer. R and IF are read as signed 32-bit values
in D. q is the newest aiding term of the channel (from ``pend`` when
``pend_valid`` is set, else ``cur``), after this dump's own changes.

S is formed without wrap, with the wrap_32 term read as a signed value, and
V saturates to the correlator's code-rate range of 2^27 to 2^29 (Interface,
"Code NCO"). The saturation is applied where the control-context update forms
V, so the correlator never receives a rate outside its range, whatever the
coefficient set. A D1 of 32767 with shift 0 moves S by about 2^30 times the
ratio (|E| - |L|) / (|E| + |L|), so such a set reaches 2^29 at a ratio near
+1/4 and 2^27 near -1/8.

Z is not held while V is at a limit. Z' is written back before V is formed,
and the loop filter does not see the aiding term G, so it cannot tell that
the update will saturate. V leaves the limit on the first dump whose S is
back inside the range. With a small D2 that is as soon as e_c falls. With a
large D2, Z goes on integrating e_c at the limit, and V stays there until
e_c of the other sign has brought S back inside.

Hold
~~~~

When ``ctl.hold`` is set at install, the channel's dumps are processed and
passed to the lock unit, and epoch fields are reported, but A, W and Z are not
changed and a dump of the channel writes no update, neither into its own
control context nor into its L2 partner's. An alignment reported for a held
channel is not applied, so ``int_len``, ``step`` and N stay unchanged. The
previous prompt is still kept, so e_f stays valid across the hold.

Hold stops the channel's own loops only. Aiding writes follow the L1 rate, so
they are made into a held L2 channel as into any other, both from the dumps
of a tracking L1 channel and at installs.

CL handover
~~~~~~~~~~~

The mode of a dump is the mode in force at its dump sample. It is the
installed mode until the lock unit's handover sequencer changes it, and each
change applies from the dump after the one whose update writes it. The
sequencer's writes (mode, ``cl_load``, ``cl_take`` and one-time steps) are
part of the dump's own update and follow the rules of "Lock and sync", "CL
handover". The first dump in CL mode after a takeover enters the carrier
loop with e_f = 0, and when its update writes the half-cycle step, with
e_p + 2^15 (mod 2^16). A step written by the sequencer replaces the clearing
of ``step.valid`` for that update.

Aiding of L2
------------

L1 channel i aids L2 channel 20+i. The split of the L1 Doppler is exact::

    D1 = R1 - R1_IF                         33 bits
    q  = floor(60 D1 / 77)
    r  = 60 D1 - 77 q                       0 to 76

R1 is the L1 rate that the update writes and R1_IF is ``l1_if_rate_i``.
``aid_q`` holds wrap_32(q), which is q itself for any Doppler below about
2.7 MHz. The
module ``hwk_loop_aid_split`` forms q by a multiply with a constant reciprocal
and corrects it by one step up or down, with no divider. The reciprocal
product takes both shared multipliers in one slot, the low 20 bits of the
reciprocal on one and the upper bits on the other (see "Issue slots").

Every L1 update that writes an NCO rate also writes, into channel 20+i, an
update with the same effective block that sets ``aid_q`` and ``aid_r`` and
leaves the other fields of the newest values alone. The write is made only
when the newest ``aid_en`` of channel 20+i is set.

The back end keeps two aiding bits per L2 channel: ``want``, set when the
installed control context has ``aid_en`` set and a mode other than off, and
``on``, the aiding in force.
Turning aiding off folds the aiding terms into the L2 frequency integrator,
and turning it on subtracts them, so that the L2 rate does not step::

    off:  W2 = wrap_48(W2 + (q << 16) + floor(65536 r / 77))
    on:   W2 = wrap_48(W2 - (q << 16) - floor(65536 r / 77))

The L2 rate written with the change moves the same aiding term between
``carr_rate`` and ``aid_q``, starting from the newest ``carr_rate`` R of
channel 20+i, which still holds the last proportional correction::

    off:  R2 = wrap_32(R + q)
    on:   R2 = wrap_32(R - q)

The NCO rate therefore changes by less than one unit (the r/77 part) at the
switch. Turning aiding off uses the newest q and r of channel 20+i and writes
``carr_rate`` = R2 and ``aid_en`` = 0, and it leaves ``aid_q``, ``aid_r`` and
``code_rate`` at their newest values. Turning it on uses the new q and r,
writes ``carr_rate`` = R2, ``aid_en`` = 1 and the new q and r, and leaves
``code_rate`` alone. The next L2 dump recomputes the rate from W2 as usual.

Install
-------

An install of channel c with generation g, start block B and control context
X clears the back-end state of c and initializes its loops from the installed
rates, with IF read at the install::

    A = 0
    W = (wrap_32(X.cur.carr_rate - IF)) << 16
    Z = (wrap_32(X.cur.code_rate - 2^28 - G0)) << 16

G0 is the carrier aiding of the installed Doppler, computed as G above from
X.cur.carr_rate (plus q for an L2 channel whose aiding is turned on by this
install). The previous prompt is cleared, so the first e_f is zero, the
reported prompt is zero until the first dump, the lock unit's state of c is
cleared, N is taken from X.cur.int_len (C/A) or set to 20 (L2), and the hold
bit and ``coef_set`` are taken from X.

The install also settles the aiding of the pair. Every write below is an
update with effective block B and leaves ``step`` alone. The rows for an L2
install apply when its ``want`` is set, and the rows for an L1 install apply
only when channel 20+i is installed with a mode other than off. Hold plays no
part in these rows. In the L1 rows q and r come from X.cur.carr_rate.

.. list-table::
   :header-rows: 1

   * - Install
     - Condition
     - Action
   * - L2 channel 20+i
     - L1 channel i installed in C/A mode
     - ``on`` set, write ``aid_en`` = 1 with q, r from the newest rate of
       channel i, carrier rate left at X.cur.carr_rate
   * - L2 channel 20+i
     - L1 channel i off
     - ``on`` clear, write ``aid_en`` = 0
   * - L1 channel i in C/A mode
     - ``want`` and ``on`` set on 20+i
     - write q, r of 20+i from X.cur.carr_rate
   * - L1 channel i in C/A mode
     - ``want`` set, ``on`` clear on 20+i
     - turn aiding on (subtract the terms), write R2, ``aid_en`` = 1, q, r
   * - L1 channel i off
     - ``on`` set on 20+i
     - turn aiding off (fold the old q, r), write R2, ``aid_en`` = 0

The newest rate of an L1 channel is the rate of its install until its first
update, and then the rate of its newest update. It always equals the newest
``carr_rate`` in the channel's control context. An install that turns aiding
off with ``aid_en`` = 0 (second row) leaves ``aid_q`` and ``aid_r`` as
installed.

Control-context updates
-----------------------

An update from a dump in block d has effective block E = d + 1 (low 16 bits).
The back end reads the context, applies the rule of the control context (when
``pend_valid`` is set and ``pend_block`` differs from E, ``pend`` moves to
``cur`` first), copies the newest values into ``pend``, writes its changes
into ``pend``, sets ``pend_valid`` and ``pend_block`` = E, and writes the
context back with the generation of the dump. The changes of a dump update
are ``carr_rate`` and ``code_rate``. When the lock unit reports an alignment
for the dump (``align_valid``), the update also sets ``int_len`` to the
reported value and writes ``step`` with ``valid`` = 1, ``block`` = E,
``carr_step`` = 0 and ``period_adj`` from the lock unit, and N becomes the new
length for the next dump. Every other dump update clears ``step.valid``, and
aiding writes leave ``step`` alone. The write to channel 20+i follows the write
to channel i, and the dump is released after the last of them.

The lock unit receives, for every dump that is not stale, the channel, mode,
block, offset and code period count of the dump entry, the prompt, e_p and the
discriminator value e_c.

Epoch tokens and markers
------------------------

The back end handles entries strictly in queue order. For an epoch token of
channel c it sends ``epoch_fields_t`` with the channel, the token's
generation, the prompt of the newest dump of c processed before the token
(zero if none since the install), the lock unit's newest flags and C/N0 for
c, and a slip bit that is set when any lock output of c since the previous
token had ``slip`` set. The newest flags and C/N0 are those of the lock output
for the newest dump of c processed before the token, with ``slip`` replaced by
the sticky bit. Reporting clears that slip bit. ``irq_slip_o`` pulses
when a channel's slip bit is set from clear.

A dump or token whose generation differs from the generation of the
channel's newest install is stale. A stale dump is released with no
processing and a stale token sends nothing. A marker sends ``marker_block_o``
after the fields of every earlier token.

Registers
---------

The back end answers every register request in 0x0800 to 0x0FFF. Requests
in 0x0A00 to 0x0AFF are passed to the lock unit, whose answer is returned.
Other addresses that no register occupies are answered with SLVERR. A write
of a partial word (``wstrb`` not all ones) is answered with SLVERR and
changes nothing.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Contents
   * - 0x0800 + 0x20 k
     - ``COEF_C1[k]``
     - RW
     - 0
     - [15:0] gain, signed, [20:16] shift
   * - 0x0804 + 0x20 k
     - ``COEF_C2[k]``
     - RW
     - 0
     - as ``COEF_C1``
   * - 0x0808 + 0x20 k
     - ``COEF_C3[k]``
     - RW
     - 0
     - as ``COEF_C1``
   * - 0x080C + 0x20 k
     - ``COEF_F2[k]``
     - RW
     - 0
     - as ``COEF_C1``
   * - 0x0810 + 0x20 k
     - ``COEF_F3[k]``
     - RW
     - 0
     - as ``COEF_C1``
   * - 0x0814 + 0x20 k
     - ``COEF_D1[k]``
     - RW
     - 0
     - as ``COEF_C1``
   * - 0x0818 + 0x20 k
     - ``COEF_D2[k]``
     - RW
     - 0
     - as ``COEF_C1``
   * - 0x0900
     - ``L2_IF_RATE``
     - RW
     - 0
     - L2 IF carrier rate in 2^-32 cycle per sample, signed

k is the set number from 0 to 7. Bits [31:21] of a coefficient register read
as zero and are ignored on write. Offsets 0x081C + 0x20 k are not occupied.
The coefficients and both IF rates are read when a dump enters the loop
filter, and the IF rates also at an install. A change while dumps are in the
back end can therefore reach either of two neighbouring dumps, so the host
should change them only while the channels that use them are off or held.
With every gain at its reset value of zero, an update rewrites the installed
rates, so a channel runs open loop until its coefficients are set.

Issue slots
-----------

The products of the loop filters, of the control-context updates and of the
aiding arithmetic share two pipelined multipliers, A and B
(``hwk_loop_mul_pair``). Each takes a 40-bit and a 24-bit signed operand and
returns the exact 64-bit product five cycles later. The cycles are counted
modulo 16 in issue slots, and every user issues only in its own slots, so the
two multipliers never have two users in one cycle. The multipliers, all of
their users and the slot counter are in the arithmetic part
(``hwk_be_arith``). The counter runs freely and is set to 6 when the rephase
entry of a dispatch into an empty back end reaches the part, two cycles after
the dispatch. The filter entry of a dump takes the same two cycles to reach
the part, so the slot in which a burst entry can start its loop filter is the
same as before the cut.

The loop filter of a dump starts in slot 0 or slot 8, and at least 16 cycles
after the start of the dump before it. Its products are issued at fixed
offsets from the start:

.. list-table:: Dump, loop filter
   :header-rows: 1

   * - Offset
     - Multiplier A
     - Multiplier B
   * - 1
     - N e_p
     - N e_c
   * - 2
     - C1 e_p
     - D1 e_c
   * - 3
     - F2 e_f
     - F3 e_f
   * - 6
     - C2 (N e_p)
     - C3 (N e_p)
   * - 7
     - D2 (N e_c)
     -
   * - 16
     - N A'
     -

The filter's results follow 25 cycles after its start. The updates of a dump
and the aiding split of an aided L1 dump wait for the first of their own slots
after they become ready:

.. list-table:: Dump, updates and aiding
   :header-rows: 1

   * - Product
     - Entry kind
     - Multiplier
     - Slots
   * - D K of the code-rate aiding
     - every dump update
     - B
     - 0, 5, 7, 8, 13, 15
   * - 60 D1 times the reciprocal of 77, both passes
     - aided L1 dump
     - A and B
     - 4, 12

An install runs only while no entry is in the back end. Its products (the fold
of turning aiding on, the fold of turning aiding off in its control-context
update, and D K of the initial code loop) follow one another, so they share
slots 5 and 13 of multiplier A. Epoch tokens and markers issue no products.

Throughput
----------

The queue takes one entry per cycle and holds 96 entries, more than the 40
dumps, 40 epoch tokens and the markers that can be in the back end at once.
It keeps 95 of them (kind, channel and generation, 16 bits each) in
``hwk_ram_1r1w`` and the oldest in a head register, which is the RAM's read
register or, for an entry that arrives while the RAM is empty and the head
is free, a bypass register. The RAM is read in the cycle in which the head
is dispatched or found empty, so the next entry is at the head one cycle
later, and an entry can be dispatched in the cycle after it arrives.
The dump buffer holds one dump per channel, because a channel has at most one
dump in the back end. The back end starts one entry every 16 cycles and keeps
up to twelve entries in flight. A dump takes 120 to 140 cycles from dispatch
to retirement, longer than the 128 cycles that eight entries would cover at
the entry rate, so twelve are kept to leave room for a slow scheduler.

A dump spends about 55 cycles in the discriminators, the lock unit's latency,
up to 15 cycles waiting for the loop filter's slot, 25 cycles in the loop
filters and then its control-context updates. Each
update is a read, a merge of 2 to 8 cycles and a write. The control-context
engine holds two updates and reads the context of the second while the first
merges and writes, unless both name the same context, because a read never
passes an earlier write to the same context. The updates of a dump are issued
in queue order as soon as its loop results are ready, without waiting for the
updates of the dump before it. When the last update of a dump has been
written, the dump retires, which writes its loop state and report fields and
releases the channel. Entries retire strictly in queue order. An epoch token
right behind its own channel's dump therefore reads the report fields and the
slip bit that the dump's retirement wrote, and a marker retires only when no
earlier entry is left in the back end. A channel's loop state is read once,
when its dump is dispatched, and written once, when the dump retires. The
next dump of the channel cannot be dispatched before that, because the
scheduler holds the channel until the release.

The loop state (A, W and Z) and the CL-slot arms of the dumps in flight are
kept in a RAM of twelve words. The same word holds the loop filter's own copy
of the dump's channel, mode, band, coefficient set, dump length, period,
prompt and first-CL flag, which fill 89 of the 128 bits that the two macros
of the word left free. The word of the dump that is next for the
loop filter is read ahead, in the cycle in which the dump before it starts
its filter, and a dump starts its filter only once its word has been read.
The settings, tag and prompt that the lock, update and retire steps read,
and the discriminator, lock and handover results, stay in flops (3,096 bits
for twelve dumps). They fit within the 4,096 bits up to which a RAM is kept
in flops (``hwk_ram_1r1w``), and most of them are read by two to four steps
at their own pointers, so a RAM would need a copy for each step.
A held dump writes back only its previous prompt, so its A, W and Z stay as
they are in the channel's loop state.

The loop results wait for their updates in a FIFO of four entries and the
handover sequencer's outputs in a FIFO of five. A loop filter starts only
when the result FIFO has room for its result and for the results still in
the filter. A dump is passed to the handover sequencer at most one dump
ahead of the filter, so the handover FIFO cannot overflow either.

With the scheduler's two-beat context writes, an aided L1 dump occupies the
engine for about 15 cycles and any other dump for about 10, so the back end
takes one entry every 16 cycles for as long as the scheduler answers a read
within the merge of the update before it and finishes a write within 3 cycles.
In the back-end bench a burst of 40 dumps, half of them aided L1 dumps, takes
746 to 760 cycles (the queue's spacing plus the pipeline latency), both with a
scheduler that answers at once and with one that answers a read after 1 to 4
cycles and holds off reads and writes a quarter of the time
(``RUNS='^be_smoke/' dv/run_tests.sh ci`` on commit 6efd804,
``be_smoke/smoke_burst_fast`` and ``smoke_burst_slow``, seeds 5 and 11 to
16). The bench's limit is 760 cycles, so the slowest burst
(``smoke_burst_slow``, seed 5) has no cycle to spare. Before the arithmetic
part was cut the bursts took 742 to 758 cycles.

Layout parts
------------

Three parts are cut from the back end: the lock and handover unit
(``hwk_be_lock``), the discriminators (``hwk_be_disc``) and the rest of the
arithmetic part (``hwk_be_arith``), which ``make synth UNIT=be_lock``,
``make synth UNIT=be_disc`` and ``make synth UNIT=be_arith`` take. The
sequencer front and the sequencer settings are still one part. Every signal
between the parts leaves a register, and each part has its own reset entry
register.

.. list-table::
   :header-rows: 1

   * - Crossing
     - Direction
     - Flow control
   * - dump to the lock unit (``lock_in_t``)
     - into the lock part
     - two credits, one returned when the part's FIFO hands the dump on
   * - dump to the handover sequencer (``ho_in_t``)
     - into the lock part
     - two credits, returned in the same way
   * - lock flags and C/N0 (``lock_out_t``)
     - out of the lock part
     - none, written in order into the context buffer
   * - handover result (``ho_out_t``)
     - out of the lock part
     - none, taken in order into the handover FIFO
   * - install of a channel (``install_t``)
     - into the lock part
     - none, sent the cycle after the install is taken
   * - lock register requests and answers
     - both
     - one request at a time, answered when ready
   * - dump to the discriminators (``disc_in_t``)
     - into the discriminator part
     - none, at most one dump per dispatch slot
   * - discriminator errors (``disc_out_t``)
     - out of the discriminator part
     - none, written in order into the context buffer
   * - loop-filter entry (``filter_in_t``)
     - into the arithmetic part
     - one credit, returned when the filter starts
   * - loop results (``loop_result_t``) with their channel
     - out of the arithmetic part
     - none, taken in order into the result FIFO
   * - control-context operation (``ctl_op_t``)
     - into the arithmetic part
     - three credits, one returned when an operation is finished
   * - operation finished, with its channel and fold (``op_out_t``)
     - out of the arithmetic part
     - none
   * - split request and result (``split_in_t``, ``split_out_t``)
     - both
     - none, one split at a time, each tagged with its owner
   * - install fold and initial product (``inst_mul_in_t``,
       ``inst_mul_out_t``)
     - both
     - none, one product at a time during an install
   * - coefficient write (``coef_write_t``)
     - into the arithmetic part
     - none, one register write at a time
   * - slot rephase
     - into the arithmetic part
     - none

The dumps and handover inputs enter a FIFO of two in the lock part, so a dump
reaches the lock unit two cycles after it leaves the discriminator FIFO, and
a handover result reaches the handover FIFO one cycle after the sequencer
writes it. A lock register access takes two cycles more than before the cut.
A dump's results come back in order and carry their channel, and no
multiplier, CORDIC or issue slot is shared across the crossing, so extra
registers on a crossing delay a result but never misplace it. An install
reaches the part before any later dump, because the back end is idle during
an install and the next dump comes only after the scheduler's next round
starts.

The discriminator part holds the CORDIC, the divider and the multiplier of
the frequency discriminator, and nothing outside it uses them. A dump's arms,
previous prompt and channel leave a register in the cycle after the entry
reads its dump word and loop state, and the part registers them again at its
input, because the first discriminator stage has too many levels for a port.
The errors return 54 cycles after that with the channel, which an assertion
compares with the entry that the context buffer writes. The two registers
add two cycles to every dump, so the issue-slot counter starts at 7 instead
of 9 on a dispatch into an empty back end, and a burst entry still reaches
the loop filter in slot 0.

The control-context read and write requests and the epoch fields leave
registers as well. The read request is formed from the engine's next state,
so a read leaves in the same cycle as before. The write is captured when the
merge ends and leaves with the write state. The report RAM's output is
registered once before ``fields_o``, so the fields leave two cycles after
their token reaches the head of the reorder buffer, and the round markers
take two flops to stay behind them.

The arithmetic part holds the loop filter, the two shared multipliers, the
60/77 split, the control-context engine and the fold and initial product of
an install, so every user of a multiplier issues in the part's own slots. The
dump path sends a dump's filter operands (set index, length, the three
errors, A, W, Z and the IF rate) as one entry, which it holds until the
credit comes back, and the part reads the entry from its port when the filter
starts. The part keeps its own copy of the coefficient sets in a RAM
(``hwk_ram_sp``, 8 words of 147 bits). A coefficient write in the register
block sends the whole updated set, and the part reads a set when the filter
entry arrives. A set that was never written reads as zeros, as the register
block's copy does after reset. The filter results leave with their channel,
which the completion stage compares with its dump (assertion
``result_order_a``).

Completions and installs send control-context operations against three
credits. The engine holds its current and next operation, and one more waits
in a skid register at the part's input, so the round trip of a credit does
not stall the engine. With two credits and no skid register the engine
waited for each credit's round trip, and the slow-scheduler bursts took up to
791 cycles against the bench's limit of 760 (a trial that was not committed).
The engine takes an operation
that arrives in the cycle in which the current one finishes as the new
current one. The split request is registered at the part's input, because the
split scales it by 60 on its way in.

``hwk_be_top`` has the parameter ``CrossStages`` (default 0). It is a
structural latency parameter and not a mode: it places that many extra
registers on every crossing of the lock part, the discriminator part and the
arithmetic part.
The bench ``be_model_cross`` sets it to 1 and checks the back end against
the reference model as ``be_model`` does.

