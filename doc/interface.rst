Hawick-GNSS interface specification
===================================

Hawick-GNSS is a dual-frequency GPS baseband. Its top module ``hwk_top``
takes 4-bit complex samples of the L1 and L2 bands on a sample clock, tracks
20 L1 C/A and 20 L2C channels in a context-switched correlator, and delivers
measurements through AXI4-Lite registers and an AXI4 write master. This
document defines what is seen at the ports and in the registers, exactly
enough for a bit-exact reference model. Where two requests can meet on one
register or resource, the outcome is stated, or it is stated that the order is
free.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Clock
     - Use
   * - ``clk_core_i``
     - in
     - 1
     -
     - core clock, 533 MHz
   * - ``rst_core_ni``
     - in
     - 1
     -
     - core reset, asynchronous, active low
   * - ``clk_sample_i``
     - in
     - 1
     -
     - sample clock, 16.368 MHz
   * - ``rst_sample_ni``
     - in
     - 1
     -
     - sample reset, asynchronous, active low
   * - ``l1_i_i``, ``l1_q_i``
     - in
     - 4 each
     - sample
     - L1 sample, in-phase and quadrature
   * - ``l2_i_i``, ``l2_q_i``
     - in
     - 4 each
     - sample
     - L2 sample, in-phase and quadrature
   * - ``s_axil_*``
     - slave
     - 16-bit address, 32-bit data
     - core
     - AXI4-Lite register port
   * - ``m_axi_aw*``, ``m_axi_w*``, ``m_axi_b*``
     - master
     - 40-bit address, 64-bit data, 4-bit ID
     - core
     - AXI4 write master for record rings
   * - ``irq_o``
     - out
     - 1
     - core
     - level interrupt, active high

The AXI4-Lite port carries ``awaddr``, ``awprot``, ``awvalid``, ``awready``,
``wdata``, ``wstrb``, ``wvalid``, ``wready``, ``bresp``, ``bvalid``,
``bready``, ``araddr``, ``arprot``, ``arvalid``, ``arready``, ``rdata``,
``rresp``, ``rvalid`` and ``rready``. The AXI4 master carries the write
channels only (``awid``, ``awaddr``, ``awlen``, ``awsize``, ``awburst``,
``awcache``, ``awprot``, ``awvalid``, ``awready``, ``wdata``, ``wstrb``,
``wlast``, ``wvalid``, ``wready``, ``bid``, ``bresp``, ``bvalid``,
``bready``). Every input is sampled on the rising edge of its clock.

Port timing
~~~~~~~~~~~

Every core-domain input of the block is taken into a register within 400 ps
of the rising edge of ``clk_core_i``, setup included, so an integrator whose
AXI ready or valid depends on the block's outputs in the same cycle has the
rest of the cycle for its own logic and wire. Every core-domain output leaves
a register and is valid within 300 ps of the same edge. Both figures are at
the slow corner, measured from the clock at the block's registers. Every
output holds for at least 50 ps after the edge, and every input must be held
for at least 50 ps after it. No input reaches an output
in the same cycle. The sample inputs are captured on ``clk_sample_i`` and
have the rest of the sample period.

Samples
-------

Both bands are sampled on the same rising edge of ``clk_sample_i``. A sample
component is a 4-bit two's complement code c that stands for the odd level
2c+1, so the levels run from -15 to +15 and the stream has no DC term. The
complex sample is I + jQ.

The front end should place its intermediate frequency away from fs/4 and away
from zero by more than the Doppler range, for example fs/4 + 20 kHz. At exactly
fs/4 with a Doppler near zero the noise-free input sits on a few quantizer
phases, which biases carrier phase by up to about 0.012 cycle, and no replica
dither can remove an error that is in the input. The acceptance tests use an
IF of 4.112 MHz (fs/4 + 20 kHz).

The code figures hold for chip edges band-limited by the front end. The
acceptance tests ramp each edge linearly over 1/8 chip on either side.
Rectangular chips without noise leave every edge at the same sub-sample phase,
so the samples place it only to within one sample, and a code error of up to
1/32 chip remains that no replica dither can remove.

Time base
---------

The core counts samples with a 64-bit sample index. Index 0 is the first
sample accepted after the core reset ends. At the rated clocks it is the
sample of the fifth rising edge of ``clk_sample_i`` after the later of the two
reset releases, or of the sixth, because a synchronizer leaves one edge of
uncertainty. A block is 256 samples, and block b holds samples 256b to
256b+255.

An event at sample s (a code epoch, a dump, a bit edge, a measurement epoch, a
snapshot start) belongs to block floor(s/256). The event marks s as the first
sample of the new interval. A dump therefore contains samples up to s-1, and a
latch taken at s records the NCO state that applies to sample s, before that
sample's increment.

Channels
--------

Channels 0 to 19 take the L1 band and run in C/A mode. Channels 20 to 39 take
the L2 band and run in CM or CL modes. Channel 20+i is the L2 channel of the
satellite on L1 channel i. L1 channel i aids channel 20+i when aiding is
enabled on channel 20+i.

.. list-table:: Channel modes
   :header-rows: 1

   * - Code
     - Mode
     - Band
     - Meaning
   * - 0
     - off
     - both
     - channel not visited
   * - 1
     - C/A
     - L1
     - C/A code tracking
   * - 2
     - CM
     - L2
     - CM tracking, CL slots accumulated separately
   * - 3
     - CL search
     - L2
     - CM tracking while the four non-prompt arms test CL hypotheses
   * - 4
     - CL verify
     - L2
     - CM tracking while one arm verifies a CL hypothesis
   * - 5
     - CL
     - L2
     - CL tracking with a pure PLL

