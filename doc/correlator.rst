Correlator engine
=================

The correlator engine ``hwk_corr_top`` runs one visit at a time, two samples
per clock. A visit is set up from its contexts while the previous visit is
still streaming, so a new stream can start on the cycle after the last beat of
the previous one. All per-channel state lives in the dynamic context between
visits, and nothing in the engine outlives a visit except the write-back and
the entries waiting in the output queues.

.. list-table:: Modules
   :header-rows: 1

   * - Module
     - Contents
   * - ``hwk_corr_top``
     - connections of the four parts below
   * - ``hwk_corr_front``
     - visit intake, setup, ring request, queue room, beat position
   * - ``hwk_corr_merge``
     - finish step, markers, output queues and their output registers
   * - ``hwk_corr_setup``
     - rates in force, one-time step, arm start positions, generator rebuild,
       snapshot request of L1 visits
   * - ``hwk_corr_nco``
     - beat position, carrier, aiding remainder and code NCOs, dump and latch
       timing
   * - ``hwk_corr_arm``
     - edge decision, chip index and code generators of one arm
   * - ``hwk_corr_datapath``
     - carrier table, rotation, code wipe-off, block partial sums
   * - ``hwk_corr_mult``
     - two-stage signed multiplier
   * - ``hwk_corr_carrier_table``
     - constant cos/sin table, written by ``rtl/gen/gen_carrier_table.py``
   * - ``hwk_corr_pkg``
     - internal types, code helpers, dynamic-context layout

Visit flow
----------

A visit is accepted when the setup stage is free, which is from the first
beat of the previous visit on, and when at least one entry of the back-end
queue is free. Setup takes six cycles, and 10 or 88 cycles
for the fresh L2 contexts described under "Arm start". The ring request for
the channel's band and block modulo 128 is then made, but only when the output
queues have room for everything the visit can produce (two entries, one dump
sum and one write-back, reserved at the request). The sample port holds at
most one request behind the running stream.

The front counts the free room of each queue. A request takes its room, a
marker takes one entry, and the merge hands room back one cycle after it
frees it (an output taken by the back end or the scheduler, or the room a
visit reserved but did not use). The count can therefore only be lower than
the true room. Dump sums are counted in the merge's sum FIFO of two only, and
a sum frees its room when it moves into the entry output register beside its
dump entry. That register holds a sum only with a dump entry, so while it
holds an epoch token or a marker it gives the sums no room. ``visit_ready_o`` and ``ring_req_valid_o`` are registered, and
each is formed from the next state of its conditions, so neither adds a cycle.
The front keeps its own count of waiting markers for ``visit_ready_o``, which
also falls one cycle after the merge queues a marker. Because the marker's
entry is taken when the marker is accepted, and ``visit_ready_o`` is
registered and cannot know whether the next visit is a marker, every visit
waits for one free entry. Otherwise a marker accepted while the back end
holds the queue full would take the count below zero, and the front would
then request streams for which the queue has no room. The wait costs nothing
while the queue has room, because a visit needs two free entries for its
ring request anyway.

The front takes ``lfsr_poly_i`` and ``jump_row_i`` through a register before
its setup stage, so a write of ``LFSR_POLY`` or ``JUMP_ROW`` reaches the setup
stage one cycle after it reaches the NCO stage. This matters only to a write
made while channels run, which already corrupts their codes.

The longer setups are hidden behind the stream of the previous visit. With
about two visits in three starting fresh on composite chip 0, 1 or 2, and no
gaps at the ports, a visit takes 130.3 cycles on average
(``corr/l2_restart_rate_s16``).

The beat counter marks beat 0 and beat 127 of each stream. Beats can have
gaps, and every register in the NCO stage advances only on a beat, except
for the setup load described next. The setup stage is released on beat 0.

