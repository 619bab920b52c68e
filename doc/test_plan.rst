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
memory, the monitors, the model feed and the end of run. At the end of run
a test that started a channel fails unless the scoreboard compared at least
one dump with the model. A test that starts no channel declares it, and it
fails if it starts one. The closed-loop benches, ``tb_l2_handover`` and
``tb_acq_track`` add the back-end model behind the channel models, and the
closed-loop benches share the helpers in ``dv/top/loops_common.svh``. All of their file lists include
``dv/tests/top_env.f``.
Register addresses come from the package ``hwk_env_regs_pkg``, which
``dv/env/gen_regs_pkg.py`` writes from ``sw/include/hwk_regs.h``, so a header
that differs from the RTL fails the register tests. ``make lint`` fails when
the committed package differs from the header. The C/A tap table and code
generation (IS-GPS-200, Table 3-Ia) are in ``hwk_model_code_pkg``, which the
model, the signal generator and the code, correlator and acquisition unit
benches import. Each of the top-level benches compiles only its own tests
(``tb_loops`` the CI runs, ``tb_loops_l1`` and ``tb_loops_l2`` the L1 and L2
acceptance runs, and the CM pull-in test is in both ``tb_loops`` and
``tb_loops_l2``), because Verilator inlines every test task into one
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
       dump, with epoch tokens, a marker, aiding writes and ten L2 channels in
       CL search, inside the round budget at the true clock ratio, overrun with too many channels, a
       commit for a future block on a tracking channel with late and double
       commits refused, records in a host ring through an AXI slave with
       backpressure and error responses, a full ring, resets of each domain
       in mid-traffic with an access in the first cycle after each, FIFO
       overflow, and (``host_errors``) out-of-range and refused writes and
       failing reads of the sample port, measurement and DMA ranges, an
       acquisition record dropped on a disabled ring and one lost to an
       error response with the resume after it, and a core reset while a
       read and then a write is offered. ``strobes`` writes with zero and
       partial byte strobes to configuration, write-one-to-clear and read-only
       registers of the scheduler, measurement, DMA, back-end and lock
       ranges, to ``STG_COMMIT`` and to addresses with no register. Each
       write must be refused with SLVERR and leave the register, the drop
       count or the channel status as it was. Whole writes of
       ``STG_CARR_RATE`` and of the drop clear in ``MEAS_CTRL`` afterwards
       must take effect. The register block's own registers, the sample
       port, the snapshot decimator and the acquisition controller have no
       stated rule for such a write, so only an answer is required there
       and the run prints what it saw. ``doppler_zero`` commits an L1
       channel eight times, stepping its Doppler through zero, with a code
       epoch in the fourth block of each commit, and checks the aided phase
       advance of its L2 channel against the 60/77 split in every block from
       the second commit on (at least 40 blocks). The aiding terms are written by the back end, so this run adds
       the back-end model, and the L2 channel's write-backs and its CM dump
       are compared like those of the L1 channel. The ``dma`` runs start
       each CM channel so that its first dump falls between the first two
       epochs, and the records carry its prompt from then on. ``strobes``
       starts its C/A channel about four blocks before a code epoch, so that
       it dumps before the run ends.
       ``doppler_zero``, ``dma`` and ``strobes`` fail unless every channel
       they start has a dump compared with the model, and ``doppler_zero``
       requires one for each commit of the L1 channel
   * - ``tb_top`` (``acq_*`` runs)
     - ``hwk_top``
     - An L1 capture of satellites at known code phase and Doppler, a search
       whose records in the acquisition ring and in ``ACQ_RESULT`` match the
       model bit for bit, the true cell at 40 dB-Hz, a faded millisecond that
       changes the frame exponents, a measurement epoch on the snapshot start
       sample, C/A and CM searches of one millisecond or one segment over two
       to six bins in turn on one capture of both bands, the refusals of the
       request, start, capture and release, a sample reset during a capture
       and the first access after each reset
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
       an epoch early in a block with a dump later in the same block (DR3),
       and aided CM pull-in from one hard carrier phase
   * - ``tb_loops_l1``
     - ``hwk_top``
     - The L1 acceptance figures in closed loop: steady-state carrier and
       code error, code bias across sub-sample delays and C/N0 error
   * - ``tb_loops_l2``
     - ``hwk_top``
     - Aided CM pull-in and lock with the 60/77 split checked at every epoch,
       the same pull-in from eight carrier phases and two carrier errors,
       the same pull-in to PLL for a channel installed in CL mode, aiding
       turned off and on and the L1 channel reassigned under a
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
       and with the prompt on composite chips 0 to 2). With only the VE arm
       loaded in the period before, as in the handover's verification, the
       search arms that lag the takeover epoch take the prompt's chip, and
       the bench requires at least one such sample
       (``l2_take_unloaded_s20``). The CL rollover is
       crossed after a start late in period 74 (``l2_rollover_start_s14``)
       and one CM period after a takeover into period 74
       (``l2_rollover_take_s15``). The states of each CL period in these two
       runs come from the code generator's jump unit with the bench's jump
       matrix and are checked against the model's own generator. With
       ``+be_hold`` the back end refuses every entry for long windows, and
       with ``+epoch_all`` every round has an epoch, so the entry queue fills
       and round markers arrive while it is full (``be_hold_s21``).
   * - ``tb_corr_smoke``
     - ``hwk_corr_top``
     - Directed dumps at offsets 0, 1, 254 and 255, constant input, back-to-back
       visits and their idle cycles. ``acc_full`` holds a marker in the
       entry output register while three channels dump in one round, so
       every dump sum waits in the merge
   * - ``tb_sched``
     - ``hwk_sched_top``
     - Visit order, the interlock, commits and installs with refusals, ring
       overrun, epoch and snapshot tags of every visit. With ``+flag_delay=n``
       the back end's idle flag and install done pulse pass n extra registers
       on their way to the scheduler (``sched_flag_delay1_s8`` with one,
       ``sched_flag_delay5_s9`` with five, ``sched_flag_delay_reset_s10``
       with three and resets)
   * - ``tb_be_model``
     - ``hwk_be_top``
     - Every control write, lock input and output, and epoch field against
       the back-end model, and with ``+held_l2`` the aiding writes into held
       L2 channels installed before and after their L1 channel, through L1
       reinstalls, L1 off and L1 on again. With ``+same_chan`` one channel's
       dumps go in back to back, each followed in the next cycle by its own
       epoch token, with phase steps that raise slips on the dump, and the
       run requires a slip in the token right behind its dump
       (``same_chan_slip_s7``). With ``+partner`` the aided L2 channel's dumps
       and tokens and the aiding writes go in between (``same_chan_aid_s8``).
       With ``+code_limit`` every set's D1 is 32767 with shift 0, and channel
       0 and its aided L2 partner get 20 dumps with e_c near +2/3, 20 near
       -2/3 and 20 near zero. The run requires written code rates at both
       2^29 and 2^27 on both channels, and the last 10 writes of each
       strictly inside the range (``code_limit_s17``).
       ``tb_be_model_cross`` runs the same bench with one extra register on
       every crossing of the lock, discriminator and arithmetic parts
       (``CrossStages`` of 1)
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
       bins, slips, and a dataless CL prompt 2 degrees off that must never
       show phase lock when it saturates the scaled prompt and must reach PLL
       when it is in range (``lock/cl_range_s1``). Noise-free windows above,
       between and below the code-lock thresholds check the count of low
       windows at counts 1, 2 and 3, including low windows apart that keep
       code lock and windows at or above ``off`` that restart the count
       (``lock/code_count_s1``). Clears meet a channel that holds code lock
       through a low window, a channel whose new estimate has not yet been
       used, and a dump that waits in the input register for the C/N0 job
       of its own channel. The first two dumps after each clear must show
       the cleared state, with no estimate left by that job
       (``lock/clear_held_s1``, which hits
       ``hwk_lock_top.clear_while_held_c``)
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
       core reset during a capture and an access in the unit's first cycle
       out of each reset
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
       ring and FIFO, error responses, a response with an unknown ID, reset
       under traffic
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
       specification, section "Reset schedules"), every one of 40 off-bin
       tones at each level in both directions and of one tone tuned near a
       bin against -60 dB (section "Off-bin tones"), and the search for the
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
       against the model. The bench's snapshot store returns the read data
       and its valid ``SnapReadLatency`` cycles after the request, plus the
       registers that ``+read_delay`` adds. ``search_read_delay1`` (both
       benches) and ``cm_host_read_delay2`` repeat their runs with one and
       two added registers and must stay bit exact.

Coverage
--------

``make test`` builds every CI bench once with Verilator line, branch and
user coverage and runs each CI test once. Each run writes its own coverage
file (``build/cov/ci/<bench>.<run>.dat``). ``make coverage`` runs in
``make ci`` after ``make test`` and reads the files of that run. It merges
them with ``verilator_coverage`` into ``build/cov/merged.dat`` and an lcov
file, and reports line and branch coverage for each unit (a folder of
``rtl``) and for the whole RTL, against 90% of lines and 90% of branches.
Lines are the source lines of Verilator's line points, and branches are the
arms of ``if`` and ``?:`` and the case items. Continuous assignments carry no
line points, so only their conditional operators are counted. Points of the
same source position are merged over instances, benches and runs.

The top-level benches (``TOP_BENCHES`` in the Makefile) add
``dv/cov/top.vlt``, which turns off line and branch coverage of the FFT
engine, correlator, acquisition controller, back end, lock unit,
discriminators, loop filters and common blocks. Those units take their
figures from their own benches. With every unit instrumented, ``tb_top``
has about 14,200 coverage points (7,800 of them in the FFT engine) set up in
one generated function, and gcc had not finished such files after
50 CPU-minutes. With ``dv/cov/top.vlt`` it has about 1,200. The top-level
benches keep line and branch coverage of
``rtl/top``, the register block, DMA writer, measurement unit, scheduler,
sample port, snapshot decimator and code generators, and every cover point.
A source file with a process that no run instruments fails the check, so a
unit turned off in the top-level benches cannot drop out of the totals.

Code left out of the measurement is listed in ``dv/cov/exclusions.txt``, one
rule per line with its reason. A unit below 90% or a cover point that no CI
run hits must be listed in ``dv/cov/shortfalls.txt`` with its reason. The
target fails when any of these holds:

- there is no coverage file, or a line of the merged file cannot be read,
- a CI run left no coverage file, known issues included,
- a unit of ``rtl`` has no coverage points, or a file of ``rtl`` with a
  process has no line points,
- a unit is below 90% of lines or branches and is not listed,
- a cover point is not hit or not elaborated and is not listed,
- an exclusion matches nothing.

The mutant builds use the unit benches' Verilator flags, so the compiler
cache serves them from the CI benches.

Measured figures
~~~~~~~~~~~~~~~~

``make test`` and ``make coverage`` on 187 CI runs, every run passing and
every run leaving its coverage file. The check passes.