Rounds and visits
-----------------

The tracking engine works in rounds. Round b starts once block b has been
written in both bands, and it visits every enabled channel for block b in
ascending channel order. Round b+1 starts only after round b has completed.
Each visit processes the channel's 256 samples of block b in sample order.
Every result defined below depends only on the samples and on the channel's
configuration, never on when a round runs.

The sample ring holds 128 blocks per band. A visit to block b is made only if
b >= w - 126, where w is the block being written at the moment the visit
starts. A channel whose visit fails this check is halted. Its overrun flag is
set, the overrun interrupt cause is raised, and the channel is not visited
again until a new configuration is installed. It never processes an
overwritten sample and it never skips samples. Because channels are visited in
ascending order, an engine that cannot keep up halts its highest-numbered
channels first, and the others continue exactly as they would have.

Channel start
-------------

A channel is configured through one staging area shared by all channels. The
host writes the staging registers, then writes the channel number to
``STG_COMMIT``. The staged configuration carries a start block B. Its carrier
and code phases are the values at sample 256B.

A channel that is tracking keeps its old configuration through block B-1. The
new configuration is installed between rounds B-1 and B, after the channel's
visit of block B-1 has been written back and no dump of the channel is still
in the back end. Round B waits for the install. Installation writes the whole
channel state, clears the back-end state of the channel, and increments the
channel's generation. Results of the old configuration that are still in
flight carry the old generation and are dropped. The first visit under the new
configuration is the visit of block B, with accumulators at zero.

An install of L1 channel i also waits until channel 20+i has nothing in
flight. In the same step it rewrites the aiding terms of channel 20+i from the
new L1 carrier rate, or turns aiding off if channel i is being switched off.
Installs due at one block are made in ascending channel order.

A commit is refused with SLVERR, and the ``COMMIT_REFUSED`` interrupt cause is
raised, when any of the following holds:

- B is less than or equal to the newest round already started,
- a commit for the same channel is still waiting to be installed,
- the channel number is 40 or more,
- the staged mode does not belong to the channel's band (C/A on L1, CM and CL
  modes on L2, off on both),
- the staged integration length is not one of 1, 2, 4, 5, 10 or 20 for C/A, or
  not 1 for the L2 modes.

A refused commit changes nothing. Writing staging registers while a commit is
pending is allowed, because the commit has already copied them.

Replica definition
------------------

Each channel has a carrier NCO, a code NCO and five arms: very early (VE),
early (E), prompt (P), late (L) and very late (VL). Every quantity below is an
integer, and every operation is exact.

Carrier NCO
~~~~~~~~~~~

The carrier phase is a 64-bit value Phi = (carr_int, carr_frac) in units of
2^-32 cycle. carr_frac is the fraction of a cycle and carr_int counts whole
cycles, modulo 2^32. The carrier rate R is a signed 32-bit value in 2^-32
cycle per sample (about 0.0038 Hz).

For each sample n of a channel, in sample order::

    Phi(n+1) = Phi(n) + sext64(R_eff) + c(n)          (mod 2^64)