Every NCO, arm and parameter register of the NCO stage loads the setup
parameters and state (2,160 bits) from the ports on the last beat of a visit
and on every cycle after it until the cycle before beat 0. The setup stage
holds its outputs from the cycle it finishes until beat 0, and beat 0 comes
at least one cycle after the ring request, so the registers hold the values
of beat 0 when it starts and the visit takes no extra cycle
(``setup_held_a``). The recurrences therefore run from the registers alone,
and the setup values pass through only the 2:1 multiplexer in front of each
register. The end-of-visit fields and the latches, which are formed after
the last beat, read a copy of the parameters taken on beat 0.

After beat 127 the NCO state for sample 256(b+1) and the block partial sums
reach the finish step, which adds the partial sums to the context
accumulators and pushes the write-back and the entries of the visit.

Markers are accepted like visits, into a queue of two. A marker takes the
number of visits still in flight when it arrives, counts them down as they
finish, and is queued as an entry once the last of them has queued its own
entries. Later visits run in the meantime. A waiting marker keeps one entry
free, so a later visit cannot queue ahead of it.

Pipeline
--------

Stage 0 is the NCO stage. The latency from a beat to its partial sums is nine
cycles.

.. list-table:: Sample pipeline
   :header-rows: 1

   * - Stage
     - Work
   * - 0
     - carrier phases of both samples, aiding carries, prompt code phase,
       arm edges and chip values, dump position, table index with the
       sample-index dither
   * - 1
     - table index and samples taken by the datapath
   * - 2
     - carrier table lookup, sample levels
   * - 3 to 5
     - rotation products (operands, partial products, sum)
   * - 6
     - rotated sample yI and yQ
   * - 7
     - code wipe-off per arm
   * - 8
     - lane sums per arm, slot and side of the dump
   * - 9
     - 24-bit block partial sums
   * - merge input
     - partial sums and end-of-visit fields registered by the merge
   * - finish
     - 32-bit context sums, write-back and entries

The finish step is one 32-bit add for each of the 20 accumulators, and the
carry of the carrier phase is folded into ``carr_int`` there. The merge
registers every input except ``wb_ready_i`` and ``be_ready_i`` before any
logic, so it runs one cycle behind its ports. The visit and ring request
handshakes are delayed with the partial sums, which keeps a marker's count
of the visits ahead of it the same.

NCO recurrences
---------------

The carrier phase is held as ``carr_frac`` and a lagging ``carr_int`` with a
registered carry. Each beat makes two 32-bit adds in parallel, ``carr_frac +
R_eff + c0`` for the second sample and ``carr_frac + 2 R_eff + c0 + c1`` for
the next beat, where the low bit of ``2 R_eff`` is free and carries c0, and c1
enters as the carry-in. The high word of ``2 R_eff`` is all sign bits, so the
integer half is one add of the sign word and the previous carry. ``R_eff =
R + q`` is formed in setup.

The aiding remainder runs one beat ahead of the phase, so the two carries of a
beat come from registers. Two chained 7-bit remainder steps are made per
cycle.

The prompt code phase uses two parallel adds, ``code_frac + V`` and
``code_frac + 2V``. Because V is at most 2^29, at most one chip edge falls in a
beat, and its position is given by the two carries. A code epoch between the
last sample of a block and the first sample of the next is carried in the
context (the epoch flag of ``code_gen``), so the dump at offset 0 uses the
wrap decided under the old rate.

Each arm keeps the distance to its next edge threshold, ``E = T(m+1) -
phi_a - 1``, and a step register ``P = T(m+2) - T(m+1) - 2V``. A beat forms
``E - V``, ``E - 2V`` and ``E + P`` in parallel. The signs of the first two
give an edge on the first or second sample, and the next distance is
selected from the last two. P depends only on the chip index, and it is
rebuilt from the index register one cycle after an edge. With V at most 2^29
the two beats after an edge cannot have another edge, so P is always current
when it is used (``step_current_a``). The generator step is formed for both
places an edge can take in the beat, and the signs only select between them,
so the distance subtract and the generator step are not in series.