.. list-table::
   :header-rows: 1
   :widths: 16 28 28

   * - Unit
     - Lines hit
     - Branches hit
   * - ``acq``
     - 464 of 480 (96.7%)
     - 430 of 449 (95.8%)
   * - ``be``
     - 363 of 363 (100.0%)
     - 258 of 262 (98.5%)
   * - ``code``
     - 27 of 27 (100.0%)
     - 10 of 10 (100.0%)
   * - ``common``
     - 23 of 23 (100.0%)
     - 42 of 42 (100.0%)
   * - ``corr``
     - 1,160 of 1,160 (100.0%)
     - 494 of 494 (100.0%)
   * - ``disc``
     - 92 of 92 (100.0%)
     - 66 of 66 (100.0%)
   * - ``dma``
     - 94 of 95 (98.9%)
     - 107 of 108 (99.1%)
   * - ``fft``
     - 790 of 790 (100.0%)
     - 675 of 680 (99.3%)
   * - ``lock``
     - 625 of 642 (97.4%)
     - 370 of 384 (96.4%)
   * - ``loop``
     - 81 of 83 (97.6%)
     - 69 of 70 (98.6%)
   * - ``meas``
     - 80 of 81 (98.8%)
     - 105 of 106 (99.1%)
   * - ``regs``
     - 84 of 84 (100.0%)
     - 74 of 74 (100.0%)
   * - ``sched``
     - 297 of 297 (100.0%)
     - 224 of 224 (100.0%)
   * - ``snap``
     - 104 of 106 (98.1%)
     - 104 of 106 (98.1%)
   * - ``sp``
     - 64 of 64 (100.0%)
     - 66 of 66 (100.0%)
   * - ``top``
     - 13 of 13 (100.0%)
     - no branches
   * - whole RTL
     - 4,361 of 4,400 (99.1%)
     - 3,094 of 3,141 (98.5%)

Of the 130 cover points, 121 are hit, including all 256 bins of
``dump_offsets_cg``. The SLVERR answers of the sample port, measurement unit
and DMA writer, the refused writes of ``EPOCH_START_HI``, of each ring's
``CTRL`` and of a ring's ``WR`` or ``DROPS``, the acquisition-drop and
acquisition DMA-error causes and a core reset in a host access are reached
by ``top/host_errors``. The 9 listed in ``dv/cov/shortfalls.txt`` are the
handover's mode changes in the correlator and back end, which only
``make accept`` reaches, and a commit of a mode code above CL, which
``STG_MODE`` refuses. All 13 cover properties in the RTL are hit.

Cover points
~~~~~~~~~~~~

The cover points sit in checker modules in ``dv/cov``, bound to the RTL
module named below, so the unit benches and the top-level benches count
towards the same points. They watch RTL signals and check nothing. The
register block's checker is bound in the top-level benches only, because
``tb_regs`` answers for the units and raises interrupt causes at random.

.. list-table::
   :header-rows: 1
   :widths: 22 22 56

   * - Case
     - Checker, bound to
     - Points
   * - Channel modes and their changes
     - ``hwk_cov_corr``, ``hwk_corr_top``
     - A visit in C/A, CM, CL search, CL verify and CL. An install in C/A,
       CM and CL, and a reinstall in another mode. Within one generation, CM
       to CL search, CL search to CL verify, CL verify to CL, CL verify back
       to CL search, and CL search or verify back to CM.
   * - Mode changes written by the back end
     - ``hwk_cov_be``, ``hwk_be_top``
     - The same five changes within one generation, seen in the back end's
       control-context writes against the mode of the channel's install.
   * - Handover states
     - ``hwk_cov_handover``, ``hwk_lock_handover``
     - Every state (idle, search, verify, takeover, track, failed) in the
       sequencer's output, the second pass, idle to search, search to verify,
       verify to takeover, verify to search, takeover to track, any state to
       failed, a loss of lock back to idle, and the half-cycle step.
   * - Dump positions
     - ``hwk_cov_corr``, ``hwk_corr_top``
     - A dump at each of the 256 offsets of a block (covergroup
       ``dump_offsets_cg``), and an epoch before, after and on a dump of the
       same channel in one block.
   * - Refusals and SLVERR
     - ``hwk_cov_regs``, ``hwk_regs_top``
     - An SLVERR on a write and on a read of each register target, of the
       unmapped range and of the local registers. Refused writes of
       ``STG_COMMIT``, ``EPOCH_START_HI``, each ring's ``CTRL``, a ring's
       ``WR`` or ``DROPS``, ``SNAP_START_HI``, ``SNAP_RELEASE``,
       ``ACQ_START``, the acquisition fields, the staging fields, and an
       unlisted address from 0x1000 to 0x1FFF. A write and a read taken in
       the same cycle.
   * - Commit refusals
     - ``hwk_cov_sched``, ``hwk_sched_start``
     - An accepted commit, and a refused commit for each rule: a begun block,
       a commit still pending, a channel of 40 or more, C/A on an L2 channel,
       an L2 mode on an L1 channel, a C/A integration length outside 1, 2, 4,
       5, 10 and 20, an L2 length other than 1, and a mode code above CL.
   * - Interrupt causes
     - ``hwk_cov_regs``, ``hwk_regs_top``
     - Each of the 11 causes raised, and the interrupt line rising.
   * - DMA
     - ``hwk_cov_dma``, ``hwk_dma_top``, and ``hwk_cov_dma_ring``,
       ``hwk_dma_ring``
     - A record on a full ring, on a full FIFO and on a stopped ring, a failed
       burst, a resume after a stop, drops and error stops of each ring, an
       SLVERR and a DECERR response, a response with an unknown ID, and a
       reset with a burst in flight.
   * - Acquisition records
     - ``hwk_cov_acq``, ``hwk_acq_top``
     - A C/A record, a CM record, each CM error status (no latch, no lock, no
       bit sync), each saturation flag, a C/A and a CM record of one
       millisecond or one segment over two or more bins, the done interrupt,
       and a reset in a search.
   * - FFT
     - ``hwk_cov_fft``, ``hwk_fft_top``
     - A frame of each direction with no stage shifted, some stages shifted
       and every stage shifted, a change of direction between frames, and a
       reset in mid-frame.
   * - Resets
     - ``hwk_cov_sp``, ``hwk_sp_top``, ``hwk_cov_snap``, ``hwk_snap_top``,
       ``hwk_cov_top``, ``hwk_top``
     - A core reset alone while samples stream, a sample reset alone, a core
       reset in a host access, in a DMA burst and in a capture, FIFO
       overflow and sample loss. The DMA, acquisition and FFT resets are in
       their rows above.

Cases not yet covered
---------------------

The following case is planned and has no test. It is also in the README's
known-issues list.

.. list-table::
   :header-rows: 1
   :widths: 20 35 45

   * - Case
     - Test to write
     - What is missing
   * - Aiding mid-track
     - Aiding switched on and off and the L1 channel reassigned, with the
       60/77 invariant checked on every sample.
     - The switching is built, and ``loops_l2/l2_aid_switch_s13`` in
       ``make accept`` runs it, checking the invariant at every epoch latch
       of the pair and, in the back-end model, at every L1 dump that writes
       the aiding terms. A check on every sample needs the carrier phase and
       aiding remainder of each sample of both channels. The top-level
       monitors give one write-back per visit and one latch per epoch, and
       the channel model returns the state only at the end of each block
       and at its latches, so a per-sample trace must first be added to the
       model, or a monitor to the correlator's carrier NCO.

Formal proofs
-------------

``make formal`` runs the SymbiYosys proofs listed in ``dv/formal/proofs.list``
and fails unless every one of them passes. A proof that fails, times out or
ends undecided fails the target. Each proof has a small wrapper in
``dv/formal`` that drives the module from free inputs under the assumptions
below and states its properties as immediate assertions over registered
state, with counting and history registers in the wrapper where a property
needs them. Every proved property is also written as a concurrent assertion
at the end of the RTL module, so the unit benches check it in simulation.
The properties of the back end's queue and completion stage, of the FFT
engine's frame delay line, input buffer, reorder buffer, input part and
output part, and of the ``fft_top`` tasks are written instead in bound
checkers (``hwk_be_queue_check``, ``hwk_be_done_check``,
``hwk_be_order_check``, ``hwk_fft_frame_delay_check``,
``hwk_fft_inbuf_check``, ``hwk_fft_reorder_check``,
``hwk_fft_input_check``, ``hwk_fft_output_check`` and
``hwk_fft_chain_check``), which carry the same counting registers. The
``be_smoke``, ``be_model`` and ``be_model_cross`` benches bind the first
three to the back end at its full size, and the ``fft`` and ``fft_smoke``
benches bind the next five to every instance in the engine.
``hwk_fft_chain_check`` is bound to ``hwk_fft_top`` in every bench that
contains the engine: ``fft``, ``fft_smoke``, ``acq_engine`` and the
top-level benches (``dv/tests/top_env.f``).

RAMs are replaced in proofs by one of two models of ``hwk_ram_sp``. The
free model leaves the read data undriven, and every proof that uses it runs
``setundef -undriven -anyseq`` before ``prep``, so the read data are one
free value on every read. Without it ``prep`` ties an undriven wire to a
constant x, which its optimizations may resolve differently at each reader.
The keeping
model stores the low 8 bits of each word and reads the rest as zero, and it
is used only where the wrapper writes data that fit in those bits.

