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

``tb_top``, ``tb_loops`` and ``tb_acq_track`` share one harness
(``dv/top/hwk_top_harness.svh``) with the DUT, the AXI memory, the monitors,
the model feed and the end of run. ``tb_loops`` and ``tb_acq_track`` add the
back-end model behind the channel models.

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
       dump bursts against a fast and a slow scheduler port, and reset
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
     - 0x2, capturing only. The interface specification (section "Resets")
       requires the mark in that cycle, because the sample-loss flag is set
       from the synchronized sample reset. The read still gives 0x2 on the
       main line with that change and with the CM search merged.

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