The first-beat flag and the last beat together select the setup load of
every register in the arms and the NCO. The NCO stage forms the flag from
its own beat counter, and keeps it in one flop per arm, one for the NCO
state and one for the parameters besides the original, all loaded
identically, to limit the fan-out of each. The copies sit in the same module
as the selects they drive. An arm keeps its loaded step on beat 0 and
rebuilds it from the chip index on every other cycle. ``first_copies_a``
checks that the copies agree.

The copies and the two beat counters stay separate flops in synthesis. Each
copy's next state (``beat_i ? last_q : copy_q``) is also the load select of
the registers it drives, so yosys keeps the hold outside the flop and every
copy takes its own output at its input. The merge of identical cells compares
inputs and cannot join such flops. The beat counter of the NCO stage and the
front's own counter for the setup release and the ring request differ in the
same way, because each takes its own count. The always blocks of the flag,
the copies and both counters also carry a keep attribute, which holds the
flops apart if a later synthesis folds the hold into an enable. The attribute
must be placed on the process, where it lands on the flop cell, because yosys
does not look at it on a signal when it merges cells.

.. list-table:: Flops after synthesis, RTL of commit f3ebe94
   :header-rows: 1

   * - Run
     - Module
     - Keep attributes
     - Flops
   * - ``make synth UNIT=corr_nco``
     - ``hwk_corr_nco``
     - present
     - 5,307
   * - ``make flop-check``
     - ``hwk_corr_nco``
     - present
     - 5,307
   * - ``make flop-check KEEP=no``
     - ``hwk_corr_nco``
     - removed
     - 5,307
   * - ``make flop-check FLOP_TOP=hwk_corr_top``
     - ``hwk_corr_top``
     - present
     - 20,098
   * - ``make flop-check FLOP_TOP=hwk_corr_top KEEP=no``
     - ``hwk_corr_top``
     - removed
     - 20,098

In the netlist of ``make synth UNIT=corr_nco`` the flag (``first_q``),
``last_q``, ``beat_q[0]`` to ``beat_q[6]`` and ``g_first_copy[0].copy_q`` to
``g_first_copy[6].copy_q`` are separate flops, and each copy has its own input
net. ``make flop-check`` runs the flow's yosys steps up to ``dfflibmap``
without ABC, flattened as the flow does. In all four of its netlists the flag,
the seven copies and the NCO stage's counter are separate flops, and in
``hwk_corr_top`` so are the front's flag and counter. The whole block was
not synthesized for this check, and ``make synth UNIT=corr`` was not run
because of its size (105,944 cells in its last run). The whole block is
flattened by the same steps, so the same result is expected there but has not
been measured.

The same runs showed that the four parts' reset entry registers
(``hwk_rst_entry``), which have identical inputs, merged into one flop in the
flattened ``hwk_corr_top``, so one register drove all four reset trees. The
entry register now carries keep on its process, and
``make flop-check FLOP_TOP=hwk_corr_top`` gives 20,101 flops, one entry
register for each of the four parts. The whole block was not run with this
change.

Arm start
---------

Arms are not stored in the context. At every visit start the setup stage
computes each arm's chip from the prompt phase and the arm offset. With
``S = code_frac + o_a`` split into whole chips h and a fraction f, the arm's
chip is K + h + 1 when ``f + d(K+h+1)`` reaches 2^32, K + h - 1 when
``f + d(K+h)`` is negative, and K + h otherwise, and E follows from the
selected threshold. In CL search and CL verify the offsets are zero.

The generator states of the arms are stepped forward from a base position
three chips behind the prompt chip, along a chain of eight positions that
applies the period restarts of every code. Setup steps the first four
positions in its second cycle and the last four in its third, from the
registered fourth position, so that no more than four generator steps are in
series. The arms take the chain in the fourth cycle. The base is kept in the context
and advanced with the prompt chip during the visit.