.. list-table::
   :header-rows: 1
   :widths: 16 22 38 24

   * - Proof
     - Module and size
     - Properties
     - Engine
   * - ``fifo_async``
     - ``hwk_fifo_async``, 4 entries, 3-bit data, both clocks free
       (``multiclock on``)
     - Every pair is read once and in order, the FIFO never holds more than
       its depth, the read side offers a pair within two read clocks of the
       last write when one is held, and the write side accepts within two
       write clocks of the last read when there is room. The core reset may
       assert at any time and reaches the write side through
       ``hwk_rst_sync``, as in the sample port.
     - abc pdr, unbounded
   * - ``regs_top``
     - ``hwk_regs_top``
     - A write response only for an accepted AW and W pair, a read response
       only for an accepted AR, at most two of each channel accepted and
       unanswered, and a complete request answered within two cycles of the
       block's own time (cycles in which no response waits at the port and
       no target has been asked and not answered).
     - abc pdr, unbounded
   * - ``dma_ring`` (``order``)
     - ``hwk_dma_ring``, FIFO of 4 records
     - Records leave the FIFO in the order they were accepted, none lost or
       repeated, and the FIFO count equals the accepted records not yet
       popped or flushed.
     - abc pdr, unbounded
   * - ``dma_ring`` (``slots``)
     - ``hwk_dma_ring``, FIFO of 4 records
     - Each popped record takes the next ring slot after the read index at
       enable or the write index at resume, and its burst address is the
       base plus 64 times that slot. The base stays 64-byte aligned.
     - smtbmc yices, k-induction of depth 4
   * - ``dma_ring`` (``bounds``)
     - ``hwk_dma_ring``, FIFO of 4 records
     - While the ring is enabled, the read, write, issue and allocation
       indices are below the ring size.
     - smtbmc bitwuzla, k-induction of depth 4
   * - ``sched_top``
     - ``hwk_sched_top``, 40 channels
     - A context is prefetched only when no write-back of the channel is
       owed and the back end holds none of its own dumps, an install starts
       only when no write-back is owed and the back end holds no dump of the
       channel or its L2 partner, and every dynamic or control context write
       from the correlator or the back end carries the generation in force
       for that channel on every beat.
     - smtbmc yices, k-induction of depth 3
   * - ``be_queue`` (``order``)
     - ``hwk_be_queue``, 4 entries, 2 channels, 2 marker blocks, one
       dispatch every 2 cycles
     - Every entry taken leaves the output register once and in the order
       it was taken, with its kind and channel, so the entries of each
       channel stay in order. ``dispatch_dump_o`` and ``dispatch_chan_o``
       describe the entry being dispatched. The queue holds at most its
       depth plus the entry in its output register, and ``busy_o`` is high
       while it holds an entry.
     - smtbmc yices, k-induction of depth 3
   * - ``be_queue`` (``dumps``)
     - as ``order``
     - A dump leaves with the sums it arrived with (``entry_acc_o``).
     - smtbmc yices, k-induction of depth 3
   * - ``be_queue`` (``markers``)
     - as ``order``
     - At each ``marker_pop_i``, ``marker_block_o`` is the block of the
       oldest marker not yet popped.
     - smtbmc yices, k-induction of depth 3
   * - ``be_done``
     - ``hwk_be_done`` with its retire FIFO of 2 entries, behind a reorder
       buffer of 4 entries in the wrapper
     - Every dump that is not stale leaves the reorder buffer through its
       retirement, once and in queue order, and only after it was issued.
       Unless the dump is held, the loop state written at its retirement
       carries its own loop results. It retires only after its
       control-context updates are written (one, two for an aided L1 dump,
       none for a held dump).
     - smtbmc yices, k-induction of depth 3
   * - ``be_order`` (``dispatch``)
     - ``hwk_be_queue`` as in ``be_queue``, behind it a reorder buffer of 4
       entries (``hwk_fifo_sync``, as in the back end) and ``hwk_be_done``
     - Every entry taken leaves the queue once, in the order it was taken,
       and in the order of the entries of its own channel.
       ``dispatch_chan_o`` names the entry being dispatched. While the queue
       holds an entry and ``dispatch_allow_i`` is high, the entry is
       dispatched within ``Spacing`` - 1 cycles plus one cycle for each
       channel, because only the spacing and an arriving dump can hold it.
     - smtbmc bitwuzla, k-induction of depth 2
   * - ``be_order`` (``complete``)
     - as ``dispatch``
     - Every entry leaves the reorder buffer once, in the order it reached
       the queue, and in the order of the entries of its own channel. The
       buffer never overflows. A dump that is not stale leaves only through
       its retirement, its retirement names its own channel and number
       within the channel, and unless it is held the loop state written at
       its retirement carries the results computed for it.
     - smtbmc bitwuzla, k-induction of depth 2
   * - ``fft_frame_delay`` (``delay1`` to ``delay256``)
     - ``hwk_fft_frame_delay`` at each delay that the engine uses: 1, 2, 3,
       4, 7, 8, 10, 16, 32, 34, 64, 103, 128, 130 and 256 cycles
     - Every frame start leaves once, exactly the delay later, with the
       control record (id, direction and schedule) it entered with, and the
       record is held for the frame. The word index counts 0 to 511 with
       the valid high, and the output is idle otherwise.
     - smtbmc yices, k-induction of depth 2
   * - ``fft_inbuf``
     - ``hwk_fft_inbuf``
     - Every frame leaves once, 515 cycles after its word 0 entered, with
       the control record it entered with and with ``out_norm_o`` equal to
       the specification's normalization m of its own 2048 samples.
     - smtbmc yices, k-induction of depth 2
   * - ``fft_reorder``
     - ``hwk_fft_reorder``
     - Every frame leaves once, 514 cycles after its word 0 entered, with
       the control record it entered with.
     - smtbmc yices, k-induction of depth 2
   * - ``fft_input``
     - ``hwk_fft_input``
     - Each frame writes one metadata record, with the direction and tag
       sampled with word 0, in the cycle after word 0 enters. It writes one
       exponent record 516 cycles later with the same id and the block
       exponent E of the specification, the schedule's bit count less m of
       its own samples. It leaves the part 619 cycles after word 0 entered,
       once, with that id, its direction and its schedule. Two frames in
       the part at once have different ids.
     - smtbmc yices, k-induction of depth 2
   * - ``fft_output`` (``prove``)
     - ``hwk_fft_output`` at full size (512-word frames, 8 ids), with the
       butterflies, the W_8 multipliers and the commutators cut
     - Every frame leaves once, 529 cycles after its word 0 reached the
       part, and reads the records of its own id, which follows the id of
       the frame before. A frame chosen by the prover leaves with the
       metadata and exponent records sent for its id and with the OR of
       every clipping report sent for it, from the eight earlier stages and
       from the part's own three. This holds with frames arriving back to
       back and up to eight frames between their metadata record and their
       departure.
     - smtbmc yices, k-induction of depth 2
   * - ``fft_output`` (``reach``)
     - as ``prove``, one frame
     - Cover: the frame leaves with its clipping flag set and with the
       metadata and exponent sent for it.
     - smtbmc yices, cover reached at step 533
   * - ``fft_top`` (``input``)
     - ``hwk_fft_top`` at full size with ``hwk_fft_input`` only, the other
       parts cut
     - Every frame leaves on link 0 exactly 619 cycles after its word 0
       entered the engine, its 512 words in consecutive cycles with the word
       index counting from 0, and with frame n after reset carrying id n mod
       8, its direction and its schedule. It sends its metadata record, with
       that id and the direction and tag sampled with word 0, in the next
       cycle, and its exponent record 517 cycles after word 0 with that id
       and the block exponent E of its own samples.
     - smtbmc yices, k-induction of depth 2
   * - ``fft_top`` (``pair0`` to ``pair3``)
     - ``hwk_fft_top`` at full size with one pair only, the other parts cut,
       and in that pair the butterflies, multipliers and commutators cut
     - Every frame leaves the pair on the next link exactly the pair's
       latency later (525, 269, 77 and 29 cycles) with the control record it
       arrived with. Each clipping report names the frame whose word left
       the reporting stage in the cycle before. A frame chosen by the
       prover is reported, by either stage and with its id, exactly when a
       clipping source of the pair clipped one of its words, and no report
       of it is outstanding once its last word has left the pair.
     - smtbmc yices, k-induction of depth 2
   * - ``fft_top`` (``output``)
     - ``hwk_fft_top`` at full size with ``hwk_fft_output`` only, the other
       parts cut, and in the part the stages' arithmetic cut
     - Every frame leaves the engine once, exactly 2048 cycles after its
       word 0 entered, and ``out_valid_o`` is high exactly 2048 cycles after
       ``in_valid_i`` was. A frame chosen by the prover leaves with the
       direction and tag it entered with, with its block exponent E, and
       with its saturation flag set exactly when a pair reported it or a
       clipping source of stages 9 to 11 clipped one of its words.
     - smtbmc yices, k-induction of depth 2

The environments are as follows. In ``fifo_async`` the data are a sequence
number, and the FIFO does not look at its data. In ``regs_top`` a target
answers once after the cycle in which it was asked, and the AXI inputs are
otherwise free. In ``dma_ring`` the writer pops only when ``can_pop_o`` is
set, each burst is answered once, and the register port is free. In
``sched_top`` the correlator takes a visit only when it owes fewer than two
write-backs, and writes back in visit order with the generation that
``chan_gen_o`` showed at the visit. The back end releases and writes the
control context only of channels whose dumps it holds, never releases a
channel while its control write is waiting, and reports idle only when it
holds no dump. The ``cutpoint`` line of ``sched_top.sby`` names the
register block, the channel start and the block comparisons, but
``read_slang`` hands Yosys a flattened design in which no module of those
names is left, so nothing is cut and the proof runs with the real modules.
The wrapper also asserts the invariants that close the induction, such as
the write-back pending mask equal to the write-backs owed and each
in-flight count equal to the dumps held for the channel and its L1 partner.

Note that a prefetch can be under way when the dump of the channel's L1
partner arrives, if the correlator takes longer than the prefetch to write
back the partner's visit. The proof therefore checks the channel's own
dumps at the prefetch. ``prefetch_guard_a`` in the RTL checks the whole
count, and the benches check it with the correlator's real latency.

In ``be_queue`` every entry carries its arrival number in the generation
field, and the kinds, channels, sums and marker blocks are free. The dump
buffer is the keeping model, so only the low 8 bits of the sums are
compared, and the marker blocks are compared in their low 8 bits too. A dump
of a channel arrives only while no dump of the channel is held in the queue
or its output register, which the specification's one dump per channel in
the back end implies. Channel numbers are below the proof's channel count, a
marker arrives only while fewer than two marker blocks are held, a marker
block is popped only after its marker arrived, and ``dispatch_allow_i`` is
free. The dispatch spacing is a parameter of the queue (``Spacing``, 16 by
default), set to 2 in the proof so that the prover fills the queue in few
steps. The wrapper asserts the invariants that close the induction: the
head register, the bypass selection and every word of the queue RAM against
the arrival numbers held, the RAM pointers and count, the dump buffer word
of every channel with a dump held, and the marker FIFO against the blocks
held. The proofs ran with abc pdr before the queue moved into RAM, and with
the RAM the ``dumps`` task did not finish in 900 s under pdr.

Note that ``be_ready_o`` does not look at the marker FIFO. A marker that
arrives while the FIFO holds ``MarkerDepth`` blocks loses its block, and the
proof assumes the specification's marker rate instead.
``marker_never_full_a`` checks that rate in simulation.

In ``be_done`` the wrapper holds the reorder buffer, whose entries are of
any kind, stale or not. It numbers the dumps that are not stale in queue
order and passes the number as the channel of the entry and of its
contexts, and the loop results carry it in their acceleration field. The
results of the dumps become ready in queue order, and the hold bit, band
and partner's aiding of each dump are free and fixed per dump. The
control-context engine takes an update only while it holds fewer than two
and writes them in the order it took them, the splitter answers each
request once, and no install runs. The wrapper asserts the invariants that
close the induction over the retire FIFO, the update counts and the issue
state.

In ``be_order`` the queue, a reorder buffer of 4 entries and the completion
stage are connected as in the back end, and the wrapper dispatches only
while the buffer has room for the entry in the queue's output register and
no retirement writes the loop state. A free input holds dispatch in any
other cycle, in the place of an install. Every entry carries its arrival
number and its number among the entries of its channel in the generation
field, and whether it is stale is free at the buffer's input. A channel has
at most one dump from its arrival in the queue to its release, as the
scheduler's interlock ensures, and the other assumptions are those of
``be_queue`` and ``be_done``. The results of the dumps that are not stale
become ready in buffer order and carry the dump's channel and number, as
the arithmetic part returns them in dispatch order. The wrapper asserts the
invariants of both earlier proofs over the queue RAM and the completion
stage, the buffer words against the arrival numbers, each entry's number
within its channel, and, for ``dispatch``, the cycles waited against the
spacing count and the dumps that arrived meanwhile. The progress of the
completion stage is not proved, because it depends on the arithmetic part
and the scheduler. The benches bind ``hwk_be_order_check`` to the back end,
which checks every release from the reorder buffer against the entries in
the order they reached the queue, and ``hwk_be_queue_check`` checks the
dispatch wait.

In ``fft_frame_delay`` a frame start comes at least 512 cycles after the one
before, as the input contract implies. The wrapper also asserts the
invariants that close the induction, the pending start and its count against
the cycles since the newest start.

In ``fft_inbuf``, ``fft_reorder`` and ``fft_input`` the samples are free, and a frame is
512 valid words in consecutive cycles with the first-word flag on word 0
(and the word index counting from 0 in ``fft_reorder``), as the input
contract asks. The wrapper computes m from the clrsb of every component,
independently of the buffer's OR of magnitudes. The bank RAMs are the free
model, and the wrappers assert the induction helpers over the write and
read registers, the norm line and the output delay line.

