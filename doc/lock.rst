Lock and sync
=============

The lock unit ``hwk_lock_top`` sits inside the back end. It takes one
``lock_in_t`` per dump, after the discriminators, and returns one
``lock_out_t`` with the channel's lock flags, C/N0 and, once per channel, the
C/A bit alignment. For an L2 channel it also runs the CL handover sequencer,
whose control-context changes the back end writes with the dump's update. Every quantity is computed in integer arithmetic with the
widths, rounding and saturation given here, and a model that follows this
document reproduces every output bit for bit.

The unit keeps the lock, C/N0, bit-sync and handover state of each channel
in single-port RAMs. A dump is processed as one entry of 16 cycles, called
slots. The entry reads the channel's words in slot 0, works from the RAM
outputs, which hold the read words for the whole entry, and writes the words
back once in slot 15. Only the fields that the entry changes are held in
registers, and the next entry starts in the cycle after slot 15. One 17 x 17
signed multiplier serves every product of the entry in fixed slots. It has
registered inputs, an internal stage that forms partial products over four
slices of the second operand, and a registered output, so a product issued
in slot s is ready in slot s + 3. Wider products are summed from passes over
the halves of their operands. The handover sequencer reads and writes its own
word of an L2 channel once per dump in the same way.

A dump that closes a measurement window starts a C/N0 job. The job runs in
three frames of 16 cycles after its entry, each frame with its own registers,
adders and square-root step, so a new job can start every 16 cycles. The
job writes the estimate into the channel's C/N0 word when it ends. A dump of
a channel whose job is still in flight waits in the input register, which is
the per-channel scoreboard of the unit. Entries of different channels never
wait for each other.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Type
     - Use
   * - ``clk_i``, ``rst_ni``
     - in
     - logic
     - core clock, asynchronous active-low reset
   * - ``clear_valid_i``, ``clear_chan_i``
     - in
     - logic, ``channel_t``
     - single-cycle event that clears one channel's state on install
   * - ``in_valid_i``, ``in_ready_o``, ``in_i``
     - in, out, in
     - ``lock_in_t``
     - one dump
   * - ``out_valid_o``, ``out_o``
     - out
     - ``lock_out_t``
     - one result per accepted dump, in input order, with no backpressure
   * - ``reg_req_i``, ``reg_rsp_o``
     - in, out
     - ``reg_req_t``, ``reg_rsp_t``
     - local register bus for 0x0A00 to 0x0AFF

Timing
~~~~~~

A dump is accepted into an input register and starts its entry from there.
``in_ready_o`` comes from flops. It is low during reset, while the input
register holds a dump that has not started, and during slots 0 to 14 of an
entry, because the entry reads the dump and its register values from the
input register. The dump in the register starts its entry (slot 0) in the
first cycle in which no entry is running and no C/N0 job of its own channel
is in flight. Its result leaves ``out_o`` in the cycle after slot 15, which is
16 cycles after slot 0 and 17 cycles after the dump is accepted when it does
not wait. Entries therefore start at most once every 16 cycles. A dump of one
channel starts at the earliest 16 cycles after the channel's previous dump,
or 62 to 64 cycles after it when that dump closed a C/N0 window. The back end
offers one dump every 16 cycles or slower, and dumps of one channel are at
least 1 ms apart, so neither wait slows it in operation.

A clear takes effect before a dump of the same channel that starts its entry
in the same cycle or is still waiting in the input register. An entry or C/N0
job of that channel already running when the clear arrives leaves no trace in
the channel's state or C/N0. Its own result still appears on ``out_o``.

Slot table of an entry
~~~~~~~~~~~~~~~~~~~~~~

Every entry follows the same table. The multiplier column gives the operands
issued in the slot, and products are taken three slots later. I' and Q' are
the scaled prompt, Ip and Qp the stored previous prompt, f the phase-lock
fraction, Pf the updated power filter with halves Pf_l and Pf_h, ph and pl
the upper and lower 11 bits of the power term p, and mh and ml the upper and
lower 10 bits of the C/N0 mantissa m.

