Test plan
=========

Every bench is self-checking and takes its seed from ``+seed=N``. Expected
values come from the transaction-level reference model in ``dv/env`` (the
channel model ``hwk_model_pkg`` and the back-end model ``hwk_model_be_pkg``),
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
       channels at the true clock ratio, overrun with too many channels, a
       commit for a future block on a tracking channel with late and double
       commits refused, records in a host ring through an AXI slave with
       backpressure and error responses, a full ring, resets of each domain
       in mid-traffic with an access in the first cycle after each, and FIFO
       overflow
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
       overrun
   * - ``tb_be_model``
     - ``hwk_be_top``
     - Every control write, lock input and output, and epoch field against
       the back-end model
   * - ``tb_be_smoke``, ``tb_be_lock``
     - ``hwk_be_top``
     - Loop arithmetic, installs with aiding on and off, hold, stale entries,
       dump bursts and reset
   * - ``tb_disc_cordic``, ``tb_disc_quot``, ``tb_loop_aid``
     - CORDIC, divider, 60/77 split
     - Bit-exact against the document's arithmetic and error bounds against
       real-number functions
   * - ``tb_lock``
     - ``hwk_lock_top``
     - Lock indicators, C/N0 against an independent computation, bit sync
       bins, slips
   * - ``tb_sp``
     - ``hwk_sp_top``
     - Ring contents and streams at clock ratios from 4 upward, overflow,
       histograms, each reset alone
   * - ``tb_code``
     - code generators
     - First chips of PRN 1 to 37, CM and CL initial and end states, CL
       rollover by jump-ahead (IS-GPS-200, Tables 3-Ia, 3-IIa and 3-IIb)
   * - ``tb_regs``
     - ``hwk_regs_top``
     - AXI4-Lite timing, decode, SLVERR, interrupt status races
   * - ``tb_meas``, ``tb_dma``
     - ``hwk_meas_top``, ``hwk_dma_top``
     - Record sets and the view, epoch scheduling and refusals, ring
       pointers, full ring and FIFO, error responses, reset under traffic

Cases not yet covered
---------------------

The following cases are planned and have no test because the logic they
need is not built. They are also in the README's known-issues list.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Case
     - Test to write
   * - Noncoherent sums across frame exponents
     - Two milliseconds of equal signal power whose wiped-off frame peaks lie
       on both sides of a power of two must add with equal weight.
   * - Snapshot release
     - A capture repeated without a search, and a CM search after an L1 search
       on one snapshot, with the release command refused while a search runs.
   * - Capture and epoch on one sample
     - Snapshot and epoch latches in one block, and a CM window taken from the
       L1 latch with epochs at 100 Hz.
   * - FFT error vector magnitude
     - Against NumPy spectra at three input levels spanning 24 dB.
   * - CL handover
     - Correct phase found at every CL phase class, including 74, at 38 dB-Hz.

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