In ``fft_output`` the records, frames and clipping reports come in
windows that contain the engine's timing. Metadata records come in id
order, and a record comes only after the frame that last held its id has
left the part, so at most eight frames are in flight. The exponent record of
a frame comes after its metadata record, and the frame reaches the part
after its exponent record, both in id order. A clipping report from the
eight earlier stages (``sat_i``) names a frame whose metadata record came in
an earlier cycle and whose word 0 reached the part at most 512 cycles
before, which is when the last pair reports the frame's last word. The
samples are free. The cut modules leave their results undriven, and
``fft_output.sby`` makes every undriven wire free with ``setundef -undriven
-anyseq`` before ``prep``. Without it, a clipping flag of a cut stage was
read as 0 by the wrapper and as 1 by the stage's register. The clipping
flag of each of the part's own stages is therefore free on every cycle, and
the wrapper credits it to the frame that the stage latencies place at the
stage's output. The wrapper keeps what was sent for one frame,
chosen by the prover at its metadata record, and asserts the induction
helpers: the delay lines of the three stages and of the reorder buffer
against the cycles since each of the newest three frames arrived, the
registered records and reports, and the chosen frame's entries in the
record arrays. ``hwk_fft_output_check`` asserts these windows on the
engine's own timing in the benches, and compares every frame that leaves
with a record of everything sent for each id in flight.

The ``reach`` task of ``fft_output.sby`` shows that the proof's checks can
be reached. It sends one frame with one clipping report from an earlier
stage, allows no second reset, and covers the frame leaving with its flag
set and with the metadata and exponent sent for it. The cover is reached at
step 533, the first step at which the frame can leave. The first 528 steps
are only unrolled (``skip``), because a search of every step that deep did
not reach step 300 in 6 minutes.

The ``fft_top`` tasks prove the engine's pairing of frames with their
records as a chain of its six layout parts. Every task instantiates
``hwk_fft_top`` and reads the RTL of one part, and ``hwk_fft_parts_free.sv``
stands in for the other five with undriven outputs, which ``setundef
-undriven -anyseq`` makes free. The wrapper follows the newest five frames
by the cycles since their word 0 entered the engine, numbers them from
reset, and takes the direction and schedule of each from the engine's port,
so the timing of every part is stated against the engine's own input. What
a task asserts about the outputs of its part is assumed, in the same words,
by the task of the part that reads them (``INPUT_CHECK`` and
``PAIR0_CHECK`` to ``PAIR3_CHECK`` in ``formal_fft_top.sv``). Every task
assumes the input contract, with the samples, directions, schedules and tags
free.

.. list-table:: Assumptions of the ``fft_top`` tasks
   :header-rows: 1

   * - Task
     - Assumes
     - Proved in
   * - ``input``
     - the input contract only
     - none needed
   * - ``pair0``
     - the results of ``hwk_fft_input``, of which the pair reads the frames
       on link 0
     - ``input``
   * - ``pair1`` to ``pair3``
     - the results of the pair before, of which the pair reads the frames on
       its input link
     - ``pair0`` to ``pair2``
   * - ``output``
     - the frames on link 4, the metadata and exponent records, and the
       frames named by the clipping reports of all four pairs
     - ``pair3``, ``input``, and ``pair0`` to ``pair3``

Inside the proved part the butterflies, the general and W_8 multipliers,
the commutators and the RAMs are the free models. The twiddle lookups are
the RTL, so each lane takes the bypass or the multiplier as it does in the
engine. The clipping of a frame is credited where it arises, to the frame
whose word the stage latencies place there: at the flag of each odd stage
and of stages 10 and 11, at each butterfly of an even stage, and at each
twiddled lane of an even stage, which carries the clipping of the rotation
or of the multiplier. The butterfly flags of an even stage then pass through
its alignment line, and those of its early lanes through the register kept
by frame id, so both are in the proof. A flag taken at a stage's output
relies on the stage's own alignment of flag and word, which the benches
check together with the data. For one frame chosen by the prover as its
word 0 enters, the wrapper keeps the direction, tag and schedule, the
normalization m of its samples from the clrsb of every component, the
clipping credited to it at each pair's sources and at stages 9 to 11, and
the reports of its id from each pair. The induction helpers are the delay
lines, records and reports of the proved part against the cycles since each
tracked frame entered, as in the part proofs above.

Together the six tasks give the engine's result. The ``output`` task shows
that a frame leaves with its flag equal to the OR of the pairs' reports of
its id and of the clipping of stages 9 to 11, and each pair task shows that
the pair's reports of the frame, once its last word has left the pair, equal
the clipping credited to it at the pair's sources. Every frame therefore
leaves exactly 2048 cycles after it entered, with its own direction and
tag, with E, and with its saturation flag set exactly when one of its
eleven stages clipped. Frame n carries id n mod 8 on every link and in
every record, so any eight consecutive frames, and with them the at most
five frames in flight, have distinct ids. Seven faults were each applied to
a copy of the RTL with the wrapper of commit b5c7830, and each failed its
task: the butterfly flag line of an
even stage one cycle short, the first early word's clipping dropped, the
even stage's report sent with the odd stage's id, the exponent record one
too high, the output flag read from the next id, stage 11's clipping
dropped, and the output delay line of an even stage one cycle short.
A single proof of the whole engine with the same wrapper and helpers did
not finish within 15 minutes (smtbmc yices, k-induction of depth 2), nor
with abc pdr within 2 minutes.

``hwk_fft_chain_check`` asserts the results of the six ``fft_top`` tasks in
the benches, for every frame rather than one chosen frame. It follows the
newest five frames by the cycles since their word 0 entered, numbers them
from reset and takes each frame's direction, tag, schedule and
normalization m from the engine's port, as the wrapper does. The links
between the parts, the two records and the pairs' clipping reports are
signals of ``hwk_fft_top``, and the clipping sources that the proof credits
(each pair's odd-stage flag, its even stage's butterfly and twiddled-lane
flags, and the flags of stages 9 to 11) are connected in the bind by
hierarchical reference. The input contract that every task assumes is
asserted as well.

.. list-table:: Assertions of ``hwk_fft_chain_check``
   :header-rows: 1

   * - Assertion
     - Property
     - Proved in
   * - ``chain_in_reset_a``
     - no input word while the parts' entry registers still hold reset
     - assumed by every task
   * - ``chain_in_frame_a``
     - the 512 words of a frame in consecutive cycles
     - assumed by every task
   * - ``g_link[j].chain_link_a``
     - link j carries every frame in its window, with its word index, id
       n mod 8, direction and schedule
     - ``input`` (link 0), ``pair0`` to ``pair3`` (links 1 to 4)
   * - ``chain_record_a``
     - the metadata record one cycle after word 0 with the frame's id,
       direction and tag, and the exponent record with its id and E
     - ``input``
   * - ``g_pair[j].chain_report_a``
     - every clipping report of pair j names a frame whose words passed the
       reporting stage
     - ``pair0`` to ``pair3``
   * - ``g_pair[j].chain_report_done_a``
     - once a frame's last word has left pair j, the pair has reported its id
       exactly when the frame was clipped at one of the pair's sources
     - ``pair0`` to ``pair3``
   * - ``chain_out_a``
     - ``out_first_o`` 2048 cycles after each frame's word 0 entered,
       ``out_valid_o`` for its 512 words, and at word 0 the frame's
       direction, tag, E and a flag equal to the OR of the pairs' reports of
       its id and the clipping of stages 9 to 11
     - ``output``

Each assertion was made to fail on commit a213914. The RTL faults were
applied to copies of ``rtl/`` by the mutant runner with a table of their own
(``MUTANTS_TABLE``), and the two contract faults to a copy of the
``fft_smoke`` bench. They are not rows of ``dv/mutants/mutants.tsv``, whose
rows are drawn at random. Every run failed, and a second run of the same
binary with ``+verilator+error+limit+1000`` logged the failing assertions of
``hwk_fft_chain_check`` listed below.

.. list-table:: Planted faults against ``hwk_fft_chain_check``
   :header-rows: 1

   * - Fault
     - Run
     - Assertions that failed
   * - ``PadDelay`` one cycle longer (``hwk_fft_pkg``), so every frame leaves
       after 2049 cycles
     - ``fft_smoke/basic``
     - ``chain_out_a``
   * - frame ids counted in steps of two (``hwk_fft_input``)
     - ``fft_smoke/basic``
     - ``chain_link_a`` on links 0 and 1, ``chain_record_a``
   * - exponent record one too high
     - ``fft_smoke/basic``
     - ``chain_record_a``, ``chain_out_a``
   * - metadata record taken from the port one cycle after word 0
     - ``fft_smoke/basic``
     - ``chain_record_a``, ``chain_out_a``
   * - each pair's odd-stage report sent with the id of the frame at the
       pair's output (``hwk_fft_pair``)
     - ``fft_smoke/basic``
     - ``chain_report_a`` of all four pairs, ``chain_report_done_a`` of
       pair 0
   * - each pair's odd-stage report dropped
     - ``fft_smoke/basic``
     - ``chain_report_done_a`` of pair 1
   * - output flag read from the next id (``hwk_fft_output``)
     - ``fft_smoke/basic``
     - ``chain_out_a``
   * - clipping of the early lanes after the first clipped word cleared
       instead of held (``hwk_fft_stage_even``)
     - ``fft/sat_lanes_s9``
     - ``chain_report_done_a`` of pair 0
   * - bench: one idle cycle at word 100 of a frame
     - ``fft_smoke/basic``
     - ``chain_in_frame_a``, ``chain_link_a`` on link 0, ``chain_record_a``
   * - bench: the first frame's word 0 in the cycle after reset is released
     - ``fft_smoke/basic``
     - ``chain_in_reset_a``, ``chain_in_frame_a``, ``chain_link_a`` on
       link 0, ``chain_record_a``

The checker takes the stage latencies and ``PadDelay`` from ``hwk_fft_pkg``,
as the proof wrapper does, so the longer pad line moved its link windows
too, and only the latency from port to port failed. A first version of the
metadata fault, the record's id taken from the next-id register, did not
fail, because that register still holds the frame's id in the cycle of the
record.

The part proofs above cover the blocks that carry the control record of a
frame (id, direction and schedule): the frame delay line of every stage and
of the pad line, the input part with its input buffer and the records it
sends, the reorder buffer, and the output part with its records by id and
their lookup at word 0. The windows that ``fft_output`` assumes are checked
only by the benches (``hwk_fft_output_check``), and ``fft_top``
(``output``) proves the same results of the output part without them. No
proof contains the arithmetic, so a stage that clips without raising its
flag, or a flag out of step with its word inside a stage's data path, is
left to the benches, which compare every output word, exponent and flag
with the bench's bit-accurate model.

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
verified class is the true class in either pass, the CL prompt after the half-cycle step
has a positive in-phase sum and a phase error below 1/16 cycle, and the
replica's composite code position at the newest epoch latch is within 0.5
chip of the signal's, taken modulo the whole CL code. The pass that verified
the class is reported (``FIGURE handover_pass``) and not checked, because the
acceptance allows two passes. A wrong class that passes verification in
pass 0 takes over at once, so it ends the run with a wrong verified class.