A fresh context carries the state of chip K, and setup steps it back three
chips with the inverse step functions. This is exact inside a code period,
and on C/A also across the period start, because the Gold registers repeat
every 1023 chips. On L2 with K below 3 the base lies in the previous period,
where the CM generator restarts, and at period 0 the CL generator restarts
as well. For these contexts setup replaces the stepped-back states with the
states of the last chips of the previous period, which it forms with its own
instance of the code generator's jump unit and the ``JUMP_ROW`` matrix J:

.. list-table:: End states of a fresh L2 base
   :header-rows: 1

   * - State
     - Formed as
     - Extra setup cycles
   * - CM, CM chip 10229
     - J cm_reset, stepped back once
     - 4
   * - CL at period 0, CL chip 767,249
     - J^75 cl_reset, stepped back once
     - 78 more

With K = 0 the base is one CM and CL chip earlier, and the state is stepped
back once more. The CL state at other periods is exact by stepping back,
because the CL code does not restart there.

Dynamic context
---------------

``nco`` and ``acc`` hold the values defined for the write-back. ``code_gen``
has the layout below, and its unused bits are zero.

.. list-table:: ``code_gen`` layout
   :header-rows: 1

   * - Bits
     - Contents
   * - 26:0
     - base state A: {g2, g1} in [19:0] for C/A, CM state on L2
   * - 53:27
     - base state B: CL state on L2, zero for C/A
   * - 161:54
     - CL states of the search arms VE, E, L, VL (27 bits each, VE lowest)
   * - 162
     - code epoch at the first sample of the next block

The base is the generator position of chip K - 3, where K is the prompt chip.
Outside CL search and CL verify the search slots are written with the
prompt's CL state, so a later switch to CL search starts from a defined
value.

Dumps, entries and latches
--------------------------

Each sample of a beat carries a bit that says whether it lies after the dump
of the visit. The lane sums of stage 8 are split on this bit, so the partial
sums hold the part before the dump and the part after it, and a dump between
the two samples of a beat needs no special case. The dump sum is the context
sum plus the part before, and the write-back keeps the part after. The dump
entry carries the prompt's ``code_period`` at the dump sample.

The entries of a visit are queued in sample order, a dump before an epoch
token on the same sample.

Latches are captured in stage 0 at the beat of the latch sample. The integer
cycle count needs one more add, made in the cycle after the capture, and the
latch leaves one cycle later. When an epoch and a snapshot latch fall on the
same beat, the epoch latch leaves first. A snapshot request on an L2 visit is
ignored, because snapshot latches are taken for L1 channels only.

CL search
---------

A search arm runs at prompt timing. Its CL state is loaded on the sample of
the CM epoch whose ``code_period`` equals ``cl_load.period``. When the arm is
still on the last composite chip of the old period on that sample, the old
chip's value is held and the loaded state is kept through the arm's wrap,
so CL chip 0 of the new period comes from the loaded state. The dither moves
an edge by less than one sample at the lowest code rate, so the arm always
wraps within the beat of the load, and nothing of this is kept in the context
(``armed_within_beat_a``). Between loads the state steps on the arm's CL chip
edges and restarts from the CL reset state at the end of a CL period. CL
verify runs the same logic, and the back end loads only the VE arm.

The takeover load (``cl_take``) acts where a generator position moves from
the last composite chip of a period into period ``cl_load.period``. There
the CL state is replaced by ``cl_load.state[0]``. The replacement is made in
the base, in every arm and in the chain that setup builds from the base, so
a position that enters the period in the visit after the epoch is loaded as
well. In CL search and CL verify, a search arm's lane sample that lies after
the dump and still on the last composite chip of the period before
``cl_load.period`` is given the prompt's chip of the same lane. The arm flags
such a sample (``take_even_o``, ``take_odd_o``) and the NCO stage selects the
chip, so the selection adds one multiplexer ahead of the lane registers.