.. list-table::
   :header-rows: 1

   * - Slot
     - Multiplier
     - Other work
   * - 0
     -
     - read the state and C/N0 words
   * - 1
     -
     - code lock from a new estimate, dump shift, I' and Q'
   * - 2
     - I' x I'
     -
   * - 3
     - Q' x Q'
     -
   * - 4
     - I' x Ip
     -
   * - 5
     - Q' x Qp
     - take I'^2
   * - 6
     -
     - P and d
   * - 7
     - ph x ph
     - take I' Ip, filter errors, S2, span and n, window close
   * - 8
     - ph x pl
     - dot product sign, Df and Pf, exponent and mantissa of S2
   * - 9
     - Pf_l x f
     - histogram increment, rank bins 0 to 3
   * - 10
     - Pf_h x f
     - rank bins 4 to 7
   * - 11
     - pl x pl
     - ph^2 2^22 + ph pl 2^12, rank bins 8 to 11
   * - 12
     - ml x ml
     - S4 plus the upper terms (low word), f Pf_l, rank bins 12 to 15
   * - 13
     - mh x ml
     - f Pf, rank bins 16 to 19
   * - 14
     - mh x mh
     - phase-lock test, pl^2 added to the low word, bit-sync test
   * - 15
     -
     - S4 high word, lock state, result, write-back, start of a C/N0 job

The four entry kinds (a C/A dump, an L2 dump, a dump that closes a window and
a dump that declares bit sync) use the same slots. A dump that does not count
for bit sync still ranks the histogram and discards the result, and the
products of m are discarded when no window closes.

The histogram bins, the bumped bin and the bit-sync eligibility are
registered from the RAM outputs on every cycle. Each group of four bins is
ranked one slot before the slot that the table gives, once as read and once
with the increment, and the sign change found in slot 8 selects one of the
two ranks. The ranking therefore starts from registers and not from the
state RAM.

C/N0 job frames
~~~~~~~~~~~~~~~

The job takes ml^2 in slot 15 of its entry and mh ml and mh^2 in the first
two cycles of frame 1, and m^2 = ml^2 + mh ml 2^11 + mh^2 2^20. The frames
follow the entry directly.

.. list-table::
   :header-rows: 1

   * - Frame
     - Cycles
     - Work
   * - 1
     - 0 to 13
     - 2 m^2, shift of S4 to b, D, root bits 20 to 10 (one per cycle)
   * - 2
     - 0 to 10
     - root bits 9 to 0, m - r and the flags r = 0 and r >= m
   * - 3
     - 0 to 13
     - log2 of r, m - r and span on one log2 unit, X, 49321 X by six
       shifted additions, clamp, write request

The write of the estimate waits while an entry uses the C/N0 RAM (slots 0 and
15), which delays it by at most two cycles and ends it within frame 3.

Inputs
------

.. list-table::
   :header-rows: 1

   * - Field
     - Use
   * - ``chan``
     - channel, 0 to 39
   * - ``mode``
     - channel mode at the dump
   * - ``block``, ``offset``
     - sample index s of the dump, as 256 ``block`` + ``offset``
   * - ``period``
     - ``code_period`` at s
   * - ``prompt``
     - prompt I and Q of the dump (CL slot in CL mode, CM slot otherwise)
   * - ``phase_err``
     - carrier discriminator output in 2^-16 cycle
   * - ``code_err``
     - code discriminator output in 2^-15 chip, not used by this unit

Per-dump arithmetic
-------------------

All shifts of signed values are arithmetic (floor), and "sat16" clamps to
-32768 and 32767. The steps below are applied in the order given, to the
channel's stored state and with the register values in force when the dump
is accepted.

Prompt scaling and products
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The prompt is scaled by a shift s that depends on the length of the dump.
With sh from ``LOCK_IQ_SHIFT`` and the extra shifts x2 and xb from
``LOCK_IQ_EXTRA``::

    s = sh + x2     for a dump whose mode is CM, CL search, CL verify or CL
    s = sh + xb     for a C/A dump when the bit sync flag is set before it
    s = sh          for any other dump

    I' = sat16(prompt.i >>> s)
    Q' = sat16(prompt.q >>> s)
    P  = I'^2 + Q'^2                      (unsigned, 32 bits)
    d  = I'^2 - Q'^2                      (signed, 32 bits)
    dot = I' Ip + Q' Qp                   (signed, 33 bits)

