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

``tb_top`` and ``tb_loops`` share one harness (``dv/top/hwk_top_harness.svh``)
with the DUT, the AXI memory, the monitors, the model feed and the end of
run. ``tb_loops`` adds the back-end model behind the channel models.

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
   * - ``tb_loops``
     - ``hwk_top``
     - Closed-loop C/A tracking against the channel and back-end models,
       pull-in, lock, bit synchronization and the slip flag on a phase step,
       an epoch early in a block with a dump later in the same block (DR3),
       aided CM pull-in and lock with the 60/77 split checked at every epoch,
       aiding turned off and on and the L1 channel reassigned under a
       running L2 channel (DR7), the L2 code bias on CM and CL, and a
       noise-free dual-frequency run with an ionospheric term
   * - ``tb_corr``
     - ``hwk_corr_top``
     - Random visits of several channels on both bands against the channel
       model, dumps at every offset, coincident events, pending and current
       updates, one-time steps, aiding wraps, CL search and verify loads,
       backpressure, ring gaps and resets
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
       the back-end model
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
       asserts reaching a ring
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
       clipping and clean schedules, and resets in mid-frame. EVM against
       NumPy spectra at three levels (see the FFT specification, section
       "Reset schedules"), and the search for the reset schedules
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
       budget is the long run ``acq_smoke/budget``.

Cases not yet covered
---------------------

The following cases are planned and have no test because the logic they
need is not built. They are also in the README's known-issues list.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Case
     - Test to write
   * - Snapshot release
     - A CM search after an L1 search on one snapshot. The CM search is not
       built, so only its refusal is tested.
   * - Capture and epoch on one sample
     - The snapshot latches against the epoch latches of the same block, and a
       CM window taken from the L1 latch with epochs at 100 Hz.
   * - Acquisition handover
     - A PRN found by a search is staged at its reported lag and bin and
       must pull in under closed-loop tracking.
   * - CL handover
     - Correct phase found at every CL phase class, including 74, at 38 dB-Hz.
   * - Aiding mid-track
     - Aiding switched on and off and the L1 channel reassigned, with the
       60/77 invariant checked on every sample.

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

Acquisition failures
--------------------

The following failure is open and listed in ``dv/tests/known_issues.list``.

.. list-table::
   :header-rows: 1
   :widths: 34 33 33

   * - Stimulus
     - Expected
     - Seen
   * - ``SNAP_STATUS`` read in the first cycle after a sample reset that
       fell during an L1 capture ends (``acq_resets``)
     - L1 capturing and L1 invalid (0x6)
     - 0x2, capturing only. The sticky sample-loss flag that marks the
       capture invalid rises with the first pair after the reset, because
       pairs captured after the reset asserts are discarded. The
       specification does not say in which cycle the mark must show.

Open failures
-------------

Runs that fail against the specification stay in their lists and are named
in ``dv/tests/known_issues.list``.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Run
     - Failure
   * - ``loops/l2_aid_switch_s13``
     - Turning aiding off and on again through L1 installs steps the L2
       carrier rate by -2.60 Hz and -1.79 Hz, measured from the carrier phase
       of the blocks on either side of the effective block, against a limit
       of 0.01 Hz. The model and the RTL agree bit for bit. Both recompute
       R2 from W2 alone, as the specification's rule for turning aiding off
       and on says, which leaves out the proportional term (C1 e_p) of the
       last L2 update. With the test's gains that term is about 1.6 Hz at an
       L2 phase error of 0.1 cycle, which matches the size of the steps, but
       the term itself was not printed. The 60/77 split and the reassignment
       of the L1 channel pass in the same run.
   * - ``loops/tec_s16``, ``loops/tec_long_s16``
     - The aided CM channel misses 0.001 cycle and 0.002 chip in the
       noise-free dual-frequency run (worst 0.0018 cycle and 0.0069 chip
       after 20 L2 dumps of settling). The code error does not fall with a
       longer settle, and the RTL matches the model bit for bit, so the
       test's code loop gains against the ionospheric divergence are the
       likely cause. This has not been shown either way.
