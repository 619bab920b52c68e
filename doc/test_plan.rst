Test plan
=========

Every bench is self-checking and takes its seed from ``+seed=N``. Expected
values come from the transaction-level reference model in ``dv/env`` (the
channel model ``hwk_model_pkg``, the back-end model ``hwk_model_be_pkg``, the
FFT engine model ``hwk_model_fft_pkg`` and the snapshot and search model
``hwk_model_acq_pkg``),
from a per-sample model written in the bench from the specification, or from
exact integer arithmetic in the bench. Every run has a cycle watchdog, runs
from random initial state (``+verilator+rand+reset+2``) with assertions on,
and passes only when it prints ``TEST PASSED`` and exits with zero. The CI
runs are listed in ``dv/tests/ci/*.list`` and the long runs in
``dv/tests/accept/*.list``.

``tb_top``, ``tb_l2_handover``, ``tb_acq_track`` and the closed-loop benches
share one harness (``dv/top/hwk_top_harness.svh``) with the DUT, the AXI
memory, the monitors, the model feed and the end of run. The closed-loop
benches, ``tb_l2_handover`` and ``tb_acq_track`` add the back-end model behind
the channel models, and the closed-loop benches share the helpers in
``dv/top/loops_common.svh``. Each of them compiles only its own tests
(``tb_loops`` the CI runs, ``tb_loops_l1`` and ``tb_loops_l2`` the L1 and L2
acceptance runs), because Verilator inlines every test task into one
coroutine and gcc takes many minutes on a coroutine that holds all of them.

Benches
-------

.. list-table::
   :header-rows: 1
   :widths: 15 20 65

   * - Bench
     - Device under test
     - What it checks
   * - ``tb_top``
     - ``hwk_top``
     - Registers and SLVERR cases, a C/A channel started at a chosen block in
       open loop against the channel model (dumps, tokens and latches bit for
       bit), the phase-sum invariant with one and two channels at a fast
       sample clock, a code epoch, bit edge and measurement epoch on one
       sample at a block boundary, Doppler crossing zero, engine time with 40
       channels at the true clock ratio, a round in which all 40 channels
       dump, with epoch tokens, a marker and aiding writes, inside the round
       budget at the true clock ratio, overrun with too many channels, a
       commit for a future block on a tracking channel with late and double
       commits refused, records in a host ring through an AXI slave with
       backpressure and error responses, a full ring, resets of each domain
       in mid-traffic with an access in the first cycle after each, and FIFO
       overflow
   * - ``tb_top`` (``acq_*`` runs)
     - ``hwk_top``
     - An L1 capture of satellites at known code phase and Doppler, a search
       whose records in the acquisition ring and in ``ACQ_RESULT`` match the
       model bit for bit, the true cell at 40 dB-Hz, a faded millisecond that
       changes the frame exponents, a measurement epoch on the snapshot start
       sample, the refusals of the request, start, capture and release, a
       sample reset during a capture and the first access after each reset
   * - ``tb_acq_track``
     - ``hwk_top``
     - Acquisition runs against the channel, back-end and search models
       together. A PRN found by a cold-start search is staged on an L1
       channel at the winning lag and bin and must pull in, lock and reach
       bit sync. The snapshot latch store is read through ``ACQ_LATCH`` and
       compared with the increment sum of the staged channels, with the
       model's epoch latch and with the measurement record of the same
       sample. CM searches place their window from the host or from a
       bit-synchronized L1 channel, and sources that cannot place a window
       give error records.
   * - ``tb_loops``
     - ``hwk_top``
     - Closed-loop C/A tracking against the channel and back-end models,
       pull-in, lock, bit synchronization and the slip flag on a phase step,
       and an epoch early in a block with a dump later in the same block (DR3)
   * - ``tb_loops_l1``
     - ``hwk_top``
     - The L1 acceptance figures in closed loop: steady-state carrier and
       code error, code bias across sub-sample delays and C/N0 error
   * - ``tb_loops_l2``
     - ``hwk_top``
     - Aided CM pull-in and lock with the 60/77 split checked at every epoch,
       aiding turned off and on and the L1 channel reassigned under a
       running L2 channel (DR7), the L2 code bias on CM and CL with whole and
       fractional-sample arm spacings (SR1), a noise-free dual-frequency run
       with an ionospheric term, and the scintillation run
   * - ``tb_l2_handover``
     - ``hwk_top``
     - CM pull-in of one unaided L2 channel, the CL handover and CL tracking
       against the channel and back-end models. Every dump, write-back,
       latch and record is compared bit for bit, ``HO_STATUS`` and
       ``CHAN_STATUS`` are read once per CM period, and the verified class
       and the replica's CL period are checked against the signal. The
       ``trials`` runs drive the two models alone with the signal generator.
       See "Handover runs".
   * - ``tb_corr``
     - ``hwk_corr_top``
     - Random visits of several channels on both bands against the channel
       model, dumps at every offset, the context sums of every write-back,
       coincident events, pending and current updates, one-time steps, aiding
       wraps, CL search and verify loads, backpressure, ring gaps and resets.
       Directed L2 runs start channels on composite chips 0, 1 and 2 in CL
       period 0 and in other periods (``l2_restart_s12``), and measure the
       visit time when most visits are such starts
       (``l2_restart_rate_s16``). Takeover loads with random states are made
       in the CM and CL modes, some into period 0 (``l2_take_s13``). A
       takeover from CL verify, with all four search arms loaded in the
       period before, switches to CL at the block after the takeover epoch
       as the handover does (``l2_take_verify_s17``). The same takeover
       follows a period adjustment in the block after the epoch before it,
       so the prompt's CL sums between the adjustment and the first CL dump
       come from the sequence that the adjustment leaves behind
       (``l2_take_adjust_s18``, with adjustments into and out of period 0
       and with the prompt on composite chips 0 to 2). The CL rollover is
       crossed after a start late in period 74 (``l2_rollover_start_s14``)
       and one CM period after a takeover into period 74
       (``l2_rollover_take_s15``). The states of each CL period in these two
       runs come from the code generator's jump unit with the bench's jump
       matrix and are checked against the model's own generator.
   * - ``tb_corr_smoke``
     - ``hwk_corr_top``
     - Directed dumps at offsets 0, 1, 254 and 255, constant input, back-to-back
       visits and their idle cycles
   * - ``tb_sched``
     - ``hwk_sched_top``
     - Visit order, the interlock, commits and installs with refusals, ring
       overrun, epoch and snapshot tags of every visit
   * - ``tb_be_model``
     - ``hwk_be_top``
     - Every control write, lock input and output, and epoch field against
       the back-end model, and with ``+held_l2`` the aiding writes into held
       L2 channels installed before and after their L1 channel, through L1
       reinstalls, L1 off and L1 on again
   * - ``tb_be_smoke``, ``tb_be_lock``
     - ``hwk_be_top``
     - Loop arithmetic, installs with aiding on and off, hold, stale entries,
       dump bursts against a fast and a slow scheduler port, and reset. With
       ``+ho_mode`` the stand-in lock unit moves L2 channels from CM to CL
       search at their third dump, and every control write and epoch field
       is checked for the mode in force
   * - ``tb_disc_cordic``, ``tb_disc_quot``, ``tb_loop_aid``
     - CORDIC, divider, 60/77 split
     - Bit-exact against the document's arithmetic and error bounds against
       real-number functions
   * - ``tb_lock``
     - ``hwk_lock_top``
     - Lock indicators, C/N0 against an independent computation, bit sync
       bins, slips
   * - ``tb_handover``
     - ``hwk_lock_handover``
     - Every control-context change and status of the CL handover against a
       bench model of its rules, with the CL states formed by the bench's own
       GF(2) products from the jump rows (checked once against 10230 LFSR
       steps). Synthetic CM and CL prompt sums with a planted CL phase check
       the hypothesis schedule and its cover of all 75 phases, the takeover
       state and period adjustment, planted phases 0, 54, 55 and 74 across
       the rollover, verification over 1, 3, 4 and 15 periods, a wrong search
       peak that fails verification and the second pass, handover failed,
       loss of lock, the half-cycle step, disabled, held and CL-installed
       channels, and interleaved L1 and L2 dumps
   * - ``tb_sp``
     - ``hwk_sp_top``
     - Ring contents and streams at clock ratios from 4 upward, overflow,
       histograms, each reset alone, no pair captured after a sample reset
       asserts reaching a ring, and the sample-loss flag set within four core
       cycles of a sample reset and read in the first cycle after it
   * - ``tb_snap``
     - ``hwk_snap_top``
     - Every stored word of a 20 ms capture of both bands bit for bit against
       a per-sample model of the snapshot arithmetic, the start sample and
       its take by the scheduler, refusals (capture while held or while a
       search is busy, release while a search is busy, a begun start block,
       no band), release with nothing held, sample loss during a capture, a
       core reset during a capture and an access in the first cycle after
       each reset
   * - ``tb_code``
     - code generators
     - First chips of PRN 1 to 37, CM and CL initial and end states, CL
       rollover by jump-ahead (IS-GPS-200, Tables 3-Ia, 3-IIa and 3-IIb)
   * - ``tb_regs``
     - ``hwk_regs_top``
     - AXI4-Lite timing, decode, SLVERR, interrupt status races
   * - ``tb_meas``, ``tb_dma``
     - ``hwk_meas_top``, ``hwk_dma_top``
     - Record sets and the view, epoch scheduling and refusals, snapshot
       latches on the epoch sample left out of records, ring pointers, full
       ring and FIFO, error responses, reset under traffic
   * - ``tb_epoch``
     - ``hwk_sched_top`` and ``hwk_meas_epoch``
     - ``EPOCH_START_HI`` rebases to the next block with the decision swept
       across the cycle in which that block's round starts. An accepted
       epoch must be taken, and a refusal needs the block to have begun.
   * - ``tb_fft``
     - ``hwk_fft_top``
     - Every output word, block exponent and saturation flag against the
       bit-accurate model ``hwk_model_fft_pkg`` for random frames, levels,
       directions, schedules and idle gaps, with directions alternating
       back to back. The latency of every frame, and ``out_valid_o`` and
       ``out_first_o`` on every cycle against the input 2048 cycles
       earlier. Peaks either side of a power of two, the exponent limits,
       clipping and clean schedules, clipping in the stage 2 multipliers of
       lanes 0 and 1 alone and of lanes 2 and 3 alone, and resets in
       mid-frame. EVM against NumPy spectra at three levels (see the FFT
       specification, section "Reset schedules"), and the search for the
       reset schedules
   * - ``tb_acq_smoke``, ``tb_acq_engine``
     - ``hwk_acq_top`` with a bench FFT model or with ``hwk_fft_top``
     - A reduced search (three PRNs, five bins, 3 ms) on a synthetic snapshot
       with one satellite, every record field against a model of the search
       written in the bench, the peak on the right lag and bin, the result
       view and the done interrupt. Refusals of illegal fields, writes while
       busy, starts without a valid snapshot, with no PRN or with CM, a core
       reset during a search, and a one-bin, 1 ms search after it. A faint
       first millisecond followed by two loud ones drives the accumulation
       into saturation. The snapshot latch store is read during a stream of
       latches and after a release, and it ignores latches outside a capture
       or of another start. The full 32-PRN, 21-bin, 10 ms search against the cycle
       budget is the long run ``acq_smoke/budget``. ``cm_host`` runs a CM
       search of three bins and four segments over a 64-lag window from the
       registers on an L2 snapshot with CL chips in the odd slots, checks
       every record field against a CM model of the search written in the
       bench and the peak on the true code position and bin, and covers the
       CM register limits and start rules. ``cm_l1`` runs an L1 search and
       then CM searches on the same snapshot with the window and Doppler
       centre from an L1 latch, each of the three source statuses, a
       positive and a negative L1 Doppler, and the search itself bit exact
       against the model.

Cases not yet covered
---------------------

The following cases are planned and have no test because the logic they
need is not built. They are also in the README's known-issues list.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Case
     - Test to write
   * - Aiding mid-track
     - Aiding switched on and off and the L1 channel reassigned, with the
       60/77 invariant checked on every sample.

Handover runs
-------------

``tb_l2_handover`` stages one L2 channel on the signal with a carrier error
of 0.5 Hz, a code error of 0.1 chip and a period count that differs from the
signal's CL period by a random number of CM periods. The loops are the L2
sets of ``tb_loops``, the lock unit declares PLL after 3 dumps in phase lock
and closes a C/N0 window every 4 dumps, and the handover is enabled from the
start with the reset ``HO_THR``. ``JUMP_ROW`` holds J = A^10230, which the
bench forms by stepping each unit vector through 10230 LFSR steps.

When pass 0 starts, the bench moves the generator's CL code by whole CM
periods so that the true class at E0 is the one the run asks for (``+class``,
else random). CM tracking does not use the CL chips, and nothing before E0
depends on them. A planted run (``+plant``) also blanks the CL code over the
search period that tests the true class, so a wrong class wins pass 0 and
must fail verification before pass 1 finds the true class. A run passes when
the scoreboard, the records and the status reads match the model, the
verified class is the true class, the CL prompt after the half-cycle step
has a positive in-phase sum and a phase error below 1/16 cycle, and the
replica's composite code position at the newest epoch latch is within 0.5
chip of the signal's, taken modulo the whole CL code.

CL-slot sums of a search arm that the specification leaves undefined (an arm
not loaded at the epoch that began its sums, and the three arms not loaded in
CL verify) are not compared. The model marks them per dump and per
write-back.

The ``trials`` runs repeat the handover on the two models alone, one seed per
trial, with ``HO_CTRL`` at its reset value (V = 4). A trial counts as found
when the channel reaches CL tracking within two passes with the true class,
and as wrong when it reaches CL tracking with another class. Because the
top-level runs match the model bit for bit, the trials measure the
acceptance figure without simulating the design.

.. list-table::
   :header-rows: 1
   :widths: 26 10 40 24

   * - Run
     - List
     - Stimulus
     - Result
   * - ``trials_45db_s100``
     - CI
     - one model-only trial at 45 dB-Hz
     - class 63 verified in pass 0 after 35 dumps (26 to 34 s of CPU)
   * - ``trials_38db_s200``
     - accept
     - 20 model-only trials at 38 dB-Hz, V = 4
     - 20 of 20 found, 2 of them in pass 1, no wrong class verified (12.5
       minutes of CPU)
   * - ``handover_s1``
     - accept
     - 50 dB-Hz, V = 2, true class 7
     - passes, class 7 in pass 0, CL code within 0.035 chip (31 minutes
       of CPU)
   * - ``handover_class74_s2``
     - accept
     - 50 dB-Hz, V = 2, true class 74, two core cycles per sample
     - passes, class 74 in pass 0, takeover into period 22, CL code within
       0.056 chip (18 minutes of CPU)
   * - ``handover_planted_s3``
     - accept
     - 50 dB-Hz, V = 2, CL code blanked over the true class's search
       period, two core cycles per sample
     - passes, wrong class 30 won pass 0 (true class 40) and failed its
       first verification period, pass 1 verified class 62, the true class
       at its E0, CL code within 0.096 chip (29 minutes of CPU)
   * - ``handover_38db_s4``
     - accept
     - 38 dB-Hz, V = 4, two core cycles per sample
     - true class 9 won pass 0 and failed verification, pass 1 verified
       the true class 34, CL code within 0.0002 chip, bit exact. Fails
       only the bench's check that a run without a planted class ends in
       pass 0 (36 minutes of CPU)

Handover runs
-------------

The first top-level runs differed from the model in three places. The
record and ``CHAN_STATUS`` showed the installed mode instead of the mode in
force, the record packed its handover fields out of order, and the prompt's
CL-slot sums after the takeover's period adjustment followed the prompt's
own generator instead of the period count. The first two were RTL faults
and were fixed. The third is the specified behaviour (interface
specification, "Accumulation"), and the model now follows it. In
``handover_class74_s2`` one sample of the prompt's dithered lag after T
fell on the last chip of period 21 and entered the first CL dump, whose
prompt then differed by that sample in the dump and in the two records
that carry it. ``corr/l2_take_adjust_s18`` reproduces that sequence in the
correlator bench.

A run at 1.5 core cycles per sample stopped receiving dumps of its L2
channel early, most likely by overrun, which was not examined, so the runs
use two or three.

Design trials
-------------

The ``design_trials`` runs of ``tb_l2_handover`` hand over several
satellites at once through the top, so that one simulation holds several
trials of the acceptance figure. Each satellite has a C/A signal and an L2C
signal of the same PRN at the same C/N0, with the L2 Doppler exactly 60/77 of
the L1 Doppler and the CL code moved by a whole number of CM periods drawn
from the seed, which sets the satellite's true class. For pair i, L1 channel
i + 1 is staged on the C/A signal with a carrier error of up to 2 Hz and a
code error of up to 0.05 chip. Channel 21 + i is staged in CM mode with
aiding from it, a carrier error of up to 2 Hz, a code error of up to 0.1 chip
and a random period count, as in the single handover. The held channel 0
finds sample index 0. The L1 channels use the coefficient sets 0 and 1 of
``tb_loops``, and the L2 sets, lock settings, ``HO_THR`` and ``JUMP_ROW`` are
those of the single handover, with V = 4.

A visit takes 128 core cycles, so n pairs run at 0.55 (2n + 1) core cycles
per sample, but at two or more. That leaves every channel and the guide 10%
spare. A trial ends when its L2 channel has made two CL dumps, has failed
both passes, or has made 100 dumps (``+dumps``), the bound of the
model-only trials, and the run ends when every trial has ended. Every dump, write-back and latch of every channel, every
record of the L1 and L2 channels, and ``HO_STATUS`` and ``CHAN_STATUS`` of
every L2 channel half a CM period after each of its dumps are compared with
the model as in the single handover, and the prompt CL sums up to the
takeover load are judged.

Each trial is judged against the generator. A search starts at its
reference epoch, the first dump in CL search mode after a dump in another
mode, and a loss of lock starts the same pass again, so the verified pass is
judged from the last search start. The true class is the signal's CL period
count there. A trial is found when its
channel reaches the takeover or CL tracking with that class, and it then
passes the CL checks of the single handover. A wrong class that reaches the
takeover is an error. A run fails when fewer than 90% of its trials are
found (``+min_found`` sets the count).

The harness installs every channel whose start block is b in the model
before any channel's visit of block b, as the design installs them between
rounds. An aided L2 channel installed in the block of its L1 channel's first
dump therefore takes its aiding terms from the staged L1 rate, not from the
rate that dump writes for the next block.

Simulation cost
~~~~~~~~~~~~~~~

Most of the CPU time goes into core cycles, and the clock ratio must grow
with the number of channels, so a trial costs less CPU in a larger run only
until the per-cycle cost dominates. Three short runs at 38 dB-Hz, stopped
after the first dump of every L2 channel (``+dumps=1 +min_found=0``,
seed 300), gave the figures below on a loaded machine. The samples are those
at the last trial's end.

.. list-table::
   :header-rows: 1

   * - Pairs
     - Channels with the guide
     - Core cycles per sample
     - Signal
     - CPU
     - CPU per ms of signal
     - CPU per ms and trial
   * - 1
     - 3
     - 2.00
     - 11.7 ms
     - 22 s
     - 1.9 s
     - 1.9 s
   * - 5
     - 11
     - 6.05
     - 17.9 ms
     - 98 s
     - 5.5 s
     - 1.1 s
   * - 10
     - 21
     - 11.55
     - 19.4 ms
     - 171 s
     - 8.8 s
     - 0.9 s

A run lasts until its slowest trial ends. A trial that verifies in pass 0
needs 20 search dumps, one untested dump, V verification dumps, the
takeover and two CL dumps after its pull-in, and a trial that needs pass 1
needs about 26 more. In the two runs made so far the first trial ended after
about 0.91 s of signal (45 dumps) and the other eight had not ended after
about 1.05 s, so the pull-in to PLL and code lock at 38 dB-Hz, and in one
trial a loss of lock during the search, take more than the ten dumps
assumed when the runs were planned. The split of the 20 trials into four runs of five pairs
(``design_trials_38db_s410`` to ``s413``) was chosen with that assumption,
because a larger run costs less CPU per trial and millisecond but waits
longer for its slowest trial. With longer pull-in a run of five pairs takes
about 5.5 s of CPU per ms of signal for 1 to 2 s, so up to 11,000 CPU-s,
which is above the 7,200 s that ``make accept`` allows a run. The split has
not been measured again.

.. list-table::
   :header-rows: 1
   :widths: 26 10 34 30

   * - Run
     - List
     - Stimulus
     - Result
   * - ``design_trials_start_s300``
     - CI
     - two pairs at 50 dB-Hz, stopped at the first dump of every L2 channel
       (``+dumps=1 +min_found=0``)
     - passes (40 s of CPU), no handover reached
   * - ``design_trials_38db_s410``
     - accept
     - five pairs at 38 dB-Hz
     - stopped after 5,840 CPU-s with one trial ended: class 34 verified in
       pass 0 (true class 34) after about 0.91 s of signal, and no difference
       from the model
   * - ``design_trials_38db_s411``
     - accept
     - five pairs at 38 dB-Hz
     - stopped after 5,760 CPU-s with one trial ended (pair 3): pass 0 was
       started again after a loss of lock, and class 42 was verified (true
       class 42 at the second search start). From the dump at T (block
       67378) on, the write-backs of its L2 channel differ from the model in
       the prompt's CL-slot sum (see below). Listed in the known issues.
   * - ``design_trials_38db_s412``, ``s413``
     - accept
     - five pairs at 38 dB-Hz
     - not run

A CI run that reaches the first search result needs about 0.5 s of signal,
which is over 1,000 CPU-s with two pairs, so the CI run stops at the first
dump. It covers the staging of several pairs, the aiding, and the comparison
of every channel with the model, and no part of the handover. The runs
``s410`` and ``s411`` were made with the bench as it was before a trial was
judged from its last search start and bounded at 100 dumps. The first
change turns the judgement of pair 3 in ``s411`` from class 42 against
22 (the true class at the first search start) into class 42 against 42.

.. list-table::
   :header-rows: 1
   :widths: 34 33 33

   * - Stimulus
     - Expected
     - Seen
   * - ``design_trials_38db_s411``, pair 3 (channel 24), class 42 verified
       in pass 0, takeover into period t = 67 at T (sample 17,248,896,
       block 67378)
     - write-back of block 67378 with the prompt's CL-slot sum
       (-4179, -8319), the VE arm's sum, as the takeover load from S_t
       gives it
     - (-5003, -7319), the sum of the three unloaded arms. Every other field
       matches, and the write-backs of blocks 67379 to 67389 differ in the
       same sum. Not analysed.

Acquisition runs
----------------

Every ``acq_*`` run captures 20 ms of L1 at the lowest clock ratio the
sample port allows (four core cycles per sample), so a capture alone takes
about 1.31 million core cycles. The CI runs take 60 to 80 s of CPU each,
above the usual CI budget, because the capture cannot be shortened.
Sample index 0 is found by matching the pairs on the sample port's stream
output against the front-end history. The model decimates that history and
searches the result, and every ring record is compared as eight 64-bit
words. The true cell is the bin nearest the Doppler and a lag within two
samples of the code delay computed from the signal generator.

.. list-table::
   :header-rows: 1
   :widths: 18 10 52 20

   * - Run
     - List
     - Search
     - Search cycles
   * - ``acq_search``
     - CI
     - PRN 3, 7, 11, 12 and 22 (7 and 12 absent), 5 bins of 500 Hz, 10 ms,
       k_p = 7
     - 268,333
   * - ``acq_fade_epoch``
     - CI
     - PRN 3 at 75 dB-Hz faded by 40 dB in its second millisecond (total
       exponents 20 to 22), 5 bins, 3 ms, an epoch on the start sample
     - 20,057
   * - ``acq_rules``
     - CI
     - PRN 5, 3 bins, 2 ms, with the refusals around it
     -
   * - ``acq_resets``
     - CI
     - no search
     -
   * - ``acq_full``
     - accept
     - 32 PRNs, 21 bins, 10 ms, checked against the budget of 8,000,000
       (about 7 minutes of CPU)
     - 6,961,214

The stored code spectrum is modelled as Re X_c + j·sat16(-Im X_c), the
conjugate defined in the section "Code spectrum" of the acquisition
document.

Closed-loop acquisition runs
----------------------------

The ``tb_acq_track`` runs capture and search as the ``acq_*`` runs of
``tb_top`` do, and compare every dump, write-back, epoch latch and measurement
record with the channel and back-end models while channels run. Records of
the acquisition ring are compared with ``hwk_model_acq_pkg`` as eight 64-bit
words.

In the handover runs a search of 9 bins of 250 Hz and 4 ms covers the
present PRN and one absent PRN. An L1 channel is then staged 8 blocks ahead
at the bin's carrier rate and code Doppler. Its code phase is the lag L of
the record taken as -L·1023/2048 chip at the centre of snapshot output 0 and
carried forward to the start block. The channel must reach PLL, code lock
and bit sync within 2700 blocks and end within 5 Hz and 0.05 chip of the
signal, with its bit edge within half a chip of the data edge. Tracking
costs about 50 ms of CPU per block, and an 800-block run was still in FLL at
its last record, so the handover runs are in ``make accept``.

In the latch runs, held L1 channels and one L2 channel are started, and the
capture start and the first 100 Hz epoch fall on one sample (or on two
samples of one block). Every ``ACQ_LATCH`` entry is read after the first
epoch set. A held entry must equal the increment sum of its staged
configuration and, on a shared sample, the model's epoch latch and the
measurement record field by field. An entry that is not held must read zero.
The entries are read again after the second epoch, which falls during the
capture, and after the release, which must clear every held mark.

The CM runs capture both bands. Their L2 satellite carries CM and CL chips
from random generator states, and the model (``hwk_model_acq_cm``) follows
the CM search of the acquisition document on the model's L2 snapshot. The
peak's code position D(L_b) must lie within two samples of the position
that the signal generator gives for snapshot output 0. In the checks run an
L1 search of the same snapshot comes first, a CM search with a host window
of 128 positions follows, and the release and a capture are refused while
it runs. Three L1 sources then give error records: a channel that was off at
the capture (status 1), a held channel on an absent PRN (status 2) and, in
the accept run, a locked channel on a satellite without data bits
(status 3). The expected status comes from the model's newest epoch fields
of the channel. In ``acq_cm_l1`` the epoch period is 163,840 samples, so
that an epoch falls on the block-aligned capture start. The L1 channel
reaches PLL and bit sync first, and the L2 satellite's CM epochs fall on
its data bit edges. The window of 256 positions and the Doppler centre come
from the channel's entry, which is compared with the model's epoch latch of
the same sample.

.. list-table::
   :header-rows: 1
   :widths: 22 10 44 24

   * - Run
     - List
     - Case
     - Result
   * - ``acq_latches_s22``
     - CI
     - 4 L1 channels and one L2 channel, capture and epoch on sample 4096,
       release during the capture
     - passes, 32 s of CPU
   * - ``acq_latches_block_s23``
     - CI
     - as above, with the epoch 77 samples after the capture start
     - passes, 36 s
   * - ``acq_latches_full_s26``
     - accept
     - 5 L1 channels and one L2 channel, entries read again at the end of
       the capture
     - passes, 75 s
   * - ``acq_track_s21``
     - accept
     - PRN 2 at 733 Hz found in bin 7 at lag 1750, staged 17.0 Hz and
       0.058 chip off the signal
     - lock and bit sync, 1.2 Hz and 0.019 chip at the end, 228 s
   * - ``acq_track_s25``
     - accept
     - PRN 29 at -192 Hz found in bin 3 at lag 39, staged 58.0 Hz and
       0.190 chip off the signal
     - lock and bit sync, 0.4 Hz and 0.032 chip at the end, 203 s
   * - ``acq_cm_checks_s24``
     - CI
     - CM request fields and refusals, L1 search, host window on PRN 17,
       3 bins of 250 Hz, 4 segments, sources of status 1 and 2
     - passes, 85 s
   * - ``acq_cm_checks_lock_s24``
     - accept
     - as above, with a locked L1 channel without bit sync (status 3)
     - passes, 110 s
   * - ``acq_cm_l1_s27``
     - accept
     - PRN 31 at 2688 Hz, bit sync at block 1609, L1 search, then CM from
       the L1 entry (window start 22464, centre 2095.8 Hz against 2094.5 Hz
       on L2), 3 bins of 125 Hz, 4 segments
     - passes, peak at position 22593 against 22593.4, 208 s

Every run above passed on the branch with the CM search merged. The CPU
times were measured on a shared, heavily loaded machine.

Dual-frequency settling
-----------------------

``dv/env/hwk_loop_float.py`` is a double-precision model of the L1 loop and
the aided CM loop of the ``tec`` runs. It runs the loop equations and gain
registers of the tracking specification with ideal noise-free discriminators
(Costas phase, and early-minus-late over a triangular correlation), applies
each update from the block after its dump, and follows the signal
generator's truth on both bands (Doppler, Doppler rate and the ionospheric
term). It leaves out the carrier table, the replica dither and the sample
quantization. The CM channel starts with a quarter-cycle phase error and
0.05 chip of code error, and each figure is the worst 100 Hz epoch of the
measurement window (four dumps, ten for the last row).

.. list-table::
   :header-rows: 1
   :widths: 34 12 18 18 18

   * - L2 gains C1, C2, D1, D2
     - Settle dumps
     - Carrier (cycle)
     - Code (chip)
     - Divergence residual (chip)
   * - 492, 315, 410, 168 (the test's)
     - 8
     - 0.0039
     - 0.0065
     - 0.0035
   * - 492, 315, 410, 168
     - 20
     - 0.0038
     - 0.0049
     - 0.0012
   * - 492, 315, 410, 168
     - 40
     - 0.00013
     - 0.00089
     - 0.00024
   * - 900, 1500, 900, 1500
     - 8
     - 0.0042
     - 0.00075
     - 0.0015
   * - 900, 1500, 900, 1500
     - 20
     - 0.000037
     - 0.000010
     - 0.000009

C1 and D1 use shift 13, and C2 and D2 shift 20. The misses of ``tec_s16``
and ``tec_long_s16`` are the settling of the test's loops and not their
order. The carrier-aided DLL with its integrator follows the constant
divergence rate (0.033 chip/s on L2) with no steady-state error, but with
the test's gains its slowest pole lies at 0.91 per dump, so the start error
needs about 40 dumps. No second-order gain set settles within 8 dumps,
because each update acts only from the next 20 ms dump. A grid of C1 = D1
from 700 to 1400 and C2 = D2 from 600 to 2700 reached 0.0015 cycle at best.
The set C1 = D1 = 900 and C2 = D2 = 1500 (K1 0.55 and K2 0.143 per dump)
meets both targets after 20 dumps, and ``loops_l2/tec_gains_s16`` runs it
through the RTL with a window of ten dumps, over which the injected
divergence changes by 0.0025 chip. That run has not been run to completion,
so the RTL figures with these gains are not measured. A row is reproduced
by, for example::

    python3 dv/env/hwk_loop_float.py --settle-dumps 20 --measure-dumps 10 \
        --gains C1:900:13,C2:1500:20,C3:0:0,D1:900:13,D2:1500:20

Scintillation run
-----------------

``loops_l2/scint_s19`` tracks one satellite at 45 dB-Hz on L1 and on the
aided CM channel with the L2 gains chosen above. CL tracking is not built at the
top level, so the run measures CM. After 12 dumps of settling it checks:

- The standard deviation of the CM carrier phase error at the 100 Hz epochs
  of the next 10 dumps is within 15% of that of a double-precision twin of
  the same loop (``float_cm_track`` in the bench). The twin correlates the
  same recorded L2 samples with an exact replica, runs the same loop
  equations, gains and update timing, and takes its aiding from the
  model's L1 updates. Both errors are taken against the generator's truth
  with the Costas half-cycle removed.
- A 15 dB fade of 200 ms on both bands, one dump after that window, leaves
  the carrier within a quarter cycle of the window's lock point at every
  epoch up to the step, and no record in that span has the slip flag.
- A carrier step of 0.3 cycle, past the Costas capture and 2000 samples
  after the start of an L2 dump, sets the slip flag in the record of the
  first epoch at or after the end of that dump.
- Every epoch from the window on has an L2 record with a prompt, 163,680
  samples after the one before, and every record matches the model bit for
  bit.

The run has not been run to completion, so none of these checks has a
result yet.

Open failures
-------------

Runs that fail against the specification stay in their lists and are named
in ``dv/tests/known_issues.list``.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Run
     - Failure
   * - ``loops_l2/tec_s16``, ``loops_l2/tec_long_s16``
     - The aided CM channel misses 0.001 cycle and 0.002 chip in the
       noise-free dual-frequency run (worst 0.0018 cycle and 0.0069 chip
       after 20 L2 dumps of settling). The RTL matches the model bit for
       bit. The double-precision loop model shows that the test's L2 gains
       are still settling at both windows (see "Dual-frequency settling"),
       so these runs fail on the test's gains and not on the design.
   * - ``loops_l2/l2_code_bias_cl_frac_s18``
     - A CL channel installed in CL mode with aiding at 85 dB-Hz, zero
       Doppler, arms at plus and minus 0.2 chip and the code bias gains
       (C1 492, C2 315, D1 983, D2 168) must settle within 0.002 chip of the
       truth at each of two quarter-sample delays. The mean code error is
       -0.00241 chip at the first delay and -0.00153 chip at the second.
       The CL channel reports no phase lock and stays in the FLL state in
       all 37 of its records, while the L1 channel holds PLL. Every dump,
       latch and record matches the model bit for bit.
