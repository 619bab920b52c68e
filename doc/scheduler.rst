Scheduler and context store
===========================

``hwk_sched_top`` runs the rounds, issues visits to the correlator, keeps the
control and dynamic contexts of all 40 channels, counts the dumps that are
still in the back end and installs committed configurations. It contains
five modules:

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``hwk_sched_top``
     - round sequence, prefetch, visit register, install sequence,
       per-channel flags and in-flight counts, config store
   * - ``hwk_sched_compare``
     - block comparisons (ring lag, next block written, epoch and snapshot
       hits)
   * - ``hwk_sched_start``
     - install-due scan, commit decision, start blocks, pending and
       install-due flags
   * - ``hwk_sched_ctx``
     - control context RAM (80 x 256), dynamic context RAM (160 x 256) and
       the job sequencer of each RAM port
   * - ``hwk_sched_regs``
     - staging area, ``LFSR_POLY``, ``L1_IF_RATE``, ``JUMP_ROW``, overrun
       flags, ``CHAN_STATUS`` read-out and the register bus response

Channel c occupies control words 2c and 2c+1 and dynamic words 4c to 4c+3.
Word k holds bits 256k to 256k+255 of the packed context. The config store
is an ``hwk_ram_sp`` of 40 entries that holds one committed staging image and
its start block per channel. The pending flag and the install-due flag of
each channel are kept in flops.

Rounds
------

The round sequence is one state machine. Between rounds it waits until block
``next_round`` is complete in the sample rings, no install is due, the
install-due scan is finished and no commit is being decided. It then copies
``next_round`` into ``round_o`` and increments ``next_round``.

``next_round`` is 56 bits wide and is incremented as two halves. The carry
into the upper 24 bits is registered one round ahead (set when the lower half
reads 0xFFFFFFFE at an advance), so both halves change on the same edge and
no comparison ever sees a half-updated block number.

Two settle cycles follow the advance. All block comparisons work on
registered operands and lag by up to three cycles, so nothing uses them until
they reflect the new round. The settle cycles also give the measurement unit
time to see the new ``round_o`` before its ``epoch_next`` is sampled. In the
third cycle the epoch decision is made. When the epoch block equals the round,
every visit of the round carries ``epoch_valid`` and the offset,
``epoch_take_o`` pulses once and a marker is due at the end of the round. The
snapshot start on ``snap_next_i`` is decided in the same cycle and in the same
way. When its block equals the round, every visit of an L1 channel in the
round carries ``snap_valid`` and the offset, and ``snap_take_o`` pulses once.
L2 visits and markers never carry the snapshot tag, and a snapshot adds no
marker. The set of channels to visit is loaded from the active mask (mode not
off and not halted).

A round is complete when every channel of the set has been visited or halted,
the marker (if due) has been accepted and every write-back of the round has
been written into the dynamic context RAM. Rounds run with no channel
enabled, in which case a round costs about 45 cycles, most of it the
install-due scan.

Visits
------

The prefetch engine picks the lowest channel in the set and handles it in
three steps:

1. It waits until the channel's in-flight count is zero and its previous
   write-back is in the RAM.
2. It checks the ring. If the block written by the sample port is more than
   126 blocks ahead of the round, the channel is halted, its overrun flag is
   set, ``irq_overrun_o`` pulses and the engine moves on.
3. It requests a prefetch job on both RAM ports. When both have finished,
   the visit register is loaded and ``visit_valid_o`` is raised.

The next prefetch starts as soon as the visit register is free, which is the
cycle after the correlator takes the visit. A prefetch takes about ten cycles
when no other job is queued, so it always completes while the previous visit
runs and the correlator sees no gap caused by the scheduler.

The ring is checked after the interlock wait rather than before it. A wait
for a back-end release can be long, and the check must describe the ring at
the moment the contexts are read.

The marker visit is loaded after the last channel visit of a round that holds
an epoch. Its ``chan`` is zero and its context fields are left from the
previous prefetch.

RAM port schedule
-----------------

Each RAM port runs one job at a time. A job is granted in an idle cycle, by
fixed priority, and then owns the port for its whole length. The cycle of the
grant is not used for an access.

.. list-table:: Control context port
   :header-rows: 1

   * - Priority
     - Job
     - Accesses
     - Cycles with grant
   * - 1
     - install write
     - 2 writes
     - 3
   * - 2
     - prefetch read
     - 2 reads
     - 4
   * - 3
     - back-end write
     - 2 writes (none if stale)
     - 3
   * - 4
     - back-end read
     - 2 reads
     - 4

.. list-table:: Dynamic context port
   :header-rows: 1

   * - Priority
     - Job
     - Accesses
     - Cycles with grant
   * - 1
     - install write
     - 4 writes
     - 5
   * - 2
     - prefetch read
     - 4 reads
     - 6
   * - 3
     - write-back
     - 4 writes (none if stale)
     - 5

A write-back and a back-end write are sampled into flops at the port, and a
transfer takes part in the priority from the cycle after its valid rises.
Its header (channel, generation, ``dumped`` or mode) is granted from these
flops, and each context word is taken from the held port into a word
register in the cycle before it is written. ``wb_ready_o`` and
``ctl_wr_ready_o`` are raised in the last write cycle of their job, so the
data is in the RAM at the transfer. The ready therefore comes three or more
cycles after the valid for a back-end write, and five or more for a
write-back. The generation of a write-back or a back-end write is compared
with the channel's current generation in the grant cycle, and a stale
transfer completes without writing. A back-end read request is taken into a
register whenever none is waiting there, so ``ctl_rd_ready_o`` comes
from a flop and never depends on the request. The waiting request takes part
in the priority from the next cycle on. The answer is registered as well, and
``ctl_rd_rsp_valid_o`` rises four cycles after the grant.