CL-slot sums of a search arm that the specification leaves undefined (an arm
not loaded at the epoch that began its sums, and the three arms not loaded in
CL verify) are not compared. The model marks them per dump and per
write-back, and a write-back's marks are taken from the mode its block ran
in, before the update of a dump in that block changes it. From the takeover
epoch on every arm's sums are defined and compared.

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
     - 20 of 20 found, 2 of them in pass 1, no wrong class verified (367
       CPU-s on the present model)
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
       the true class 34, CL code within 0.0002 chip, bit exact (36
       minutes of CPU). That run failed only an earlier check that a run
       without a planted class ends in pass 0, which the bench no longer
       makes. Not run again since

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
signal of the same PRN at the same C/N0. The seed draws the values below for
every satellite, and the log gives them in one line per pair
(``pair i: PRN p, L1 Doppler ..., true class c``).

.. list-table::
   :header-rows: 1

   * - Value
     - Range
   * - PRN
     - 1 to 32, no PRN twice in one run
   * - L1 Doppler
     - -3,000 to +3,000 Hz in steps of 1 Hz, with the L2 Doppler exactly
       60/77 of it
   * - True class
     - 0 to 74

The true class is placed as in the single handover. When pass 0 of a pair
starts, the bench moves that satellite's CL code by whole CM periods so that
the class at E0 is the drawn one. For pair i, L1 channel i + 1 is staged on
the C/A signal with a carrier error of up to 2 Hz and a code error of up to
0.05 chip. Channel 21 + i is staged in CM mode with aiding from it, a
carrier error of up to 2 Hz, a code error of up to 0.1 chip and a random
period count, as in the single handover. The held channel 0 finds sample
index 0. The L1 channels use the coefficient sets 0 and 1 of ``tb_loops``,
and the L2 sets, lock settings, ``HO_THR`` and ``JUMP_ROW`` are those of the
single handover, with V = 4.

With ``+l1_sync`` the L1 channel runs as a station runs it before its
partner's CL search. Its C/A signal carries data bits that change sign at
every bit edge, and ``LOCK_IQ_EXTRA`` holds x2 = 3 and xb = 4, the shifts
that the lock and sync specification gives for 20 ms dumps of both bands.
``LOCK_BS_MIN`` and ``LOCK_BS_CTRL`` keep their reset values (40 sign
changes, margin 8, 20 ms after bit sync). The L2 channel is installed only
when the L1 channel has declared bit sync and its newest six dumps are in
``LockPll``, and a pair whose L1 channel has not got there after 3,000 dumps
(``+l1_dumps``) ends as not found. The L1 sets of ``tb_loops`` have a
proportional carrier gain of 0.12 per 1 ms dump, which is 2.4 per 20 ms dump
and unstable, so with ``+l1_sync`` the L1 channel takes the L2 sets (0.3 per
20 ms dump) with an FLL gain of 0.16 per 20 ms dump in its pull-in set.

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
needs about 26 more. The 20 trials were first planned as four runs of five
pairs (seeds 410 to 413) on ten dumps of pull-in. The first two of those
runs showed that the pull-in at 38 dB-Hz, and in one trial a loss of lock
during the search, take longer, and that a run of five pairs then needs up
to 11,000 CPU-s (about 5.5 s of CPU per ms of signal for 1 to 2 s). That is
above the 7,200 s that ``make accept`` allows a run.

Each of the four runs is therefore split into five runs of one pair
(``design_trials_38db_s410_p0`` to ``design_trials_38db_s413_p4``).
``+pair=k`` draws the five satellites of the seed, leaves all of them in the
signal, and tracks pair k alone at two core cycles per sample. With
``+l1_sync`` such a run needs 0.9 to 1.2 s of signal before the L2 install
and at most 100 L2 dumps (2 s) after it. At the 1.9 s of CPU per ms of
signal of one pair this is estimated at up to 6,000 CPU-s, which has not
been measured. Note that the run limit is wall time, so on a machine that
gives a run half a core these runs do not fit.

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
     - passes (65 CPU-s on a loaded machine), no handover reached
   * - ``design_trials_38db_s410_p0`` to ``design_trials_38db_s413_p4``
     - accept
     - one pair of a five-pair seed at 38 dB-Hz, with ``+l1_sync``
     - not run

Before the split, ``design_trials_38db_s410`` was stopped after 5,840 CPU-s
with one of its five trials ended (class 34 verified in pass 0, true class
34, no difference from the model). ``design_trials_38db_s411`` was stopped
after 5,760 CPU-s with one trial ended (pair 3). Its pass 0 was started
again after a loss of lock, class 42 was verified (the true class at the
second search start), and from the dump at T on the write-backs of its L2
channel differed from the model in the VL arm's CL-slot sum (see below).
``s412`` and ``s413`` were not run. Those runs used the bench's earlier
draws, so the split runs do not repeat their satellites.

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
     - write-back of block 67378 with the VL arm's CL-slot sum
       (-4179, -8319), the same as the VE arm's
     - (-5003, -7319), the same as the E, prompt and L arms. Every other
       field matches, and blocks 67379 to 67389 differ in the same sum by
       the same amount (824, -1000)

The difference lies in the samples of block 67378 after the epoch. The VL
arm was not loaded in the last verification period, and a sample of it that
lagged the epoch on the last CL chip of period 66 kept its own chip, which
neither the specification nor the model defined. Such a sample now takes the
prompt's chip (interface specification, "Takeover load"). The unit case
``corr/l2_take_unloaded_s20`` runs takeovers with only the VE arm loaded
before them and checks every arm's sums from the takeover on. It failed
before the correction and passes after it.

Staged pair trials
~~~~~~~~~~~~~~~~~~

The CPU time of a top-level run goes into the design. A profile of
``loops_l2/tec_iono_fast_s16`` (``perf`` over 40 s of a running
simulation, which shares the harness, generator and models with
``tb_l2_handover``) put about 80% of the samples in the evaluation of the
design and about 14% in the Verilator runtime's arithmetic and scheduling.
The generator, the channel and back-end models and the scoreboard took less
than 8%, so no check was dropped to shorten a trial.

The runs ``pair_38db_s501`` to ``s520`` are design trials of one pair each
(``+pairs=1``) with ``+staged`` and ``+l1_sync``. The L1 channel starts on
the signal's code, Doppler and carrier phase and runs to bit sync and PLL.
The L2 channel is then installed on the signal's code, Doppler and carrier
phase with the random period count of a CM search. Pass 0 can start as soon
as the lock unit has closed the L2 channel's first C/N0 window and seen
three dumps in phase lock. The pull-in from carrier and code errors is left
to ``handover_38db_s4`` and the split five-pair runs. Each run judges its
one trial by the acceptance rule: the true class is verified in pass 0 or
pass 1, no wrong class reaches the takeover, and every dump, write-back,
latch, record and status read matches the model. The log gives the drawn
PRN, Doppler and true class, the L1 dump that completed the L1 staging,
every search start with the true class at its E0, and the outcome in
``FIGURE design_handover_found``. When a pass enters verification, the log
gives the winning class with its metric, the runner-up's metric and the
true class, and when verification ends, whether the winner was verified,
rejected, or left by a loss of lock. A true class that verification
rejected is then told apart from a wrong class that it caught.

The ``l1_trials`` run repeats the L1 staging of ``+l1_sync`` on the channel
and back-end models alone, one seed per trial, with a PRN, Doppler and code
phase drawn as in the design trials. It reports the dump that declared bit
sync, the dump at which the channel was ready for its partner, and, over
the next 60 dumps (two passes), the dumps out of ``LockPll`` and the error
of the written L1 carrier rate against the true Doppler. A run fails unless
every trial is ready and stays in ``LockPll``.

A trial ends 1.6 to 2.0 s into the signal and takes 1.3 to 1.4 s of CPU
per ms of signal at two core cycles per sample, half to two thirds of it
before the L2 install. Such a run fits the 7,200 s limit
only with most of a core. Under the kernel's autogroup scheduling, runs
started from one session share one CPU share on a machine that other
sessions load, so the runner starts every run in its own session.

Acquisition runs
----------------

Every ``acq_*`` run captures 20 ms of L1 (and of L2 in ``acq_length_one``)
at the lowest clock ratio the sample port allows (four core cycles per
sample), so a capture alone takes about 1.31 million core cycles. The CI
runs take 60 to 85 s of CPU each, above the usual CI budget, because the
capture cannot be shortened.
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
   * - ``acq_length_one``
     - CI
     - C/A searches of 1 ms in turn on one capture, with 500 Hz bins (PRN 1
       over 2 bins, PRN 1 and 8 over 3, PRN 8 over 4, PRN 8 and 20 over 5,
       PRN 1 and 20 over 6 with k_p = 6, PRN 20 over 2), PRN 1 at 50 dB-Hz
       and 500 Hz, PRN 20 at 47 dB-Hz and -500 Hz and PRN 8 absent. CM
       searches of one segment on PRN 5 at 50 dB-Hz follow, with 1000 Hz bins
       (3, 2, 4, 2 and 2 bins, windows of 1024 to 128 positions, two of them
       on noise alone). Every record and ``ACQ_RESULT`` must match the model,
       and on the signal the true bin, never bin 0, must win
     - 8,031 to 20,088 (C/A)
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

Aided CM pull-in runs
---------------------

``test_l2_pull_in`` (``tb_loops_l2`` for the acceptance runs, ``tb_loops``
for the CI run) tracks one satellite at 50 dB-Hz on several L1 channels at
once. Each L1 channel aids its own CM channel, and the CM channels are
installed in one block, each with its own carrier phase against the signal
and a common carrier error. With ``+cl`` the L2 channels are installed in CL
mode instead, and run the four-quadrant PLL and FLL from their first dump.
``+phases`` sets the number of phases n,
``+first`` and ``+pairs`` the phases that a run takes, ``+offset_mhz`` the
carrier error and ``+dumps`` the length of the run in L2 dumps. Phase k is
k/n cycle, and the upper half of the phases is moved by 1/(2n) cycle, because
phases half a cycle apart start a Costas loop alike. With n = 8 the eight
phases therefore fall on every sixteenth of the Costas range. The core clock
runs at 0.55 cycles per sample for every channel and the guide, and at no
fewer than 4, which leaves at least 10% spare in the correlator. ``+ratio``
sets it instead. The CI run uses 2.0, as the handover runs do, which halves
its cost. Below four core cycles per sample the ring streams can have gaps,
so the visits take longer, but the three channels of that run still make
every dump they are due, as the check of every dump against the model
shows.

The runs program the pull-in settings of ``program_l2_pull_in``:

.. list-table::
   :header-rows: 1

   * - Setting
     - Value
     - Reason
   * - Set 2 (``LockNone``, ``LockFll``)
     - C1 492 (shift 13), C2 2400 (shift 20), F2 1640 (shift 14)
     - K1 0.3 per dump, an FLL that removes half of the frequency error per
       dump, and K2 0.23 per dump, which leaves 0.08 after the FLL's share
       of the proportional step
   * - Set 3 (``LockPll``)
     - tracking gains of ``program_l2_loops``
     - unchanged
   * - ``LOCK_PLI``
     - fraction 205, filter shift 1
     - At the reset shift of 3 the large phase errors of the first 20 ms
       dumps keep the indicator low for about ten dumps after the loop has
       settled.
   * - ``LOCK_PLL_COUNT``, ``LOCK_CN0_WIN``
     - on 4, off 10, windows of 4 dumps
     - as in the other closed-loop runs

``LOCK_PLL_COUNT`` is one register for every channel, and the CL pull-in
below needs an on count of 3, so a station that pulls in CL channels runs
its CM pull-in with 3 as well. The rows named ``_pll3_``
(``l2_pull_in_1hz_low_pll3_s21`` to ``l2_pull_in_neg2hz_high_pll3_s22`` and
``l2_lock_pll3_s12``) repeat the four CM pull-in rows and ``l2_lock_s12``
with ``+pll_on=3``, which ``program_loops`` writes for the L1 and L2
channels alike.