where Ip and Qp are the stored scaled prompt of the channel's previous dump.

Phase-lock indicator
~~~~~~~~~~~~~~~~~~~~

Two first-order filters with shift a from ``LOCK_PLI`` smooth d and P. Both
start from zero::

    Df = Df + ((d - Df) >>> a)            (signed, 32 bits)
    Pf = Pf + ((P - Pf) >>> a)            (unsigned, 32 bits)

The differences are formed in 33 bits, and the filtered values stay inside
the range of their inputs, so they never overflow. With the fraction f from
``LOCK_PLI``, the indicator is::

    pl = (256 Df > f Pf)                  (compared exactly, in 41 bits)

using the updated Df and Pf. pl asserted means that the filtered cos(2 phi)
exceeds f/256. The same test serves the Costas modes and CL mode. In CL mode it
also passes near half a cycle, but the four-quadrant loop does not rest there.

The indicator holds only while the scaled prompt stays inside 16 bits. When I'
saturates by a factor g, pl at the reset fraction needs a phase error below
about 1/(3g) radian, and a prompt saturated in I and Q gives d = 0. Below
saturation the test does not depend on s, so a dump of any length reads the
same indicator at the same C/N0 as long as its scaled prompt stays in range.

Every L2 dump is 20 ms long, and its prompt is ten times the 1 ms C/A prompt
of a signal of equal power, because each slot holds half the samples. A C/A
channel dumps at its installed length until bit sync, and after the dump that
declares it at the length from ``LOCK_BS_CTRL``, which is 20 ms after reset.
With x2 = 3 and xb = 4 the scaled prompt of a 20 ms dump of either band is
1.25 times the scaled 1 ms C/A prompt, so sh can be chosen for the 1 ms C/A
prompt of the strongest signal. The extra shifts reset to zero, which applies
sh to every dump. Note that xb follows the lock unit's own bit sync flag. A
C/A channel installed at a length other than 1 ms, or held while it declares
bit sync, dumps at a length that xb does not describe.

Lock state
~~~~~~~~~~

Two 8-bit counters, saturating at 255, follow pl::

    run  = pl ? min(run + 1, 255) : 0
    loss = pl ? 0 : min(loss + 1, 255)

The next lock state is chosen from the state before, the updated counters,
the counts ``on`` and ``off`` from ``LOCK_PLL_COUNT`` and the stored code lock
flag cl.

.. list-table::
   :header-rows: 1

   * - State before
     - Condition
     - State after
   * - any
     - cl clear
     - ``LockNone``
   * - ``LockNone``
     - cl set
     - ``LockFll``
   * - ``LockFll``
     - cl set and run >= on
     - ``LockPll``
   * - ``LockFll``
     - cl set and run < on
     - ``LockFll``
   * - ``LockPll``
     - cl set and loss >= off
     - ``LockFll``
   * - ``LockPll``
     - cl set and loss < off
     - ``LockPll``

``LockNone`` is the pull-in state before a signal is confirmed. The back end
selects its loop coefficients from the state it receives with each dump, and
the new state applies from the next dump.

Slip events
~~~~~~~~~~~

A dump raises a slip event when any of these holds:

- Discriminator step. The state before is ``LockPll``, the previous dump of
  the channel also found the state ``LockPll``, and the magnitude of the
  difference (phase_err - previous phase_err) taken modulo 2^16 as a signed
  16-bit value exceeds the threshold in ``LOCK_SLIP_THR``. The magnitude of
  -32768 is 32768.
- Loss of phase lock. The state before is ``LockPll`` and the state after is
  not.
- Handover correction. The channel has had a dump since its clear, the
  previous dump's mode was not ``ModeCl``, this dump's mode is ``ModeCl`` and
  prompt.i is negative. The half-cycle carrier correction of the handover is
  due on the same dump.

The unit reports the event in ``flags.slip`` of that dump's result only. The
back end keeps a sticky slip bit per channel. It sets the bit with every
result whose ``flags.slip`` is set, copies it into the epoch fields when an
epoch token of the channel passes, and then clears it. An install also clears
it. A slip raised by a dump at the epoch's own sample is reported in that
epoch, because the dump comes before the token.