A period adjustment changes only the period of the base and of the prompt at
the start of the block. The CL states are kept, so the generators continue
the sequence they were on. When the prompt is on composite chips 0 to 2, the
base is still in the period before, and the chain that setup builds from it
crosses into the prompt's period with the restart rule of the adjusted
count. The interface specification states the resulting prompt sequence
("Accumulation").

Output queues
-------------

.. list-table::
   :header-rows: 1

   * - Queue
     - Size
     - Contents
   * - entries
     - 8
     - ``be_entry_t`` of dumps, epoch tokens and markers
   * - dump sums
     - 3
     - ``acc_t`` of each dump entry, popped with it
   * - write-backs
     - 2
     - ``writeback_t``

Each queue is a FIFO one entry smaller than its size and an output register,
so every output of the unit comes from a flop. The entry register takes the
dump sum of a dump entry from the sum FIFO as it loads the entry, and zero
sums for other entries. A write-back and the entries of a visit leave one
cycle later than they would from the FIFOs alone. These sizes let the next
ring request go out while the current stream runs, so only a back end or
scheduler that holds its ready low can delay a visit.

Layout parts
------------

The unit is laid out as four parts, each a module whose outputs all come from
flops, so the same port budgets hold for every part. The parts meet only at
registered, feed-forward points of the pipeline, and the one path back, the
queue room, is registered at both ends.

.. list-table::
   :header-rows: 1

   * - Part
     - Contents
     - Registered outputs
   * - ``hwk_corr_front``
     - intake, setup with its jump unit, ring request, queue room
     - ``visit_ready_o``, the ring request, setup parameters and state
   * - ``hwk_corr_nco``
     - every NCO and code recurrence, the five arms, dump and latch timing
     - lane samples and replicas, end-of-visit fields, latches
   * - ``hwk_corr_datapath``
     - carrier table, rotation, wipe-off, lane sums, block partial sums
     - partial sums
   * - ``hwk_corr_merge``
     - finish step, markers, entry, dump sum and write-back queues
     - entries with dump sums, write-backs, queue room

The front, the NCO stage and the merge each keep their own beat count or
visit count from the ports they share (``ring_valid_i``, the visit and ring
request handshakes), so no control flag crosses between parts.

``syn/registered_outputs.py`` elaborates a module and fails if any output bit
is driven by anything other than a flop. It is run on ``hwk_corr_top`` and on
each of the four parts.

Hazards
-------

.. list-table::
   :header-rows: 1

   * - Hazard
     - Handling
   * - next stream starts on the cycle after the last beat
     - the last beat loads every recurrence register from the setup stage
   * - setup overwritten before its first beat
     - next visit accepted only after beat 0 of the current one
   * - NCO registers load the setup one cycle before beat 0
     - setup finishes before the ring request, and beat 0 follows the
       request by at least one cycle
   * - partial sums of two visits meet in stage 9
     - beat 0 restarts the sums, and the merge input register captures them
       on the last beat
   * - back end or scheduler stalls
     - queue room reserved before the ring request, so the stream never waits
   * - marker overtakes entries, or a later visit overtakes a marker
     - marker counts down the visits ahead of it, and holds one entry free
   * - epoch on the last sample of a block
     - epoch flag in the context, dump decided in the next visit
   * - two edges of one arm within three beats
     - excluded by the code rate limit, checked by assertion

Assertions
----------

The handshakes of the ring request, write-back and entry ports are checked
for stable payloads, and every push into the output queues is checked for
room. A finishing visit must find no marker ready ahead of it. Over a visit the carrier phase must advance by exactly 256 R_eff plus
the aiding carries, the remainder must satisfy 77 carries + rho_end = rho_0 +
256 r, and the prompt code phase must advance by exactly 256 V. Each arm
checks that its distance stays positive and that its step register is current
whenever it is used.

Limits
------

The code rate must lie between 2^27 and 2^29, and ``period_adj`` must be
below M. A fresh L2 context whose prompt chip is 0, 1 or 2 needs ``JUMP_ROW``
to hold the matrix of one CM period for ``LFSR_POLY`` at its first visit.