With ``+cl`` the runs also program ``program_l2_cl_pull_in`` and install
the L2 channels with ``coef_set`` 2:

.. list-table::
   :header-rows: 1

   * - Setting
     - Value
     - Reason
   * - Set 4 (``LockNone``, ``LockFll``)
     - C1 492 (shift 13), C2 1800 (shift 20), F2 1230 (shift 14), the code
       gains of set 2
     - K1 0.3, K2 0.17 and an FLL that removes 0.375 of the frequency error
       per dump, chosen with the loop model for starts anywhere in the whole
       cycle
   * - Set 5 (``LockPll``)
     - a copy of set 3
     - unchanged
   * - ``LOCK_PLL_COUNT``
     - on 3, off 10
     - PLL one dump sooner after the indicator asserts

Every L2 dump, write-back, latch and record is compared with the model, and
the 60/77 split is checked at every epoch of every pair. A run fails when a
CM channel does not stay in ``LockPll`` from dump ``+pll_limit`` (10) to the
end, and it reports the dump from which each channel stays in PLL in
``FIGURE l2_pull_in`` (``FIGURE l2_pull_in_cl`` with ``+cl``). ``l2_lock_s12``
and its CL variant ``l2_lock_cl_s20`` write the settings of
``program_l2_pull_in``, and ``l2_lock_cl_s20`` installs its CL channel with
``coef_set`` 1 on them. The CL runs
use the same limit of 10 dumps and run 14 dumps, so that a channel that
misses the limit still shows when it reaches ``LockPll``. Phases half a
cycle apart are distinct for the four-quadrant loop, so the eight phases of
a CL run cover the whole cycle at the same points as a CM run.

The double-precision loop model gives the same sweep without the
correlator::

    python3 dv/env/hwk_loop_float.py --pull-in --pll-on 4 --cn0-window 2 \
        --offsets 1.0,-2.0 --pull-gains C2:2400:20,F2:1640:14 --pli-shift 1 --seeds 20

It runs the loop equations of both sets, the lock unit's phase-lock filter
and lock states with both counts of ``LOCK_PLL_COUNT``, and code lock after
the first C/N0 window, with ideal aiding and the noise of the given C/N0 on
each prompt. Without ``--pull-gains`` and ``--pli-shift`` it runs the
earlier settings. With ``--cl`` the phase and frequency discriminators are
four-quadrant, as on a CL channel, and ``--phases 64`` spreads the starts
over the whole cycle more finely than the runs do.

With ``--pli-hold`` the model runs the phase-lock filter and lock states
alone on the noisy prompts of a carrier with no phase error, for C/A dumps
of 1 ms and 20 ms and for CM dumps, and gives the share of dumps in
``LockPll`` for each filter shift of ``--hold-shifts``. The comparison of
the shifts in "Aided CM pull-in" of the results comes from it.

With ``--cn0-run`` the model runs the C/A channel of the ``cn0`` runs on
1 ms dumps from its staged carrier and code errors, for ``--seeds`` noise
seeds at ``--cn0``. The prompt, early and late arms take the correlation
of the generator's band-limited chips with the rectangular replica and the
signal-to-noise loss of its 4-bit levels, with the noise of the three arms
correlated as their spacing gives. The lock unit's indicator, lock states,
moment windows and code lock follow the lock specification in floating
point, and the estimates are averaged over the windows in force at the
100 Hz epochs of the testbench's measurement span. ``--l1-code`` and
``--l1-pull`` replace the code gains of both L1 sets and the gains of the
pull-in set.

Dual-frequency loops
--------------------

In the ``tec`` runs the L1 channel integrates 1 ms for the whole run,
because the signal carries no data bits and bit sync is never declared. It
reaches ``LockPll`` within its first 20 dumps and holds it, so in the
measurement window its dumps use coefficient set 1. That is the third-order
PLL (C1 492, C2 315 and C3 268 with shifts 10, 14 and 20) and the
carrier-aided DLL with D1 512 (shift 10) and D2 256 (shift 14), which at the
0.5 chip arm spacing are K1 0.125 and K2 0.0039 per dump. The aided CM
channel integrates 20 ms. Its sets 2 (``LockNone`` and ``LockFll``) and 3
(``LockPll``) hold the same gains, so its lock state does not change its
loops, except in the ``tec_track`` runs below. It runs a second-order PLL on
top of the 60/77 aiding and a second-order carrier-aided DLL. The runs write
``LOCK_IQ_SHIFT`` = 13, which keeps the noise-free 20 ms CM prompt (largest
1.09 x 10^8, 13,335 after the shift) inside 16 bits with a factor of two to
spare. At the reset shift of 8 the CM channel never gained code lock and
stayed in ``LockNone``, and the L1 C/N0 read 256 dB-Hz at times. With the
shift of 13 every L1 and CM dump of the window is in ``LockPll``.

Carrier aiding gives each code loop the carrier's Doppler, in which the
ionospheric term is an advance, while the code is delayed by the same term.
Each DLL therefore follows a code-carrier divergence rate of twice the
ionospheric rate, 0.02 chip/s on L1 and 0.033 chip/s on L2 in these runs. A
first-order loop would keep a ramp error of that rate times the dump length
over K1, which is 0.00016 chip on L1 and 0.0012 chip on L2 with the gains of
``tec_gains_s16``. Both DLLs have an integrator, so neither keeps a
steady-state error from the ramp.

``dv/env/hwk_loop_float.py`` is a double-precision model of both channels.
It runs the loop equations and coefficient sets of the tracking
specification with the lock states above, dumps where the replica enters a
new code period, applies each update from the block after the dump, takes
the L2 code aiding from the newest L1 update and follows the generator's
truth, ionospheric delay and advance included. With ``--log`` it takes the
truth, the install blocks and the staged errors from a run's log. Its
discriminators are ideal (Costas phase, the FLL's phase change and
early-minus-late over a triangular correlation), except that the CM slot's
early and late arms also take the CL chips beside each CM chip. With
``--sampled`` it sums the early and late arms over the samples with the
specified code dither, with ``--quantized`` the L1 arms take the
generator's 4-bit samples, and with ``--quantized-l2`` the CM arms do too.
It always leaves out the carrier table and the integer widths of the loop
filters.

The CM slot's early arm spends e1 of each CM chip on the CL chip before it,
and the late arm spends e1 on the CL chip after it. Summed over a CM period
these products are cross-correlations of the CM code with one of the 75
periods of the CL code, so they change from dump to dump. For the codes of
seed 16 they move the zero of the early-minus-late discriminator by 0.0039
chip rms (0.010 chip worst) at e1 = 0.5, and the L2 DLL with K1 0.55 passes
nearly all of it into the code phase. This comes from the L2C signal and
the specified CM-slot discriminator at that spacing, not from the RTL. The
disturbance falls in proportion to e1, and over five other random CM and CL
codes the model's worst L2 code error was 0.0040 to 0.0082 chip at e1 = 0.5
and 0.00055 to 0.0014 chip with the settings of ``tec_narrow_s16`` (e1 =
0.125, K1 0.4 and K2 0.08 per dump). A lower code gain at e1 = 0.5 passes
less of the disturbance, but it does not absorb the start error and the
divergence rate within 20 dumps.

The table gives the worst 100 Hz epoch of the measurement window (ten dumps
after 20 dumps of settling) in the model and in the RTL. Every RTL run
matched the model bit for bit in every dump, latch and record.

.. list-table::
   :header-rows: 1
   :widths: 28 12 15 15 15 15

   * - Figure (worst epoch, rms in parentheses)
     - Target
     - ``tec_gains_s16`` model
     - ``tec_gains_s16`` RTL
     - ``tec_narrow_s16`` model
     - ``tec_narrow_s16`` RTL
   * - L1 carrier (cycle)
     - 0.001
     - 0
     - 0.00016
     - 0
     - 0.00016
   * - L1 code (chip)
     - 0.002
     - 0.0023 (0.0011)
     - 0.0027 (0.0012)
     - 0.0023 (0.0011)
     - 0.0027 (0.0012)
   * - CM carrier (cycle)
     - 0.001
     - 0.000035
     - 0.00011
     - 0.000035
     - 0.00014
   * - CM code (chip)
     - 0.002
     - 0.0078 (0.0036)
     - 0.0078 (0.0037)
     - 0.0014 (0.00080)
     - 0.0019 (0.00084)
   * - Divergence residual (chip)
     -
     - 0.0071 (0.0044)
     - 0.0080 (0.0054)
     - 0.0023 (0.0011)
     - 0.0037 (0.0015)

Both runs install the CM channel with the L2 carrier gains C1 900 and C2 1500.
``tec_gains_s16`` keeps the arms at 0.5 chip with D1 900 and D2 1500 (K1
0.55 and K2 0.143 per dump). ``tec_narrow_s16`` places them at 0.125 chip
(``+l2_early=128``, two samples) with D1 1148 and D2 1469, which at that
spacing are K1 0.4 and K2 0.08 per dump. The model column is the model with
``--sampled --quantized``, which sums the early and late arms over the
samples with the specified code dither and, on L1, over the generator's
4-bit samples. The injected divergence changes by 0.0026 chip over each
window. With the ideal triangle (``--no-cross``) the model gives
0.000012 chip for the CM code of ``tec_gains_s16``, so its miss comes from
the CL chips alone. The model matches the RTL's CM code to within 0.0005
chip in both runs.

The L1 code error comes from the input. With the generator's noise off,
the 4-bit samples of the clean signal (amplitude 6, odd levels) carry a
quantization error that no noise dithers, and it changes the early and late
sums from one 1 ms dump to the next with the carrier's phase pattern on the
samples. The L1 DLL at K1 0.125 per dump passes it, and the RTL's L1 code
error changes by up to 0.0025 chip between 100 Hz epochs. The model with
``--quantized`` adds these samples to its L1 arms and gives 0.0023 chip
worst (0.0011 rms), against 0.00057 chip with unquantized samples. In the
same model an L1 code loop of D1 256 and D2 64 (K1 0.062 and K2 0.00098 per
dump) gives 0.0015 chip worst, and D1 128 and D2 32 (K1 0.031 and K2
0.00049 per dump) give 0.00086 chip. ``tec_l1_code_s16`` is
``tec_narrow_s16`` with that L1 code loop (``+l1_d1=128 +l1_d2=32``) and
meets every target in the RTL: L1 carrier 0.00017 cycle and code 0.0010
chip (0.00056 rms), CM carrier 0.00019 cycle and code 0.0019 chip (0.00084
rms), worst epochs. Its divergence residual is 0.0017 chip worst (0.0011
rms) against the injected change of 0.0026 chip, and it took 30
CPU-minutes. The divergence residual of ``tec_narrow_s16`` is mostly the
L1 code error.

In these runs the injected divergence changes by only 0.0026 chip over the
window, which is close to the residual. ``tec_iono_fast_s16`` repeats
``tec_l1_code_s16`` with the ionospheric rate raised tenfold
(``+iono_rate=0.1``, 0.1 chip/s on L1 and 0.165 chip/s on L2), so that the
divergence changes by 0.0259 chip over the same window of ten dumps, more
than ten times the code target. The Doppler rate stays at 5 Hz/s.