A prefetch needs at most one job per port per visit, and the back end can
queue at most one job at a time, so a prefetch waits for no more than one
job on each port.

Commit
------

A write of ``STG_COMMIT`` holds the register bus until the decision is made.
In the first cycle the start block is compared with ``round_o`` and
``next_round`` in 32-bit halves and the static checks (channel number, band,
integration length) are registered. In the second cycle the commit is
refused or accepted. An accepted commit writes the staging image and the
start block into the config store, sets the pending flag and sets the
install-due flag directly when the start block is ``next_round``. A refusal
answers with ``error`` and pulses ``irq_commit_refused_o``.

The compare cycle repeats while the install-due scan runs, and rounds do not
advance while a commit is in progress. Otherwise a commit could be checked
against one round and recorded against the next.

Install
-------

After every advance a scan walks the 40 channels, one per cycle, reads each
start block from the config store and sets the install-due flag of every
pending channel whose start block equals ``next_round``. The config store
port is otherwise idle during the scan, because commits wait for the scan to
finish and installs only start between rounds. Between rounds the install sequence takes the lowest due
channel and performs these steps:

1. Wait until ``be_idle_i`` was high in the previous cycle, the channel's
   count is zero, the count of channel 20+i is zero for an L1 channel i and
   no write-back is owed.
2. Read the config store entry.
3. Write both contexts in the install format, with ``gen`` one above the
   current generation. Then raise the generation, set the mode, clear the
   halt, the pending flag and the due flag.
4. Offer ``install_t`` from a register until the back end takes it.
   ``install_valid_o`` falls in the next cycle, and the sequence moves on one
   cycle later.
5. Wait for the back end's ``install_done_i`` pulse, which is sampled through
   a flop and kept in a finished flag until the next transfer clears it.

The aiding enable is cleared when an L1 channel is installed, because aiding
applies to L2 channels only. An install never overlaps a round, so no visit of
the channel is in flight while its contexts are rewritten.

In-flight counts
----------------

Each channel has a 3-bit signed count. A write-back with ``dumped`` set adds
one to its channel and, for an L1 channel i, to channel 20+i, in the cycle of
its transfer. A release is registered at the port and subtracts one in the
same way in the next cycle. An increment and a decrement of one channel in
the same cycle cancel.

The back end can finish a dump before the correlator writes back the visit
that produced it, so a release can arrive before the matching increment. The
count then reads -1 until the write-back arrives. This is safe because the
write-back of that visit is still owed, which blocks both the next prefetch of
the channel and any install.

Hazards
-------

.. list-table::
   :header-rows: 1

   * - Hazard
     - Handling
   * - prefetch of a channel whose write-back is still being written
     - per-channel owed flag, set when the visit register is loaded and
       cleared in the last write cycle of a current-generation write-back
   * - stale write-back clearing the owed flag of a newer visit
     - only a write-back with the current generation clears the flag
   * - back-end update after the prefetch read
     - prefetch waits for a zero count, and a release comes after the last
       control write of its dump
   * - release ahead of its write-back
     - signed count, see above
   * - commit decided across a round advance
     - rounds hold while a commit is decided, and commits hold while the scan
       runs
   * - config store read and commit write in one cycle
     - the install read waits for the commit decision cycle to pass
   * - block comparisons on stale operands
     - settle cycles after each advance, and the scan (41 cycles) runs before
       the next advance
   * - back end still busy with an install when the round starts
     - wait for the ``install_done_i`` pulse of that transfer, which comes
       exactly once per transfer and so cannot be stale however many
       registers the crossing has (assertion ``install_interlock_a``)
   * - stale ``be_idle_i`` at the start of an install
     - harmless, because the back end takes the offer only with
       ``install_ready_o`` high

The ring check and the round start use a sample index that is up to three
cycles old. A stale index is never ahead of the true one, so the round start
is at most three cycles late, and a visit may pass the ring check with a
block that became 127 blocks old in those cycles. The correlator reads the
ring only after it takes the visit, and the margin of two blocks covers this.

Register details
----------------

The register request is registered at the scheduler's port and decoded in
the next cycle, so every answer comes one cycle later than the decode alone
would give. ``CHAN_STATUS`` writes are ignored without an error, and
``STG_COMMIT`` reads as zero. A write with ``wstrb`` other than all ones is refused with
SLVERR. Reserved bits of a written word are ignored.

Verification
------------

``tb_sched`` drives the scheduler with a behavioural correlator, back end and
measurement unit, and checks it against a reference model of the channel
table and both contexts. The checks cover visit order, one visit per channel
per round, the active set of every round, the contents of every prefetched
context and back-end read, the install image and its timing, commit outcomes,
the in-flight interlock (no visit of a channel whose accepted dump is still
unreleased), epoch tags and markers, overrun flags and interrupts.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
   * - ``random``
     - random commits (refusals, pending duplicates, far-future start blocks,
       mode off), random correlator backpressure and visit length, dumps with
       early releases, stale write-backs and stale back-end writes, a sample
       index that runs up to 40 blocks ahead of the rounds
   * - ``reset``
     - as ``random``, with one core reset under traffic and a restart
   * - ``overrun``
     - jumps of exactly 126 and 127 blocks between rounds (no halt, then every
       active channel halted), overrun flags cleared and channels recommitted,
       then a jump of 300 blocks inside a round