Moment C/N0
~~~~~~~~~~~

The estimator uses windows of 2^k dumps, with k from ``LOCK_CN0_WIN``. The
per-dump power term is::

    p = P >> 10                           (22 bits)

A dump with no stored previous sample index only stores its own s (the
low 32 bits of 256 ``block`` + ``offset``) and adds nothing to the window.
Every other dump adds to the window sums and stores s::

    S2   = S2 + p                          (32 bits)
    S4   = S4 + p^2                        (53 bits)
    span = (span + s - s_prev) mod 2^32    (32 bits)
    n    = n + 1

When n reaches 2^k (n >= 2^k), the window closes. S2, S4, span and k are
passed to the C/N0 computation below, and S2, S4, span and n restart from
zero. S2 and S4 cannot overflow for k up to 10, and span is exact for
windows shorter than 262 s. The closing dump's own k is used for the test
and for the computation, so a change of ``LOCK_CN0_WIN`` while a window is
open applies to that window.

C/N0 computation
~~~~~~~~~~~~~~~~

msb(x) is the index of the highest set bit of x. All divisions by powers of
two are floor::

    e  = max(0, msb(S2) - 19)              (0 when S2 = 0)
    m  = S2 >> e                           (20 bits)
    a  = 2 m^2                             (41 bits)
    b  = min(floor(S4 * 2^k / 2^(2e)), 2^42 - 1)
    D  = a > b ? a - b : 0
    r  = floor(sqrt(D))                    (21 bits)

r estimates N Pd / 2^e and m - r estimates N Pn / 2^e, where N = 2^k and Pd
and Pn are the signal and noise powers of the moment method. The ratio Pd/Pn
does not depend on the scaling. The result in 2^-8 dB-Hz is::

    r = 0                  ->  cn0 = 0
    r >= m                 ->  cn0 = 65535
    otherwise:
      X   = L(r) - L(m - r) - L(span) + 1024 k          (signed)
      cn0 = clamp(floor((49321 X + 1210307627 + 32768) / 2^16), 0, 65535)

This is 10 log10(Pd N fs / (Pn span)), where span / (N fs) is the mean
integration time of the window and fs is 16.368 MHz. 49321 is 2^16 x 256 x
10 log10(2) / 1024 and 1210307627 is 2^16 x 256 x 10 log10(16368000), both
rounded to the nearest integer.

L(x) is log2(x) in 2^-10 units for x >= 1, with L(0) = 0::

    j    = msb(x)
    t    = floor(x * 64 / 2^j) mod 64
    L(x) = 1024 j + LOG2_TABLE[t]
    LOG2_TABLE[t] = round(1024 log2(1 + (2t + 1) / 128))

The table is generated by ``rtl/lock/hwk_lock_log2_table.py`` and reads:

.. list-table::
   :header-rows: 1

   * - t
     - LOG2_TABLE[t] to LOG2_TABLE[t+7]
   * - 0
     - 11, 34, 57, 79, 100, 122, 143, 164
   * - 8
     - 184, 204, 224, 244, 264, 283, 302, 320
   * - 16
     - 339, 357, 375, 393, 411, 428, 445, 462
   * - 24
     - 479, 495, 512, 528, 544, 560, 576, 591
   * - 32
     - 607, 622, 637, 652, 667, 681, 696, 710
   * - 40
     - 724, 738, 752, 766, 780, 793, 807, 820
   * - 48
     - 833, 846, 859, 872, 885, 898, 910, 922
   * - 56
     - 935, 947, 959, 971, 983, 995, 1007, 1018

When the computation finishes, the channel's C/N0 becomes cn0. It is in force
for every later dump of the channel, which the stall on ``in_ready_o``
guarantees. The first later dump also updates the count of low windows w and
the code lock flag cl, before any other step. It uses the thresholds ``on``
and ``off`` of ``LOCK_CODE_THR`` and the count n of ``LOCK_CODE_COUNT`` in
force for that dump::

    w  = cn0 < off ? min(w + 1, 15) : 0      (4 bits)
    cl = cn0 >= on ? 1 : (w >= n ? 0 : cl)