.. list-table::
   :header-rows: 1

   * - Figure (worst epoch, rms in parentheses)
     - Target
     - Model (``--log``)
     - RTL
   * - L1 carrier (cycle)
     - 0.001
     - 0
     - 0.000036 (0.000020)
   * - L1 code (chip)
     - 0.002
     - 0.00096 (0.00038)
     - 0.00096 (0.00039)
   * - CM carrier (cycle)
     - 0.001
     - 0.000035
     - 0.000085 (0.000029)
   * - CM code (chip)
     - 0.002
     - 0.0014 (0.00084)
     - 0.0021 (0.00092)
   * - Divergence residual (chip)
     -
     - 0.0011 (0.00069)
     - 0.0017 (0.00082)

Between the first and the last epoch of the window the injected divergence
grows by 0.02458 chip and the recovered divergence by 0.02386 chip. The
recovered change is taken from the epoch errors that the run prints, and it
reproduces the run's own residual figures. The CM code error swings from
+0.0009 chip before the window to -0.0021 chip at the fourth epoch of the
window and back to -0.0004 chip at its end, so the run misses the code
target by 0.00008 chip. Every dump, latch and record matches the model bit
for bit. Without ``--quantized-l2`` the loop model leaves the L2 samples
unquantized, and its CM code error is 0.0007 chip below the RTL's. With
``--quantized-l2`` the CM arms also take the generator's 4-bit samples, and
the model gives 0.00196 chip at the fourth epoch (0.00086 rms), within
0.00012 chip of the RTL, so the gap comes from the quantization of the
noise-free L2 input. At this rate the model with its default
truth (no ``--log``) gives 0.0035 chip for the L1 code, because the
quantization error of the clean 4-bit samples changes as the code slides
against the carrier. The run's own truth gives 0.00096 chip, as in the RTL.
The run took 1,812 CPU-s.

``tec_iono_fast_dll_s16`` keeps the signal, the ionospheric rate and the
ten-dump window of ``tec_iono_fast_s16`` and changes two host settings,
chosen with the loop model (``--sampled --quantized --quantized-l2``). The
CM code loop runs at D1 574 and D2 367 (K1 0.2 and K2 0.02 per dump), and
the window starts after 35 L2 dumps instead of 20. The lower gains pass less
of the CL chips' disturbance and of the quantization error into the code
phase, and the loop needs the extra dumps to absorb the start error and the
divergence rate. In the model no epoch from the 35th to the 80th L2 dump has
a CM code error above 0.0011 chip, so the result does not depend on which CL
periods fall in the window. The injected divergence still changes by 0.0259
chip over the window.

.. list-table::
   :header-rows: 1

   * - Figure (worst epoch, rms in parentheses)
     - Target
     - Model (``--log``)
     - RTL
   * - L1 carrier (cycle)
     - 0.001
     - 0.000047
     - 0.000051 (0.000021)
   * - L1 code (chip)
     - 0.002
     - 0.0010 (0.00037)
     - 0.0011 (0.00039)
   * - CM carrier (cycle)
     - 0.001
     - 0.000026
     - 0.00011 (0.000056)
   * - CM code (chip)
     - 0.002
     - 0.0011 (0.00043)
     - 0.0010 (0.00039)
   * - Divergence residual (chip)
     -
     - 0.0022 (0.0012)
     - 0.0021 (0.0010)

Between the first and the last epoch of the window the injected divergence
grows by 0.02458 chip and the recovered divergence by 0.02329 chip. The
worst residual (-0.0021 chip, when the injected change has reached 0.0181
chip and the recovered change 0.0161 chip) falls at the 15th epoch, the
epoch of the worst L1 code error (-0.0011 chip). The CM code error is
largest at the first epoch of the window (-0.0010 chip). Every dump, latch
and record matches the model bit for bit. The run took 2,434 CPU-s.

C1 and D1 use shift 13, and C2 and D2 shift 20. A model row is reproduced
from the run's log, for example::

    python3 dv/env/hwk_loop_float.py --log build/tests/loops_l2/tec_narrow_s16.log \
        --gains C1:900:13,C2:1500:20,C3:0:0,D1:1148:13,D2:1469:20 --l2-early 0.125 \
        --sampled --quantized

It takes about two CPU-minutes with ``--sampled`` and seconds without.
``--no-cross`` gives the ideal triangle on the CM slot, ``--l1-code``
replaces the L1 code gains, ``--l1-track-code`` and ``--l2-track`` replace
the gains of the tracking sets 1 and 3 alone, ``--doppler`` sets the L1
Doppler of the default truth, and ``--trace`` prints every epoch and L2
dump.

Sub-sample phase of the chip edges
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

At the nominal code rate a chip is exactly 16 samples, so every chip edge of
a dump falls at the same phase within a sample. With the noise off, the
4-bit samples of an edge's ramp are not dithered by noise, and the zero of
the early-minus-late discriminator depends on that phase.
``hwk_loop_float.py --edge-bias`` sums the arms over 64 sub-sample phases
(each the mean of four carrier phases) and gives the code error at the zero:
up to 0.0085 chip on C/A (PRN 13, arms at 0.5 chip) and 0.0072 chip on CM
(arms at 0.125 chip), as a sawtooth with three teeth a sample. With the
noise of the L1 steady-state runs (85 dB-Hz, sigma 1 level,
``--noise-sigma 1 --cn0 85``) the C/A error is at most 0.0013 chip and
smooth. The code Doppler slides the edges across the samples by one
sample in 96.25/|D| s for an L1 Doppler D, on both bands. A code loop
averages the error only where that slide is fast compared with the loop,
and no loop averages it at zero Doppler, where the edges do not move.
``--edge-bias`` also drives a linear model of the tracking set's code loop
with the error at each Doppler of ``--dopplers``.

The ``tec_track`` runs use tracking sets with narrow code loops, chosen
with the model: the L1 tracking set 1 has D1 64 (shift 12) and D2 128
(shift 22), K1 0.0039 and K2 7.6e-6 per 1 ms dump, and the CM tracking set 3
has D1 224 (shift 13) and D2 55 (shift 20), K1 0.078 and K2 0.0030 per
20 ms dump at 0.125 chip. Both have a natural frequency of 2.8 rad/s and a
damping of 0.71. The L1 pull-in set 0 has the first-order DLL of D1 512
(K1 0.125) and D2 0, so that it leaves no charge in the code integrator
when the channel enters ``LockPll`` after about 20 ms, and the CM pull-in
set 2 keeps the code gains of ``tec_narrow_s16``, which settle within the
19 dumps before ``LockPll``. The narrow loops then absorb the
code-carrier divergence rate and the start errors in about 1.3 s (about
2.5 s with the fast ionospheric term), so the window starts after 75 L2
dumps (125 with the fast term). The runs pass
``+l1_d2=0 +l1_track_code=64:12:128:22 +l2_track_code=224:13:55:20`` with
the CM settings of ``tec_narrow_s16``, and ``+doppler`` fixes the L1 Doppler.

The model in ``tec`` mode (``--sampled --quantized --quantized-l2``, PRN
1, 5 Hz/s, 0.01 chip/s of ionospheric rate, window from the 75th to the
125th L2 dump) gives these worst epochs:

.. list-table::
   :header-rows: 1

   * - L1 Doppler (Hz)
     - 0
     - 50
     - 100
     - 150
     - 200
     - 300
     - 405
     - 700
     - 1032
     - 2257
     - 4000
   * - L1 code (chip)
     - 0.0037
     - 0.0058
     - 0.0034
     - 0.0024
     - 0.0019
     - 0.0013
     - 0.0010
     - 0.00072
     - 0.00058
     - 0.00038
     - 0.00040
   * - CM code (chip)
     - 0.0035
     - 0.0016
     - 0.0022
     - 0.0014
     - 0.00093
     - 0.0012
     - 0.00072
     - 0.00050
     - 0.00040
     - 0.00040
     - 0.00030

At -405 and -1032 Hz it gives 0.00071 and 0.00046 chip on L1 and 0.00046
and 0.00034 chip on CM. With the fast ionospheric term and the window from
the 125th to the 150th dump it gives 0.0013 and 0.00073 chip on L1 and
0.0016 and 0.00030 chip on CM at 405 and 1032 Hz. The settings of
``tec_l1_code_s16`` (L1 K1 0.031 in both sets, CM K1 0.40 in both) give
0.0055 chip on L1 and 0.0032 chip on CM at 405 Hz and 0.0026 and 0.0016
chip at 1032 Hz (window from the 20th to the 45th dump). The row is
reproduced with, for example::

    python3 dv/env/hwk_loop_float.py --doppler 405 --settle-dumps 75 --measure-dumps 50 \
        --gains C1:900:13,C2:1500:20,C3:0:0,D1:1148:13,D2:1469:20 --l2-early 0.125 \
        --l1-code D1:512:10,D2:0:0 --l1-track-code D1:64:12,D2:128:22 \
        --l2-track D1:224:13,D2:55:20 --sampled --quantized --quantized-l2

The RTL runs, on commit 635a0c9, draw PRN 24, CM and CL codes and a
Doppler rate of -5 Hz/s from seed 16. Every dump, latch and record matched
the model bit for bit in each of them.

.. list-table::
   :header-rows: 1

   * - Run
     - L1 Doppler (Hz)
     - Window (L2 dumps)
     - L1 code (chip, worst and rms)
     - CM code (chip, worst and rms)
     - Carriers (cycle, worst L1 and CM)
     - Result
     - CPU-s
   * - ``tec_track_s16``
     - 1675
     - 75 to 85
     - 0.00073, 0.00062
     - 0.00022, 0.00015
     - 0.000045, 0.00016
     - passes
     - 5,792
   * - ``tec_track_dop405_s16``
     - 405
     - 75 to 100
     - 0.00079, 0.00034
     - 0.00045, 0.00022
     - 0.000050, 0.000086
     - passes
     - 7,030
   * - ``tec_track_dop1032_s16``
     - 1032
     - 75 to 100
     - 0.00070, 0.00035
     - 0.00042, 0.00016
     - 0.000041, 0.00015
     - passes
     - 6,931
   * - ``tec_track_dop200_s16``
     - 200
     - 75 to 125
     - 0.0012, 0.00041
     - 0.0014, 0.00040
     - 0.000033, 0.000082
     - passes
     - 8,944
   * - ``tec_track_dop100_s16``
     - 100
     - 75 to 125
     - 0.0030, 0.00096
     - 0.0033, 0.0012
     - 0.000033, 0.000086
     - fails (known)
     - 8,762
   * - ``tec_iono_fast_track_s16``
     - 1675
     - 125 to 135
     - 0.0015, 0.0012
     - 0.00062, 0.00049
     - 0.000031, 0.000024
     - passes
     - 9,672
   * - ``tec_l1_code_dop405_s16``
     - 405
     - 20 to 45
     - 0.0040, 0.0014
     - 0.0039, 0.0015
     - 0.00011, 0.00013
     - fails (known)
     - 3,176

The last run has the settings of ``tec_l1_code_s16``, which met the targets
at 1675 Hz. The divergence residual is 0.00033, 0.00051, 0.00051 and 0.0017
chip worst in the four runs that pass at the slow ionospheric rate, and
0.00028 chip in ``tec_iono_fast_track_s16`` against an injected change of
0.0259 chip. Its L1 code error is mostly a steady 0.0012 chip that the code
integrator is still taking from the fast divergence rate.

L2 code bias runs
-----------------