where R_eff = R + q (32-bit two's complement, wrapping) and c(n) is the
aiding carry. Without aiding the NCO uses neither q nor the carry. With
aiding, the channel's remainder rho (0 to 76) steps as::

    t = rho(n) + r
    c(n) = 1 if t >= 77 else 0
    rho(n+1) = t - 77 c(n)

An install sets rho to 0. Without aiding r is taken as 0, so rho holds.

R is the channel's own rate and (q, r) are its aiding terms (see Aiding).
All of R, q, r and the aiding enable are held for a whole block, and a change
takes effect at the first sample of a block.

The carrier table has 256 entries::

    C[k] = round(127 cos(2 pi k / 256))
    S[k] = round(127 sin(2 pi k / 256))

with rounding to the nearest integer (no entry is a tie). The table index
for sample n uses the carrier dither, which is the bit-reversed low byte of
the sample index s of that sample::

    k(n) = ((carr_frac(n) + bitrev8(s mod 256) * 2^16) mod 2^32) >> 24

The sample x = xI + j xQ, with levels xI = 2cI+1 and xQ = 2cQ+1, is rotated
by the negated replica phase::

    yI = xI C[k] + xQ S[k]
    yQ = xQ C[k] - xI S[k]

Code NCO
~~~~~~~~

The prompt code phase is P = (code_period, code_chip, code_frac). code_frac is
a 32-bit fraction of a chip. code_chip counts chips within one code period of
length L. code_period counts code periods modulo M.

.. list-table:: Code lengths
   :header-rows: 1

   * - Mode
     - L (chips)
     - M (periods)
     - Chip
   * - C/A
     - 1023
     - 20 (one data bit)
     - C/A chip
   * - L2 modes
     - 20460
     - 75 (one CL period)
     - composite chip

On L2 the chip count is the composite chip count at 1.023 Mchip/s. Composite
chip 2m carries CM chip m of the CM period, and composite chip 2m+1 carries CL
chip 10230 p + m of the CL period, where p is code_period. The slot of a
composite chip is its parity (0 is the CM slot, 1 the CL slot).

The code rate V is an unsigned 32-bit value in 2^-32 chip per sample. Its
nominal value is 2^28, because 16.368 MHz is exactly 16 chips' worth of
1.023 MHz. For each sample::

    code_frac(n+1) = (code_frac(n) + V) mod 2^32
    carry           = (code_frac(n) + V) >> 32
    code_chip(n+1)  = (code_chip(n) + carry) mod L
    code_period(n+1) = (code_period(n) + wrap) mod M

where wrap is 1 when code_chip wraps to 0. A code epoch is at sample s when
the chip count wrapped in the increment from s-1 to s, which uses the rate in
force for sample s-1. There is no code epoch at the start sample 256B itself,
whatever the staged phase. The code rate is limited to 2^27 <= V <= 2^29.
``STG_CODE_RATE`` refuses a value outside this range, and the back end
saturates the rates that the code loop writes to it (Tracking back end, "Code
loop").

Arms and code dither
~~~~~~~~~~~~~~~~~~~~

Let K(n) be the unwrapped prompt chip position, code_chip plus L times the
number of periods since the start, and f(n) = code_frac(n). The arm offsets
are::

    o_VE = +e2,  o_E = +e1,  o_P = 0,  o_L = -e1,  o_VL = -e2

in units of 2^-32 chip, with e1 = early_spacing * 2^22 and
e2 = very_early_spacing * 2^22 (spacings are in 2^-10 chip and at most 2048,
two chips). An arm's undithered phase in 2^-32 chip is::

    phi_a(n) = K(n) 2^32 + f(n) + o_a

The code dither of a chip edge depends on that arm's own chip count. For the
edge that starts chip m (m is the unwrapped chip position)::

    g(m)  = m mod L           for C/A
    g(m)  = (m mod L) >> 1    for the L2 modes
    d(m)  = (2 bitrev8(g(m) mod 256) - 255) * 2^19

so d(m) is centred on zero and spans one sample of code phase at the nominal
rate. On L2 the slot bit is shifted out first, so CM and CL edges each use the
whole range. The arm's chip at sample n is::

    c_a(n) = max { m : m 2^32 - d(m) <= phi_a(n) }

that is, the arm moves to chip m when its phase reaches m - d(m). The code
value of chip m (its index within the period is m mod L) is a bit b, and the
replica value is 1 - 2b.

Accumulation
~~~~~~~~~~~~

Each arm a has a CM-slot and a CL-slot accumulator of I and Q, 32 bits each,
wrapping. For every sample, with v the replica value of the arm's chip and
slot its slot (always the CM slot in C/A mode)::

    acc[a][slot].i += v yI
    acc[a][slot].q += v yQ

In CL search mode the four non-prompt arms use the prompt's chip index
c_P(n) for timing, and their CL chips come from their own CL generators. The
generators of VE, E, L and VL take ``cl_load`` entries 0, 1, 2 and 3. An arm
whose load bit is set loads its state at the CM epoch whose code_period equals
the load's period, before that sample is used. Between loads an arm's CL
generator steps on the prompt's CL chip edges. The handover sequencer loads
every search arm at every CM epoch, so only CL-slot sums of CM periods that
began with a load are defined, and the others must not be used. A loaded arm
gives CL chip i of the new period from the loaded state stepped i times. A
CL-slot sample of the arm that still falls on the last composite chip of the
old period after the epoch, because the arm's dithered edge lags the epoch,
keeps that old chip's value. CL verify
behaves like CL search, with only the VE arm loaded. CM-slot sums of these
arms are still formed from the CM chips at c_P(n).

Takeover load. While ``cl_take`` is set in the control context, every CL
generator of the channel (the prompt, the other arms and the stored
position behind them) that enters period ``cl_load.period`` starts that
period from ``cl_load.state[0]`` instead of from its next state or the CL
reset state. The handover sequencer sets ``cl_take`` in CL verify, after a
period adjustment that makes the period count reach ``cl_load.period`` at the
next CM epoch, and clears it one CM period after that epoch. In CL search
and CL verify, a CL-slot sample of a search arm that still falls on the last composite chip of period
``cl_load.period`` - 1 after that epoch takes the prompt's chip value instead
of its own. The search arms run at prompt timing, so the prompt lags on the
same sample, and the arms that the sequencer did not load in the period
before give defined sums to the first dump after the takeover, which the code
loop uses. In the CL mode
the CL chip counter (10230 code_period + floor(code_chip / 2)) restarts the
generator from the CL reset state after 767,250 CL chips.

Prompt sequence after a period adjustment. A period adjustment in an L2 mode
moves the period count only, and the prompt's CL generator steps on from its
state. Let the adjustment take effect at sample 256E, where the prompt has
code_chip c and code_period q before the adjustment and p after it. Counting
the CL sequence from the CL reset state, without restarts, the prompt's CL
chip i of period p is then chip 10230 q + i of that sequence, and a CL-slot
sample that still falls on the last chip of period p - 1 takes chip
10230 ((q - 1) mod 75) + 10229. The correlator keeps a generator position
three composite chips behind the prompt. When c is below 3 that position is
still in period p - 1, and its move into period p follows the adjusted count,
so the prompt's CL chip i of period p is instead chip i of the sequence when
p is 0, and chip 767,250 + i when q is 0 and p is not. This sequence holds
until the takeover load, and the CL-slot samples of the prompt that fall on
the last composite chip of period ``cl_load.period`` - 1 after the CM epoch,
because the prompt's dithered edge lags the epoch, keep their value from it.
Those samples belong to the first dump after the takeover, and the search
arms take the same values on them ("Takeover load").

Dumps
~~~~~

A dump ends an integration. In C/A mode a dump is at every code epoch s at
which code_period(s) mod N = 0, where N is the integration length (1, 2, 4,
5, 10 or 20 periods). In the L2 modes a dump is at every code epoch (20 ms).
The dump reports the accumulators over the samples from the previous dump, or
from the start sample 256B, up to s-1, and the accumulators restart from zero
at s. There is no dump at the start sample 256B.

A dump is tagged with the channel, its generation, and the sample s (the block
floor(s/256) and the offset s mod 256).

Code generators
~~~~~~~~~~~~~~~

C/A codes follow the Gold code definition of IS-GPS-200, section 3.2.1.3. The
G1 and G2 registers are 10-bit vectors g[9:0], where g[0] is stage 1 and g[9]
stage 10. Each chip::

    G1 feedback = g1[2] ^ g1[9]
    G2 feedback = g2[1] ^ g2[2] ^ g2[5] ^ g2[7] ^ g2[8] ^ g2[9]
    g' = {g[8:0], feedback}
    chip = g1[9] ^ g2[t1-1] ^ g2[t2-1]

where (t1, t2) is the code phase selection of the PRN from IS-GPS-200, Table
3-Ia. Both registers are all ones at chip 0, so the register states at chip k
do not depend on the PRN. PRNs 1 to 37 are supported.

CM and CL codes come from one 27-bit linear feedback shift register in the
modular form of IS-GPS-200, section 3.2.1.4, with state s[26:0] and the
polynomial mask F from the ``LFSR_POLY`` register::

    chip = s[0]
    s'   = (s >> 1) ^ (s[0] ? F : 0)

With F = 0445112474 (octal) this is the CM and CL generator of IS-GPS-200.
Each code restarts from its reset state at the start of its period: the CM
generator after 10,230 CM chips and the CL generator after 767,250 CL chips.
The reset states (the PRN's initial states) are per channel and staged by the
host. Jumping a CL generator ahead by whole CM periods applies the 27 x 27
GF(2) matrix J from the ``JUMP_ROW`` registers, s' = J s, where row r of J
gives bit r of s'.

Staged code state
~~~~~~~~~~~~~~~~~

The staged code state is the generator state whose output is the chip at
position floor(P) at sample 256B:

- C/A: ``STG_CODE_A`` holds {g2, g1} for chip code_chip.
- L2: ``STG_CODE_A`` holds the CM state for CM chip floor(code_chip/2), and
  ``STG_CODE_B`` the CL state for CL chip 10230 code_period +
  floor(code_chip/2).

The arms behind the prompt of an L2 channel staged with code_chip 0, 1 or 2
start on the last chips of the previous period, whose states the correlator
forms with the jump matrix J. ``JUMP_ROW`` must therefore hold the matrix of
one CM period for ``LFSR_POLY`` from the commit of such a channel until its
first visit.

Aiding
~~~~~~

When aiding is enabled on L2 channel 20+i, its carrier uses the aiding terms
(q, r) computed from the L1 carrier rate R1 of channel i and the L1 IF rate
R1_IF from the ``L1_IF_RATE`` register::

    D1 = R1 - R1_IF                     (signed, 33 bits)
    q  = floor(60 D1 / 77)
    r  = 60 D1 - 77 q                   (0 to 76)

The aided phase then advances by exactly 60/77 of the L1 Doppler phase. The
terms change with the L1 rate at the same block as the L1 rate, and every
change is an update with an effective block. Turning aiding off at block E
folds q + r/77 into the L2 loop's frequency integrator at E, and turning it
on subtracts it, so the L2 rate does not step.

Latches
~~~~~~~

A measurement epoch at sample s latches, for every channel visited in that
round, the carrier phase (carr_int, carr_frac), the aiding remainder, the
prompt code phase (code_period, code_chip, code_frac), and the rates and
aiding terms in force for sample s. The latch is tagged with its kind, s and
the channel's generation. A snapshot start at s latches the same fields for
every L1 channel into the acquisition controller's snapshot latch store.

Snapshot latches are taken for L1 channels only. Several events may fall on
one sample, including the first sample of a block. Each follows the rules
above: a dump at s contains samples up to s-1, and a latch at s records the
state for sample s. Epoch and snapshot latches go to different units, and
their order on one sample is free.

Updates and effective blocks
----------------------------

The tracking loops change a channel's NCO rates, aiding terms and integration
length through updates. An update made from a dump in block d takes effect
from block d+1: every sample of block d+1 and later uses it. Updates of one
channel arrive in non-decreasing effective-block order. A one-time carrier
step (a half-cycle correction) or a change of the period count (bit
alignment) is applied once, to the state for the first sample 256E of its
effective block E, before that sample is used. The step, a signed 32-bit
value in 2^-32 cycle, is sign-extended and added to Phi, and the adjustment is
added to code_period modulo M. A latch or dump test at 256E therefore sees the
stepped state. Period adjustments are used in C/A mode and
by the CL handover's takeover in CL verify, and are zero otherwise.

Register access
---------------

Registers are 32 bits wide on a 16-bit byte address and must be accessed as
whole aligned words. A write whose byte strobe is not 1111 is refused with
SLVERR and changes nothing, in every range and for every kind of register,
write-one-to-clear bits and commands included. A read of an address that no
register occupies returns zero with SLVERR, and a write there is ignored with
SLVERR. A write of a value outside a field's legal range is answered with
SLVERR and leaves the register unchanged. A write to a read-only register is
refused with SLVERR and changes nothing, except that a write to
``CHAN_STATUS`` is answered OKAY. Values wider than 32 bits are written low
word first and take effect on the high-word write. Until the high-word write,
a read of ``STG_START_LO`` returns the value in effect, and a read of any other
low word returns the value written. Reading the low word of a wider counter
captures its high word for the next read. Reads and writes are served one at
a time in the order the AXI4-Lite port accepts them. When a write and a read
arrive in the same cycle, the write is served first.

Register map
------------

.. list-table:: Address ranges
   :header-rows: 1

   * - Range
     - Contents
   * - 0x0000 to 0x00FF
     - identification, interrupts, time base
   * - 0x0100 to 0x03FF
     - staging, commit, channel status, code generator settings
   * - 0x0400 to 0x05FF
     - sample port
   * - 0x0600 to 0x06FF
     - measurement
   * - 0x0700 to 0x07FF
     - DMA writer
   * - 0x0800 to 0x0FFF
     - tracking loops, lock and sync
   * - 0x1000 to 0x10FF
     - snapshot decimator
   * - 0x1100 to 0x16FF
     - acquisition controller
   * - 0x2000 to 0x29FF
     - measurement record view

The arithmetic of the tracking loops, the lock indicators and C/N0, and the
registers from 0x0800 to 0x0FFF are part of this specification and are given
in the documents "Tracking back end" and "Lock and sync"
of this manual. The lock unit scales the prompt by a shift per dump length,
set by ``LOCK_IQ_SHIFT`` (0x0A00) and ``LOCK_IQ_EXTRA`` (0x0A2C), and the
reset values apply one shift to every dump. The acquisition search, its records and the registers
from 0x1100 to 0x16FF are given in the document "Acquisition path". A CM
search reads ``LFSR_POLY`` and ``L1_IF_RATE`` and, when an L1 channel places
its window, the phase lock and bit sync flags of that channel's newest epoch
fields. Every
other address from 0x1000 to 0x1FFF answers SLVERR. The C header ``sw/include/hwk_regs.h`` names every register.

Identification, interrupts and time base
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Contents
   * - 0x0000
     - ``ID``
     - RO
     - 0x484B4731
     - block identifier
   * - 0x0010
     - ``IRQ_STATUS``
     - RW1C
     - 0
     - sticky interrupt causes
   * - 0x0014
     - ``IRQ_ENABLE``
     - RW
     - 0
     - one enable per cause
   * - 0x0020
     - ``SAMPLE_INDEX_LO``
     - RO
     - 0
     - sample index, low word; the read captures the high word
   * - 0x0024
     - ``SAMPLE_INDEX_HI``
     - RO
     - 0
     - high word captured by the last low-word read
   * - 0x0028
     - ``ROUND_LO``
     - RO
     - 0
     - newest round started, low word; the read captures the high word
   * - 0x002C
     - ``ROUND_HI``
     - RO
     - 0
     - high word captured by the last low-word read

A read of ``SAMPLE_INDEX_LO`` or ``ROUND_LO`` returns the value from two core
cycles before ``rvalid`` rises.

``irq_o`` is the OR of the causes that are both set and enabled. A cause is
set by its event and cleared by writing one to its bit. When a clearing write
and a new event of the same cause meet in one cycle, the cause stays set.

.. list-table:: Interrupt causes
   :header-rows: 1

   * - Bit
     - Cause
     - Set by
   * - 0
     - ``OVERRUN``
     - a channel halted by the ring-validity check
   * - 1
     - ``SAMPLE_LOSS``
     - samples lost to a sample-domain reset
   * - 2
     - ``FIFO_OVERFLOW``
     - a sample FIFO overflow
   * - 3
     - ``COMMIT_REFUSED``
     - a refused commit
   * - 4
     - ``EPOCH``
     - a complete set of measurement records
   * - 5
     - ``MEAS_DROP``
     - a measurement record dropped
   * - 6
     - ``ACQ_DROP``
     - an acquisition record dropped
   * - 7
     - ``MEAS_DMA_ERR``
     - an error response on the measurement ring
   * - 8
     - ``ACQ_DMA_ERR``
     - an error response on the acquisition ring
   * - 9
     - ``ACQ_DONE``
     - an acquisition search finished
   * - 10
     - ``SLIP``
     - a cycle-slip flag raised on any channel

Staging, commit and channel status
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Contents
   * - 0x0100
     - ``STG_MODE``
     - RW
     - [2:0] mode, [13:8] PRN (1 to 37), [20:16] integration length, [25:24]
       coefficient set, [28] aiding enable (L2 only), [29] hold (open
       loop: dumps are processed and reported, but the channel's own loops
       write no NCO update; aiding terms from the L1 channel still follow
       the L1 rate)
   * - 0x0104
     - ``STG_SPACING``
     - RW
     - [11:0] early spacing, [27:16] very early spacing, in 2^-10 chip, at
       most 2048 each
   * - 0x0108
     - ``STG_START_LO``
     - RW
     - start block B, bits 31:0
   * - 0x010C
     - ``STG_START_HI``
     - RW
     - start block B, bits 55:32
   * - 0x0110
     - ``STG_CARR_RATE``
     - RW
     - carrier rate R, signed
   * - 0x0114
     - ``STG_CARR_FRAC``
     - RW
     - carr_frac at sample 256B
   * - 0x0118
     - ``STG_CARR_INT``
     - RW
     - carr_int at sample 256B
   * - 0x011C
     - ``STG_CODE_RATE``
     - RW
     - code rate V, 2^27 to 2^29
   * - 0x0120
     - ``STG_CODE_FRAC``
     - RW
     - code_frac at sample 256B
   * - 0x0124
     - ``STG_CODE_CHIP``
     - RW
     - [14:0] code_chip (below L), [22:16] code_period (below M)
   * - 0x0128
     - ``STG_CODE_A``
     - RW
     - [26:0] C/A {g2, g1} in [19:0], or the CM generator state
   * - 0x012C
     - ``STG_CODE_B``
     - RW
     - [26:0] CL generator state
   * - 0x0130
     - ``STG_CM_RESET``
     - RW
     - [26:0] CM reset state of the PRN
   * - 0x0134
     - ``STG_CL_RESET``
     - RW
     - [26:0] CL reset state of the PRN
   * - 0x0140
     - ``STG_COMMIT``
     - WO
     - [5:0] channel; the write commits the staging area
   * - 0x0150
     - ``LFSR_POLY``
     - RW
     - [26:0] polynomial mask F, reset 0445112474 (octal)
   * - 0x0154
     - ``L1_IF_RATE``
     - RW
     - L1 IF carrier rate in 2^-32 cycle per sample, signed
   * - 0x0160
     - ``OVERRUN_LO``
     - RW1C
     - overrun flags of channels 0 to 31
   * - 0x0164
     - ``OVERRUN_HI``
     - RW1C
     - overrun flags of channels 32 to 39 in [7:0]
   * - 0x0180 to 0x01E8
     - ``JUMP_ROW[0..26]``
     - RW
     - [26:0] row r of the CL jump matrix J, at 0x0180 + 4r
   * - 0x0200 to 0x029C
     - ``CHAN_STATUS[0..39]``
     - RO
     - [2:0] mode in force, [3] halted, [4] commit pending, [15:8]
       generation, at 0x0200 + 4ch

Staging registers reset to zero, ``LFSR_POLY`` to the GPS polynomial and
``JUMP_ROW`` to zero. A staging field outside its range (a mode above 5, a
PRN of 0 or above 37, a spacing above 2048, a code_chip of 20460 or more, a
code_period of 75 or more) is refused with SLVERR when it is written.
``STG_START_HI`` above 2^24 - 1 is refused.

Clearing an overrun flag does not restart the channel. A new commit does.

Sample port registers
~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Contents
   * - 0x0400
     - ``SP_STATUS``
     - RW1C
     - 0
     - [0] FIFO overflow, [1] sample loss, both sticky
   * - 0x0404
     - ``HIST_WINDOW``
     - RW
     - 16368
     - samples per histogram window, 16 to 2^24
   * - 0x0408
     - ``HIST_CTRL``
     - RW
     - 0
     - [0] enable
   * - 0x040C
     - ``HIST_SEQ``
     - RO
     - 0
     - number of windows completed
   * - 0x0500 to 0x05FC
     - ``HIST_BIN``
     - RO
     - 0
     - bin counts of the last completed window

Histogram bin (band, component, code) is at 0x0500 + 4(32 band + 16 component
+ c + 8), where band is 0 for L1 and 1 for L2, component is 0 for I and 1 for
Q, and c is the code from -8 to 7. A window counts the samples from the first
sample after the enable or after the previous window, and its counts replace
the view in one step when it completes. Changing ``HIST_WINDOW`` takes effect
at the next window.

Snapshot registers
~~~~~~~~~~~~~~~~~~

The arithmetic of the snapshot and the rules for capture and release are
given in the document "Acquisition path", section "Snapshot".

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Contents
   * - 0x1000
     - ``SNAP_START_LO``
     - RW
     - 0
     - start block B, bits 31:0
   * - 0x1004
     - ``SNAP_START_HI``
     - RW
     - 0
     - [23:0] start block B, bits 55:32, [24] capture L1, [25] capture L2;
       the write is the capture command
   * - 0x1008
     - ``SNAP_SHIFT``
     - RW
     - 0
     - [3:0] L1 requantization shift, [11:8] L2 requantization shift
   * - 0x100C
     - ``SNAP_RELEASE``
     - WO
     -
     - any write is the release command; reads return zero
   * - 0x1010
     - ``SNAP_L1_IF_RATE``
     - RW
     - 0
     - L1 snapshot IF rate in 2^-32 cycle per sample, signed
   * - 0x1014
     - ``SNAP_L2_IF_RATE``
     - RW
     - 0
     - L2 snapshot IF rate in 2^-32 cycle per sample, signed
   * - 0x1018
     - ``SNAP_STATUS``
     - RO, RW1C
     - 0
     - [0] L1 valid, [1] L1 capturing, [2] L1 invalid, [4] L2 valid, [5] L2
       capturing, [6] L2 invalid (read only), [8] capture refused, [9]
       release refused (sticky, write one to clear)
   * - 0x1020
     - ``SNAP_L1_START_LO``
     - RO
     - 0
     - start sample index of the L1 snapshot, bits 31:0
   * - 0x1024
     - ``SNAP_L1_START_HI``
     - RO
     - 0
     - bits 63:32
   * - 0x1028
     - ``SNAP_L2_START_LO``
     - RO
     - 0
     - start sample index of the L2 snapshot, bits 31:0
   * - 0x102C
     - ``SNAP_L2_START_HI``
     - RO
     - 0
     - bits 63:32

The snapshot keeps its own IF rates rather than reading ``L1_IF_RATE`` and
``L2_IF_RATE``, because those belong to the scheduler and the back end.
Software normally writes the same values into both pairs. The rates and
shifts are copied into a band when its capture command is accepted, so
writing them during a capture does not change it. A band's start index reads
zero while the band is neither capturing nor valid.

A write of ``SNAP_START_HI`` with neither band selected, or with the capture
refused, is answered with SLVERR, sets ``SNAP_STATUS`` bit 8 and leaves the
register unchanged. A refused release sets bit 9. Writes to the read-only
registers are refused with SLVERR.

Resets
------

Each clock domain has its own asynchronous active-low reset, released
synchronously inside the block. The two resets may be released in either
order, and the sample clock may start after the core reset ends. The sample
reset then lasts two sample clocks once the clock runs. No port accepts a
transfer while the logic behind it is in reset: the AXI4-Lite ready signals
and the AXI4 master's valid signals are low during a core reset.

The core reset is released through a two-stage synchronizer and then through
one entry register at the input of every unit and layout part, so every unit
leaves reset on the same core clock edge. A unit's logic leaves reset one core
cycle after its own reset port rises. At the block's ports the release takes
the following core clock edges, counted from the first rising edge after
``rst_core_ni`` rises.

.. list-table::
   :header-rows: 1

   * - Edge
     - Event
   * - 2
     - the synchronized core reset rises at every unit's reset port
   * - 3
     - the logic of every unit leaves reset
   * - 4
     - ``s_axil_awready_o``, ``s_axil_wready_o`` and ``s_axil_arready_o`` rise
   * - 5
     - first edge on which an AXI4-Lite transfer can be accepted

The entry registers account for edge 3, so the first transfer is accepted one
core cycle later than behind the synchronizer alone. A host that raises
``s_axil_arvalid_i`` in the first cycle after the reset ends has its read
accepted on edge 5 (``make test``, run ``top/reset``).

A core reset alone returns every core register, context and ring pointer to
its reset state and restarts the sample index at zero. While it lasts, the
sample side discards samples and does not count this as overflow.

A sample reset alone stops the sample stream. The core keeps its state, and
when samples resume the sample index continues from where it stopped. The
sticky sample-loss flag is set in ``SP_STATUS``, the ``SAMPLE_LOSS`` cause is
raised, and every later measurement record carries the sample-loss flag until
the host clears ``SP_STATUS`` bit 1. The flag is set from the sample reset
itself, seen through a synchronizer in the core domain, at most four core
cycles after the reset asserts. A sample reset lasts at least two sample
clocks, so the flag, and the invalid mark of a capture that the reset hits,
can be read in the first core cycle after the reset ends.

A FIFO overflow, which can only happen if the core clock is too slow for the
sample clock, drops the sample pair, sets ``SP_STATUS`` bit 0 and raises
``FIFO_OVERFLOW``. It also sets the sample-loss flag, because the sample index
then no longer names the true instant, but raises only the ``FIFO_OVERFLOW``
cause.

Measurement
-----------

Epoch schedule
~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Contents
   * - 0x0600
     - ``EPOCH_PERIOD``
     - RW
     - 163680
     - epoch period in samples, 163,680 (100 Hz) to 16,368,000 (1 Hz)
   * - 0x0604
     - ``EPOCH_START_LO``
     - RW
     - 0
     - first epoch sample index, bits 31:0
   * - 0x0608
     - ``EPOCH_START_HI``
     - RW
     - 0
     - bits 63:32; the write re-bases the schedule
   * - 0x060C
     - ``EPOCH_CTRL``
     - RW
     - 0
     - [0] enable
   * - 0x0610
     - ``EPOCH_COUNT``
     - RO
     - 0
     - record sets completed since reset
   * - 0x0614
     - ``VIEW_SEQ``
     - RO
     - 0
     - epoch number of the set in the record view

While enabled, epochs fall at the samples START + k PERIOD. Setting the
enable while it is clear, or writing ``EPOCH_START_HI`` while enabled, makes
START the next epoch. Such a write is refused with SLVERR if the block of
START has already begun (floor(START/256) at or below the newest round
started). Writing the enable as one while it is set changes nothing.
``EPOCH_COUNT``, ``VIEW_SEQ`` and the record view are read only, and writes to
them are refused with SLVERR. A change of ``EPOCH_PERIOD`` takes effect after
the next epoch. Clearing the enable drops epochs that have not yet been
latched.

Records
~~~~~~~

At each epoch, every channel whose mode is not off in the epoch's round gets
one 64-byte record. Records of one epoch are delivered in ascending channel
order after the whole set is complete. A record is eight 64-bit words, word 0
at the lowest address, each little endian.

.. list-table::
   :header-rows: 1

   * - Word
     - Bits
     - Field
   * - 0
     - 63:0
     - epoch sample index s
   * - 1
     - 31:0
     - carr_frac at s
   * - 1
     - 63:32
     - carr_int at s
   * - 2
     - 31:0
     - code_frac at s
   * - 2
     - 46:32
     - code_chip at s
   * - 2
     - 54:48
     - code_period at s
   * - 2
     - 62:56
     - aiding remainder at s
   * - 3
     - 31:0
     - carrier rate R in force at s (the channel's own rate)
   * - 3
     - 63:32
     - code rate V in force at s
   * - 4
     - 31:0
     - prompt I of the newest dump at or before s (CM slot; CL slot in CL mode)
   * - 4
     - 63:32
     - prompt Q of the same dump
   * - 5
     - 31:0
     - aiding term q at s (the stored term, also while aiding is off)
   * - 5
     - 38:32
     - aiding term r (the stored term, also while aiding is off)
   * - 5
     - 39
     - aiding enabled
   * - 5
     - 44:40
     - integration length
   * - 5
     - 63:48
     - C/N0 in 2^-8 dB-Hz, unsigned
   * - 6
     - 5:0
     - channel
   * - 6
     - 10:8
     - mode
   * - 6
     - 23:16
     - generation
   * - 6
     - 24
     - valid (the channel was visited in the epoch's round)
   * - 6
     - 25
     - phase lock
   * - 6
     - 26
     - code lock
   * - 6
     - 27
     - bit sync
   * - 6
     - 28
     - slip since the previous record
   * - 6
     - 29
     - overrun
   * - 6
     - 30
     - sample loss
   * - 6
     - 33:32
     - lock state (0 none, 1 FLL, 2 PLL)
   * - 6
     - 38:36
     - CL handover state (``HO_STATUS`` [2:0]), zero for L1 channels
   * - 6
     - 39
     - CL handover pass
   * - 6
     - 46:40
     - CL handover hypothesis H
   * - 7
     - 31:0
     - epoch number (``EPOCH_COUNT`` of this set)

Unlisted bits are zero. The handover fields are those after the newest dump
of the channel processed before the epoch. The mode field shows the mode in
force at the epoch's sample, which is the installed mode as changed by the CL
handover's writes of every dump before that sample. ``CHAN_STATUS`` shows the
mode in force for the channel's next dump, which is the installed mode until
a handover write into the control context changes it. A record with valid
clear shows the mode in force when the epoch's round starts. The generation
of a record is the one in force when the epoch's round starts, and a latch or
back-end result of another generation is dropped, which leaves valid clear. A record with valid
clear has zero in words 1 to 5 and zero lock flags. A halted channel's record
has valid clear, and its overrun bit shows the channel's overrun flag, which
the host may already have cleared. The first set after a reset has epoch
number 1.

Record view
~~~~~~~~~~~

The newest complete set is also readable at 0x2000 + 64 ch + 4 k, word k of
the record of channel ch as 32-bit words (k = 0 is bits 31:0 of record word
0). The view is double buffered and switches to a new set in one step when
the set completes, and ``VIEW_SEQ`` then changes. A channel without a record
in the set reads as zero. A host that reads ``VIEW_SEQ`` before and after its
reads and sees the same value has read one set.

DMA writer
----------

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Contents
   * - 0x0700
     - ``MEAS_BASE_LO``
     - RW
     - 0
     - ring base, bits 31:0, 64-byte aligned
   * - 0x0704
     - ``MEAS_BASE_HI``
     - RW
     - 0
     - ring base, bits 39:32 in [7:0]
   * - 0x0708
     - ``MEAS_SIZE``
     - RW
     - 0
     - ring size in records, 2 to 65535
   * - 0x070C
     - ``MEAS_WR``
     - RO
     - 0
     - hardware write index
   * - 0x0710
     - ``MEAS_RD``
     - RW
     - 0
     - host read index, below ``MEAS_SIZE``
   * - 0x0714
     - ``MEAS_DROPS``
     - RO
     - 0
     - dropped records, saturating
   * - 0x0718
     - ``MEAS_CTRL``
     - RW
     - 0
     - [0] enable, [1] stopped by an error response or an unknown response
       ID (write one to clear, refused after an unknown ID), [2] write one
       to clear ``MEAS_DROPS``
   * - 0x0720 to 0x0738
     - ``ACQ_*``
     -
     -
     - the same registers for the acquisition ring

A ring's base and size can be written only while the ring is disabled, and
such a write while enabled is refused with SLVERR. The read index can be
written at any time with a value below the size. Enabling a ring sets the
write index to the read index, and enabling is refused with SLVERR when the
size is below 2 or the read index is not below the size. Disabling a ring
drops the records in its FIFO (counted), while bursts already issued complete
and move the write index. Record i of a ring is written to base
+ 64 i as one INCR burst of eight 64-bit beats with all strobes set, AXI ID 0
for the measurement ring and 1 for the acquisition ring, ``awcache`` 0011 and
``awprot`` 000. Because the base is 64-byte aligned, no burst crosses a 4 KB
boundary.

The ring is full when the write index plus one, modulo the size, equals the
read index, counting as written the records already in flight, so the host
never finds an unread record overwritten. Each ring has up to four bursts outstanding, and the responses of
one ID return in order. The write index advances by one on each OKAY response
in order. The first SLVERR or DECERR response stops the ring: the stopped bit
is set and the error cause raised, and later responses of that ring do not
advance the index. The record of the failed burst and of every burst after it
are lost and counted as dropped, and so are the records waiting in the ring's
FIFO. Clearing the stopped bit resumes the ring at its write index.

A response whose ID is neither 0 nor 1 stops both rings in the same way and
raises both error causes. The response cannot be matched to a burst, so the
rings then stay stopped until a core reset. A write of ``CTRL`` that clears
the stopped bit or enables a disabled ring is refused with SLVERR, while a
disable and a drop clear are accepted. The record of the burst that the
response answered is neither written nor counted as dropped.

A record that meets a full ring, a full record FIFO, a disabled ring or a
stopped ring is dropped, counted and raises ``MEAS_DROP`` or ``ACQ_DROP``.
Records are never held back toward the tracking engine. The measurement
record FIFO holds 64 records and the acquisition FIFO 8.

Order between the two rings is free. Within a ring, records are written in the
order they were produced.