Code lock therefore clears after n consecutive windows below ``off``, and a
window at or above ``off`` restarts the count. With n = 1 a single window
below ``off`` clears it. The moment estimator reads a change of signal power
inside a window as noise, so a window that holds the edge of a fade reads
far below the true C/N0 of either side. A count of 2 keeps code lock through
a fade that holds one whole window and leaves the signal above ``off``,
because that window reads the faded C/N0 and restarts the count between the
two edge windows.

C/N0, w and cl start at zero after a clear.

Bit synchronization
~~~~~~~~~~~~~~~~~~~

A C/A channel builds a histogram of 20 bins (8 bits each, saturating at 255)
and a total count (16 bits, saturating at 65535). A dump counts when all of
these hold: its mode is ``ModeCa``, bit sync has not been declared by an
earlier dump, cl is set after its update at the start of this dump, the
channel has a stored previous prompt, the previous period pp is below 20, and
``period`` equals (pp + 1) mod 20. A counting dump with
dot < 0 is a sign change, which adds one to bin pp and to the total. The bin
index is the period count at the start of this dump's integration, where the
data bit edge lies.

After the increment, a counting dump tests the histogram. Let B be the
largest bin value, b the lowest index holding it, and B2 the largest value
among the other 19 bins. Bit sync is declared when::

    total >= LOCK_BS_MIN and B - B2 >= margin

The declaring dump reports ``align_valid`` = 1, ``period_adj`` = (20 - b)
mod 20 and ``int_len`` from ``LOCK_BS_CTRL``, and sets the bit sync flag,
which stays set until the next clear. The back end adds ``period_adj`` to
the period count (modulo 20) with a one-time step, so that the count is 0 at
bit edges, and writes the new integration length as an update. Both take
effect from the dump's block plus one.

The declaring dump also restarts the C/N0 window and forgets the previous
sample index, because the next dump's integration is irregular. A window
that closes at the same dump is still passed on.

Stored previous values
~~~~~~~~~~~~~~~~~~~~~~

Every dump stores I', Q', ``period``, ``phase_err`` and ``mode`` as the
previous values of the channel, and records that the channel has had a dump.
It also records whether the state before was ``LockPll``, for the step test
of the next dump.

Outputs
-------

.. list-table::
   :header-rows: 1

   * - Field
     - Value
   * - ``chan``
     - ``in_i.chan``
   * - ``flags.phase_lock``
     - pl of this dump
   * - ``flags.code_lock``
     - cl after its update at the start of this dump
   * - ``flags.bit_sync``
     - bit sync flag after this dump
   * - ``flags.slip``
     - slip event of this dump
   * - ``flags.state``
     - lock state after this dump
   * - ``cn0``
     - the channel's C/N0 as used by this dump, unsigned, 2^-8 dB-Hz
   * - ``align_valid``
     - 1 on the dump that declares bit sync
   * - ``period_adj``
     - (20 - b) mod 20 on that dump, else 0
   * - ``int_len``
     - ``LOCK_BS_CTRL`` integration length on that dump, else 0

Clear
-----

A clear sets every stored value of the channel to zero. The lock state
becomes ``LockNone``, C/N0, the count of low windows and code lock become 0,
the histogram and bit sync flag are cleared, and the channel has no previous
prompt, sample index or mode. After reset every channel is in this cleared state.

CL handover
-----------

Every L2 channel has a handover sequencer in the lock unit. It moves a
channel from CM tracking to CL tracking by searching the 75 CL code phases
that are possible once the CM period is known, verifying the best one and
loading it into the correlator. The sequencer acts on the channel's dumps in
queue order and makes every change through the update of the dump that it
acts on. The update is written before the channel's next visit, which is the
visit of the block after the dump, so a change of mode or of ``cl_load`` is in
force from that block, and a one-time step carries that block as its
effective block.

Notation
~~~~~~~~

E_k are the CM epochs of the channel and D_k is the dump at E_k. D_k carries
the sums of the CM period from E_(k-1) to E_k, and its update governs the
loads at E_(k+1). ``period`` of D_k is p, and e = (p + 1) mod 75 is the period
count at E_(k+1).