``test_l2_code_bias`` in ``tb_loops_l2`` installs an aided L2 channel in CM
mode, or in CL mode with ``+cl``, on a noise-free 85 dB-Hz signal at zero
Doppler, beside a tracking L1 channel. The channel starts with a random
carrier phase and 0.05 chip of code error. After 12 dumps the signal's code is
moved by a quarter sample at each step after the first, and the code error of
every write-back is averaged over 3 dumps that begin 5 dumps after the step.
The worst mean is the figure, against 0.002 chip, and the L2 channel must be
in PLL at the end.

Two settings keep the figure on the discriminator and the replica:

- ``LOCK_IQ_SHIFT`` is 13. The 20 ms prompt of this signal is about 2^27, so
  at the reset shift of 8 the lock unit's scaled prompt saturates about
  16-fold and the phase-lock indicator needs a phase error below about 1
  degree ("Phase-lock indicator" in the lock specification). With the reset
  shift a CL channel stayed in the FLL state for the whole of an earlier run.
- The code loop is first order, with D2 = 0 and D1 = 983 x 2 (1 - e1) for an
  early spacing of e1 chip, which is about 0.6 per dump. With carrier aiding
  at zero Doppler a code integrator has nothing to track. With D2 = 168 the
  charge it took from the install error and from each step decayed over about
  37 dumps and was read as a bias of up to -0.0024 chip in that earlier run.

.. list-table::
   :header-rows: 1
   :widths: 30 30 40

   * - Run
     - Stimulus
     - Result
   * - ``loops_l2/l2_code_bias_cl_s15``
     - CL, arms at 0.5 chip, four delays
     - fails, -0.002393, -0.001800, -0.000069 and 0.000503 chip, PLL from
       dump 7 of 44 (see "Open failures")
   * - ``loops_l2/l2_code_bias_cm_frac_s17``
     - CM, arms at 0.2 chip, four delays
     - passes, -0.000010, -0.000118, 0.000718 and -0.001188 chip, PLL from
       dump 17 of 45 (46 minutes of CPU)
   * - ``loops_l2/l2_code_bias_cl_frac_s18``
     - CL, arms at 0.2 chip, two delays
     - passes, -0.000091 and 0.000663 chip, PLL from dump 19 of 29 (31
       minutes of CPU)

Scintillation run
-----------------

``loops_l2/scint_cl_s19`` tracks one satellite at 45 dB-Hz on L1 and on an
L2 channel installed directly in CL mode with aiding from L1, with the L2
gains chosen above. The CL channel runs the pure PLL on the four-quadrant
discriminator, whose capture is half a cycle. ``loops_l2/scint_cm_s19``
(``+cm``) runs the same signal on an aided CM channel with the Costas
discriminator, whose capture is a quarter cycle. Both runs use C/N0 windows
of 4 dumps and set these registers once the L1 channel holds PLL:

.. list-table::
   :header-rows: 1

   * - Setting
     - CL run
     - CM run
     - Reason
   * - L1 pull-in set (set 0)
     - tracking gains of set 1
     - tracking gains of set 1
     - In the fade the 1 ms C/A dumps have an SNR near one, and the pull-in
       FLL would follow noise into the L2 aiding.
   * - ``LOCK_CODE_THR``
     - on 24, off 21 dB-Hz
     - on 24, off 21 dB-Hz
     - A CM or CL prompt holds half the L2 power and reads 27 dB-Hz in the
       fade.
   * - ``LOCK_CODE_COUNT``
     - 2
     - 2
     - A window over an edge of the fade reads far below either side, and
       the whole windows inside the fade restart the count.
   * - ``LOCK_SLIP_THR``
     - 1/4 cycle
     - 1/8 cycle (reset value)
     - half the capture of the discriminator

After 12 dumps of settling the runs check:

- The standard deviation of the L2 carrier phase error at the 100 Hz epochs
  of the next 10 dumps is within 15% of that of a double-precision twin of
  the same loop (``float_l2_track`` in the bench). The twin correlates the
  same recorded L2 samples with an exact replica in the slot of the mode
  (CL slot for CL, CM slot for CM), forms the same discriminator
  (four-quadrant atan2 for CL, Costas for CM) and the normalized
  early-minus-late, runs the same second-order carrier loop and
  carrier-aided code loop with the same gains and updates from the block
  after each dump, and takes its aiding from the model's L1 updates. Both
  errors are taken against the generator's truth, about their circular mean
  on the discriminator's span (one cycle for CL, half a cycle for CM).
- A 15 dB fade of 200 ms on both bands, one dump after that window, leaves
  the carrier within a quarter cycle of the window's mean error at every
  epoch until the step. The error is taken in whole cycles from the
  integer and fractional carrier phase, so a slip of one cycle is seen. No
  L2 record from the window up to the step has the slip flag.
- A carrier step past the capture (0.65 cycle for CL, 0.3 cycle for CM),
  2000 samples after the start of an L2 dump and 10 dumps after the fade,
  raises the slip flag by the discriminator step rule. The flag must be in
  the record of the first epoch at or after the end of that dump, which is
  the epoch that the lock specification names for it ("Slip events"). Eight
  dumps after the step the carrier must sit a whole cycle (CL) or half a
  cycle (CM) away from the stepped signal, within 0.1 cycle, which shows
  that the step was past capture.
- Every epoch from the window on has an L2 record in the installed mode
  with a prompt, 163,680 samples after the one before, and every record
  matches the model bit for bit.

The 10 dumps between the fade and the step let the lock state return to
PLL after the C/N0 windows that hold the fade. The run is shortened for
development with ``+settle_dumps``, ``+window_dumps``, ``+fade_ms``,
``+recover_dumps`` and ``+after_dumps``.

Both runs were run to completion on seed 19 (56 CPU-minutes each). The CL
run below is with ``LOCK_CODE_COUNT`` at 2. The CM run was last made before
that setting, and its slip flag in the fade comes from the single-window rule
explained below.

.. list-table::
   :header-rows: 1

   * - Check
     - ``scint_cl_s19``
     - ``scint_cm_s19``
   * - Phase error standard deviation, design against twin
     - 0.00842 and 0.00785 cycle, ratio 1.073
     - 0.00681 and 0.00625 cycle, ratio 1.089
   * - Worst carrier error in the fade and up to the step
     - 0.157 cycle
     - 0.151 cycle
   * - Slip flag from the window up to the step
     - passes, no flag, code lock and PLL held
     - failed: code lock and PLL held, but the discriminator step rule set
       the flag in the record of epoch 9333026
   * - Carrier after the step, against the stepped signal
     - 1.040 cycle away
     - 0.538 cycle away
   * - Slip flag of the step
     - in the record of epoch 14898146, the first after the dump at
       14742445
     - in the same record
   * - L2 records from the window on
     - 104, no gap, all with a prompt, all bit exact
     - 104, no gap, all with a prompt, all bit exact

The slip flag in the fade does not come from the carrier. The C/N0 window of
dumps 22 to 25 holds the start of the fade (most of dump 23 and all of
dumps 24 and 25) and reads 20.5 dB-Hz on CL (19.7 dB-Hz on CM), below the
code-lock loss threshold of 21 dB-Hz. Code lock clears, the lock state
falls from PLL to none, and the rule "Loss of phase lock" raises the slip
event. The moment estimator takes the power change inside its window for
noise. Without noise, its formula gives 14 dB-Hz for a window with two of
four dumps 15 dB down and zero for three, so no loss threshold above zero
avoids the flag once a fade fills more than half of a window. With
``LOCK_CODE_COUNT`` at 2 the CL run reads 20.5 dB-Hz for the window of dumps
22 to 25, 32.6 dB-Hz for the window of dumps 26 to 29, which lies inside the
fade and restarts the count, and 24.4 dB-Hz for the window over the fade's
end. Code lock and PLL hold, and no record carries the slip flag. The CM
run with the count holds code lock and PLL as well, but its Costas phase
error moves by 0.139 cycle between dumps 26 and 27, past the test's step
threshold of 1/8 cycle, so the discriminator step rule flags that dump.

``loops_l2/scint_cm_slip3_s19`` is the CM run with ``LOCK_SLIP_THR`` at 3/16
cycle (``+slip_threshold=12288``). It passes every check above. Phase jitter
and the worst carrier error in the fade are those of ``scint_cm_s19``
(0.006808 against 0.006250 cycle, ratio 1.089, and 0.151 cycle). No record
from the window up to the step has the slip flag, and code lock and PLL
hold. The largest change of the Costas phase error from one dump to the next
between the window and the step is 0.1385 cycle (dumps 26 and 27). The step
past capture moves it by 0.191 cycle (-0.0126 to -0.2036 cycle) and flags
the record of epoch 14898146, the first after the dump that holds the step.
The carrier settles 0.538 cycle from the stepped signal. All 104 L2 records
from the window on are present, carry a prompt and match the model. The
margin on the step side is 0.0035 cycle, so the threshold separates the two
events on this seed only narrowly. The run took 3,305 CPU-s.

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
       bit. The test's L2 gains are still settling at both windows, and the
       CL chips in the CM slot's arms at 0.5 chip move the CM code from
       dump to dump (see "Dual-frequency loops"), so these runs fail on the
       test's settings and not on the design.
   * - ``loops_l2/tec_gains_s16``
     - The L1 code error reaches 0.0027 chip (0.0012 rms) from the 4-bit
       quantization of the noise-free input, and the CM code error 0.0078
       chip from the CL chips in the CM slot's arms at 0.5 chip. The loop
       model reproduces both.
       Every dump, latch and record matches the model bit for bit.
   * - ``loops_l2/tec_narrow_s16``
     - The L1 code error reaches 0.0027 chip (0.0012 rms) from the 4-bit
       quantization of the noise-free input, which the loop model
       reproduces. The CM channel with its arms at 0.125 chip
       meets both targets. Every dump, latch and record matches the model
       bit for bit.
   * - ``loops_l2/scint_cm_s19``
     - A 15 dB fade of 200 ms at 45 dB-Hz must not slip the loop. With
       ``LOCK_CODE_COUNT`` at 2 code lock and PLL hold through the fade and
       the carrier stays within 0.151 cycle of its lock point, but the
       Costas phase error of one faded dump moves by 0.139 cycle (0.025 to
       -0.114), past the test's discriminator step threshold of 1/8 cycle,
       so the step rule sets the slip flag in the record of epoch 9333026.
       The 0.3-cycle step past capture moves it by 0.191 cycle. With the
       threshold at 3/16 cycle the same run passes
       (``loops_l2/scint_cm_slip3_s19``, see "Scintillation run").
   * - ``loops_l2/tec_iono_fast_s16``
     - The CM code error reaches 0.0021 chip against 0.002 at one epoch of
       the window, while every other figure meets its target and every
       record matches the model (see "Dual-frequency loops"). The loop
       model gives 0.0020 chip at the same epoch once it also quantizes the
       L2 samples. ``tec_iono_fast_dll_s16`` meets the targets with a
       slower CM code loop and a later window.
   * - ``loops_l2/l2_code_bias_cl_s15``
     - The CL channel with arms at 0.5 chip misses 0.002 chip at the first
       two of four delays (-0.00239 and -0.00180 chip) and matches the model
       bit for bit. On the noise-free signal its code discriminator moves by
       several thousandths of a chip from dump to dump. Arms at 0.5 chip take
       half of their CL-slot sums from the neighbouring CM chips, whose
       cross-correlation with the CL code changes with each CM period, so a
       3-dump window may not average it out. This cause was not examined.