S_j is the CL generator state at CL chip 10230 j::

    S_0 = cl_reset of the channel
    S_j = M S_(j-1)           for j = 1 to 74

M is the jump matrix from ``JUMP_ROW`` and the product is over GF(2). Stepping
an index j to (j + 1) mod 75 therefore multiplies by M, except from 74 to 0,
which gives S_0. The sequencer computes these states with its own jump unit,
one matrix-vector product per cycle, and never jumps across index 74.

With the shift s = sh + x2 of an L2 dump (see "Prompt scaling and
products"), the metric of arm a (0 VE, 1 E, 2 L, 3 VL, the order of
``cl_load``) is formed from the arm's CL-slot sums of the dump::

    I_a = sat16(acc[a][CL].i >>> s)
    Q_a = sat16(acc[a][CL].q >>> s)
    m_a = I_a^2 + Q_a^2                       (unsigned, 32 bits)

P is the prompt power of the same dump as defined under "Prompt scaling and
products", which in the CM modes is the CM-slot prompt.

States
~~~~~~

.. list-table::
   :header-rows: 1

   * - Code
     - State
     - Channel mode
   * - 0
     - idle
     - CM
   * - 1
     - search
     - CL search
   * - 2
     - verify
     - CL verify
   * - 3
     - takeover
     - CL verify, then CL
   * - 4
     - CL tracking
     - CL
   * - 5
     - failed
     - CM

A clear (an install of the channel) sets the state to idle, the pass to 0 and
every stored value to zero, and takes S_0 from the installed ``cl_reset``. A
held channel writes no updates, so its sequencer stays idle. The sequencer
also stays idle for a channel installed in any mode other than CM.

Start
~~~~~

A dump in the idle state starts a pass when ``HO_CTRL`` enable is set, the
dump's mode is CM, and the lock result of the same dump has ``code_lock``
set and ``state`` = ``LockPll``. The next CM epoch is the reference epoch E0
of the pass. The update writes mode CL search and the loads of search period
0, and the state becomes search with j = 0 (j counts the dumps of the pass,
so the dump at E0 + j has index j). Best and runner-up metrics and the best
hypothesis start at zero.

Search
~~~~~~

A hypothesis h (0 to 74) is the CL period count at E0. The received CL code
moves on by one CM period per period, so at E0 + n an arm testing h loads
S_((h+n) mod 75). Search period n (0 to 18) runs from E0 + n to E0 + n + 1
and tests h = 4n + a on arm a, for every a with h < 75. Period 18 therefore
tests 72, 73 and 74 on VE, E and L, and the VL load is not valid. The state
that arm a loads at E0 + n is::

    S_((5n + a) mod 75)

Within one period the four indices never cross 74, because 5n mod 75 is a
multiple of 5.

The update of the dump with index j (j = 0 to 19) writes:

.. list-table::
   :header-rows: 1

   * - j
     - ``cl_load``
   * - start dump
     - ``valid`` 1111, ``period`` e, states S_0, S_1, S_2, S_3
   * - 0 to 16
     - loads of period j + 1, ``valid`` 1111, ``period`` e
   * - 17
     - loads of period 18, ``valid`` 0111, ``period`` e
   * - 18
     - ``valid`` 0000 (E0 + 19 loads nothing)
   * - 19
     - the first verification load (see Verify)

The dump with index j >= 1 carries the sums of search period j - 1. For
a = 0 to 3 in that order, and only for h = 4(j - 1) + a below 75, the metric
m_a updates the best value B, the runner-up R and the best hypothesis H::

    if m_a > B:       R = B,  B = m_a,  H = h
    else if m_a > R:  R = m_a

so a tie keeps the lower hypothesis. The dump with index 0 carries sums from
before E0 and only writes loads. Every update of the sequencer that writes
``cl_load`` writes the whole field, with zero in the states whose valid bit
is clear, and with ``cl_take`` clear unless the takeover sets it.

Verify
~~~~~~

The dump with index 19 completes the search. Its update writes mode CL
verify and a load of the VE arm only (``valid`` 0001, ``period`` e) with
S_((H + 20) mod 75), the state of hypothesis H at E0 + 20. Verification
period i (i >= 0) runs from E0 + 20 + i to E0 + 21 + i, and the VE arm loads
S_((H + 20 + i) mod 75) at its start. Every update in the verify state
writes the VE load of the following period. The dump at E0 + 20 carries
sums from before the first load and is not tested.

The dump at E0 + 21 + i tests period i with the VE metric m_0 and the prompt
power P of the same dump::

    pass = (m_0 >= (P >> c)) and (m_0 >= (R << r))

with c and r from ``HO_THR``, the shift of R taken in 48 bits, and R the
runner-up of the search. A period that fails ends the verification. The
verification succeeds when V periods in a row have passed, with V from
``HO_CTRL``, and the dump that tests period V - 1 starts the takeover.

Takeover
~~~~~~~~

Let T be the CM epoch after the successful dump (E0 + 21 + V), t =
(H + 21 + V) mod 75 its hypothesis index and S_t its state. The successful
dump's update writes:

- a one-time step with ``carr_step`` = 0 and ``period_adj`` = (t - e) mod 75,
  so that the period count reaches t at T,
- ``cl_take`` = 1 and ``cl_load`` with ``valid`` 0000, ``period`` t and
  state 0 = S_t,
- mode CL verify, unchanged.

The correlator then restarts every CL generator of the channel from S_t when
it enters period t (see the interface specification, "Takeover load"), which
is the CL chip counter loaded with 10230 t at T. The state becomes takeover.
The dump at T writes mode CL and keeps ``cl_take`` and ``cl_load``, so a
generator that enters period t in the next visit is still loaded, and the
state becomes CL tracking. The back end uses the pure PLL and the CL slot from
the dump after T on.

Half-cycle step
~~~~~~~~~~~~~~~

The Costas loop of the CM modes can settle at either of two phases half a
cycle apart, and the CL code has no data. The first dump in CL mode (the dump
at T + 1) clears ``cl_take`` and the ``cl_load`` valid bits. When its CL
prompt I is negative, its update also writes a one-time step with
``carr_step`` = 2^31, which as a signed step moves the carrier phase back by
half a cycle, and ``period_adj`` = 0. The slip rule "Handover correction"
flags the same dump. This dump enters the carrier loop
with e_f = 0, and with e_p + 2^15 (mod 2^16) when it steps, so the loop does
not see the half cycle that the step removes. Later dumps in CL tracking make
no handover changes, and the CL generator rolls over to S_0 every 75 periods.

Failure and loss of lock
~~~~~~~~~~~~~~~~~~~~~~~~

A failed verification in pass 0 starts pass 1 at once. The failing dump acts
as a start dump (mode CL search, loads of period 0, E0 the next epoch) and
the metrics restart from zero. A failed verification in pass 1 writes mode CM
with no loads, and the state becomes failed. The channel keeps tracking CM
until its next install.

In the search and verify states a dump whose lock result has ``code_lock``
clear or ``state`` other than ``LockPll`` ends the pass before anything else
is done with it. Its update writes mode CM with no loads, the state becomes
idle and the pass number is kept, so a later start runs the same pass again.
Loss of lock in the takeover and CL tracking states changes nothing.

Status
~~~~~~

``HO_STATUS`` of each L2 channel shows the state, the pass and H as they are
after the newest dump processed. The measurement record carries the same
state and H (interface specification, "Records"). In CL tracking H is the
verified hypothesis, and in the other states it is the best so far, or zero.

Latency
~~~~~~~

The sequencer handles one dump at a time, after the dump's lock result and
beside the loop filter, and the back end issues the dump's update once both
have finished. It has its own 16 x 16 multiplier and its own jump unit. A
dump of an L2 channel follows the slot table below, counted from the cycle in
which it is accepted, so the sequencer takes an L2 dump every 16 cycles. A
dump of an L1 channel passes in 2 cycles.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Work
   * - 0
     - accept the dump, read the state word
   * - 1 to 10
     - squares of I and Q of VE, E, L, VL and the prompt, one per cycle
   * - 2
     - plan of the jumps as if the verification passes
   * - 3 to 11
     - jumps, one matrix-vector product per cycle (9 for a search period)
   * - 6, 8, 10, 12
     - ranking of VE, E, L and VL
   * - 14
     - verification tests and the action of the dump
   * - 15
     - update, state and status written

Two dumps of a pass take longer, and the sequencer guarantees one L2 dump
every 16 cycles apart from them. The dump that starts a verification plans
its jumps once the ranking is done, and S_((H + 20) mod 75) takes up to 74
products, so its update is written at most 91 cycles after it is accepted. A
failed verification in pass 0 plans the start of pass 1 in cycle 14, and its
update is written in cycle 20.

Registers
---------

The registers are 32 bits wide and are accessed as whole aligned words.
Unlisted bits read as zero and are ignored on write. A write with a field
out of range, or with ``wstrb`` not 1111, is refused with SLVERR and leaves
the register unchanged. An address in the range with no register returns
SLVERR, and a read of it returns zero. Each request is answered in the
following cycle. A register write applies to dumps accepted from the next
cycle on.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Contents
   * - 0x0A00
     - ``LOCK_IQ_SHIFT``
     - RW
     - 8
     - [4:0] prompt shift sh, 0 to 16
   * - 0x0A04
     - ``LOCK_PLI``
     - RW
     - 0x3CD
     - [7:0] fraction f, [11:8] filter shift a, 0 to 15
   * - 0x0A08
     - ``LOCK_PLL_COUNT``
     - RW
     - 0x0A32
     - [7:0] count ``on`` and [15:8] count ``off``, 1 to 255 each
   * - 0x0A0C
     - ``LOCK_CN0_WIN``
     - RW
     - 8
     - [3:0] window exponent k, 1 to 10
   * - 0x0A10
     - ``LOCK_CODE_THR``
     - RW
     - 0x1B001E00
     - [15:0] threshold ``on``, [31:16] threshold ``off``, in 2^-8 dB-Hz,
       ``off`` at most ``on``
   * - 0x0A14
     - ``LOCK_SLIP_THR``
     - RW
     - 0x2000
     - [15:0] discriminator step threshold in 2^-16 cycle
   * - 0x0A18
     - ``LOCK_BS_MIN``
     - RW
     - 40
     - [15:0] sign changes before bit sync can be declared
   * - 0x0A1C
     - ``LOCK_BS_CTRL``
     - RW
     - 0x1408
     - [7:0] margin, 1 to 255, [12:8] integration length after alignment
       (1, 2, 4, 5, 10 or 20)

   * - 0x0A20
     - ``HO_CTRL``
     - RW
     - 0x400
     - [0] handover enable, [11:8] verification periods V, 1 to 15
   * - 0x0A24
     - ``HO_THR``
     - RW
     - 0x201
     - [3:0] CM power shift c, [11:8] runner-up shift r, 0 to 15 each
   * - 0x0A28
     - ``LOCK_CODE_COUNT``
     - RW
     - 1
     - [3:0] consecutive windows n below ``off`` that clear code lock, 1 to
       15
   * - 0x0A2C
     - ``LOCK_IQ_EXTRA``
     - RW
     - 0
     - [3:0] extra shift x2 of L2 dumps, [11:8] extra shift xb of C/A dumps
       after bit sync, 0 to 15 each
   * - 0x0A80 + 4(ch - 20)
     - ``HO_STATUS[20..39]``
     - RO
     - 0
     - [2:0] handover state, [3] pass, [14:8] hypothesis H

The reset values give a phase-lock fraction of 205/256 (cos 2 phi above
0.8), 50 dumps in phase lock before PLL, 10 dumps out of it before FLL,
the same prompt shift for dumps of every length, windows of 256 dumps,
code lock at 30 dB-Hz and loss after one window below
27 dB-Hz, a step threshold of 1/8 cycle, and 20 ms dumps after a margin of 8.
The handover is disabled after reset, and once enabled it verifies over 4 periods with a CL
power of at least half the CM prompt power and four times the runner-up.
``HO_STATUS`` is read only, and a write to it is refused with SLVERR.

The count in ``LOCK_CODE_COUNT`` resets to 1, which is the rule of a single
window, so software that does not write the register keeps the loss time of
one window. Software that expects fades longer than two windows should set
the count to 2.
