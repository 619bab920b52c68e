# Hawick-GNSS baseband

Hawick-GNSS is a dual-frequency GPS baseband for ionospheric and scintillation
monitoring stations. It takes 4-bit complex L1 and L2 samples on the front
end's sample clock and tracks 20 L1 C/A and 20 L2C channels in one
context-switched correlator on a 533 MHz core clock. Measurements are latched
on one common epoch and delivered through AXI4-Lite registers and an AXI4
write master into host rings. A 2048-point FFT engine searches 20 ms
snapshots for cold-start acquisition. The RTL is SystemVerilog for ASAP7.

```
 L1/L2 4-bit I/Q ──► hwk_sp ──────────────► hwk_corr ◄──────► hwk_sched
 (clk_sample)        CDC FIFOs,             2 samples/clk,     rounds, contexts,
                     2 ms rings,            5 arms, NCOs,      staging, install,
                     histograms             dumps, latches     interlock
                        │                      │        ▲
                        │ pair stream          ▼        │ control-context updates
                        ▼                   hwk_be: discriminators, loop filters,
                     hwk_snap                  │     lock and sync, CL handover
                     20 ms per band,           ▼
                     2.048 Msps            hwk_meas ──────────┐
                        │                                     ▼
                        └──► hwk_acq ◄──► hwk_fft          hwk_dma ──► AXI4 master
                             search,      2048-point,         ▲        irq_o
                             peaks        4 samples/clk       │
                               └──────── acquisition records ─┘
 AXI4-Lite ──► hwk_regs ──► local register bus to every unit
```

## Features

What is built and tested:

- Sample port with per-band CDC FIFOs, 2 ms rings (128 blocks of 256 samples
  per band), level histograms, FIFO overflow and sample-loss flags, separate
  core and sample resets, and no pair written into a ring after a sample
  reset asserts.
- Context-switched tracking engine for 40 channels: rounds in ascending
  channel order, prefetch and write-back of control and dynamic contexts,
  at most 4 idle cycles between visits, the dump interlock, the ring-validity
  check that halts a channel with its overrun flag, and channel start at a
  chosen block through staging and commit, with the refusal rules.
- Correlator at two samples per clock: carrier NCO with 32-bit fraction and
  32-bit cycle count, 256-entry carrier table with sample-index dither, code
  NCO with per-arm chip-count dither, five complex arms with CM and CL slot
  sums, dumps and latches at any sample, the mod-77 aiding remainder,
  pending rate updates by effective block, one-time steps, and CL search
  loads at CM epochs.
- C/A Gold codes for PRN 1 to 37, the loadable 27-stage CM/CL LFSR with
  polynomial and reset states from registers, and the GF(2) jump unit.
- Tracking back end at one queue entry every 16 cycles: pipelined CORDIC for
  atan2 and magnitude, Costas and four-quadrant PLL discriminators,
  normalized early-minus-late, cross-dot FLL, FLL-assisted third-order PLL
  and carrier-aided DLL, exact 60/77 L1 aiding of L2 with the remainder
  carried, and control-context updates with effective blocks.
- Lock and sync: phase-lock indicator without division, C/N0 from prompt
  moments, C/A bit synchronization by a 20-bin histogram, slip flags, and the
  CL handover sequencer (75 hypotheses over 19 CM periods on the four
  non-prompt arms, verification against the CM prompt power and the
  runner-up, takeover, the half-cycle step, a second pass and the
  handover-failed state). The sequencer is tested on its own bench only,
  and the correlator's CL takeover load that it drives has no test yet.
- Measurement epochs from 1 to 100 Hz latched on one sample index for every
  channel, per-channel epoch tokens through the back end, 64-byte records in
  a double-buffered register view and through the DMA writer.
- Snapshot decimator: 20 ms captures of both bands from a chosen block,
  mixed to zero IF, decimated by a 128/1023 fractional NCO to 2.048 Msps and
  requantized to 4 bits, with the capture and release rules. The capture
  start latches every L1 channel into a 20-entry snapshot latch store,
  separate from the epoch latches.
- FFT engine: 2048-point forward and inverse transforms at four samples per
  clock in a radix-2^2 (split-radix ordered) delay-commutator pipeline,
  per-frame input normalization, per-stage shift schedules, saturation flag
  and block exponent per frame, octant-folded constant twiddle tables, and a
  fixed latency of exactly four frames. Directions may alternate frame by
  frame.
- Acquisition controller for C/A: up to 32 PRNs, up to 63 Doppler bins and
  1 to 20 ms of noncoherent integration on the L1 snapshot, code spectra
  computed on the fly, wipe-off, conjugate multiply, inverse transform,
  squared magnitude aligned by the three block exponents, saturating
  accumulation, peak, second peak and noise floor, one record per PRN to the
  acquisition ring, a result view and the search-done interrupt.
- AXI4-Lite register block with SLVERR rules and sticky, individually
  enabled interrupt causes; AXI4 write master with two rings, four bursts in
  flight per ring, drop counting and stop on error.

Not built yet: the CM search of the acquisition controller (a CM or L2
request is refused with SLVERR), and the CL handover and CL tracking at the
top level.

## Measured results

Figures measured in simulation, each with the make target and run that
measured it. Targets are the requirements' figures.

| Figure | Target | Measured | Measured by |
|---|---|---|---|
| Correlator engine time, 40 channels, true core-to-sample clock ratio | under 70% | 61.4% | `make test`, `top/engine_load` |
| Round in which all 40 channels dump, with epoch tokens, a marker and aiding writes, true clock ratio | 5280 of 8336 cycles | 5145 cycles, every dump released within the round | `make test`, `top/dump_round` |
| Back-end burst of 40 dumps (20 aided), scheduler port answering after 1 to 4 cycles | one entry per 16 cycles | 739 to 747 cycles | `make test`, `be_smoke/smoke_burst_slow` |
| Idle cycles between back-to-back visits | at most 4 | 0 | `make test`, `corr_smoke/back_to_back` |
| Steady-state carrier phase error, noise-free (85 dB-Hz), 5 Hz/s Doppler rate | 0.001 cycle | 0.000091 cycle rms, 0.000086 cycle mean | `make accept`, `loops/steady_rate5_s4` |
| Steady-state code error, same run | 0.002 chip | 0.00067 chip rms | `make accept`, `loops/steady_rate5_s4` |
| Steady-state errors at zero Doppler rate | 0.001 cycle, 0.002 chip | 0.000081 cycle mean, 0.0011 chip rms | `make accept`, `loops/steady_rate0_s5` |
| Code bias across sub-sample delays, zero code Doppler, 1/16-sample steps | 0.002 chip | 0.0013 chip worst | `make accept`, `loops/code_bias_low_s6`, `loops/code_bias_high_s6` |
| C/N0 error, whole tracking chain, at 35, 40, 45 and 50 dB-Hz | 1 dB | 0.56, 0.80, 0.86 and 0.69 dB | `make accept`, `loops/cn0_35_s7` to `loops/cn0_50_s10` |
| C/N0 error, 35 to 50 dB-Hz, lock unit alone | 1 dB | 0.59 dB worst window | `make accept`, `lock/cn0_20ms_long`, `lock/cn0_1ms_long` |
| Closed-loop pull-in from 200 Hz and 0.3 chip, bit sync on the right millisecond, bit exact against the model | | passes | `make test`, `loops/closed_loop_s1` |
| Epoch at offset 40 and a dump at offset 192 of one block (DR3), records bit exact | | passes | `make test`, `loops/epoch_before_dump_s11` |
| Aided CM pull-in to PLL, every dump, latch, write-back and record bit exact, 60/77 split at every epoch | | passes, 16 dumps, 33 epochs | `make accept`, `loops/l2_lock_s12` |
| Noise-free dual-frequency run, 5 Hz/s, ionospheric term, L1 | 0.001 cycle, 0.002 chip | 0.000075 cycle rms (0.000139 worst), 0.00085 chip rms (0.0015 worst) | `make accept`, `loops/tec_s16` |
| Same run, aided CM | 0.001 cycle, 0.002 chip | missed: 0.00118 cycle rms (0.00183 worst), 0.0062 chip rms (0.0069 worst) after 20 dumps | `make accept`, `loops/tec_long_s16` |
| L2 code bias on CM, zero code Doppler, two of four quarter-sample delays, whole-sample arm spacings | 0.002 chip | 0.00193 chip worst | `make accept`, `loops/l2_code_bias_cm_s14` |
| FFT error vector magnitude against NumPy, noise and snapshot frames at 0, -12 and -24 dB, both directions, reset schedules | -60 dB | -67.8 dB worst | `make test`, `fft/evm_*` |
| FFT error vector magnitude, correlation products (inverse) | -60 dB | -64.2 dB worst | `make test`, `fft/evm_*` |
| FFT error vector magnitude, tone on a bin, all-ones schedule | -60 dB | -62.5 dB worst | `make test`, `fft/evm_tone_on` |
| FFT error vector magnitude, tone between bins (bin 137.37), all-ones schedule | -60 dB | missed: -56.1 dB worst | `make test`, `fft/evm_tone_off` |
| FFT latency and throughput, 3000 frames back to back with alternating direction | 2048 cycles | 2048 cycles on every frame, 1,536,000 words in 1,540,610 cycles | `make accept`, `fft/throughput_s11` |
| Cold start: 5 PRNs (2 absent), 5 bins, 10 ms at 40 dB-Hz, records bit exact against the model | true cell wins | passes | `make test`, `top/acq_search` |
| Search of 32 PRNs, 21 bins, 10 ms through `hwk_top`, records bit exact | 8 M core cycles | 6,961,214 cycles | `make accept`, `top/acq_full` |

The FFT reset schedules and the error vector magnitudes of every candidate
are tabulated in the FFT specification (section "Reset schedules").

### Synthesis

Each unit was synthesized alone with the settings of `make synth UNIT=name`
(ASAP7, the flow's speed ABC script, slow corner, before placement, ideal
clocks, unit ports given 20% of the period as io delay). The back end, the
FFT engine and the snapshot decimator were run from copies of that
configuration outside the repository, with the same settings.

| Unit | Cells | Area (um2) | RAM macros | Worst setup slack at 533 MHz |
|---|---|---|---|---|
| `hwk_sched_top` | 29,522 | 12,602 | | +722.6 ps |
| `hwk_sp_top` | 19,911 | 29,834 | | +585.2 ps |
| `hwk_dma_top` | 14,590 | 8,128 | 4 | +713.0 ps |
| `hwk_be_top` (before the CL handover was added) | 208,025 | 42,704 | 6 | +100.2 ps |
| `hwk_be_top` (with the handover, report RAM and split dump contexts) | 224,788 | 47,785 | 8 | missed: -157.0 ps, 31 endpoints |
| `hwk_fft_top` | 190,231 | 47,442 | 36 | +351.7 ps |
| `hwk_snap_top` | 10,853 | 35,024 | 10 | +707 ps |

The correlator, the acquisition controller, the measurement unit and the
register block have not been synthesized alone, and the whole design has not
been synthesized since these changes. A hierarchical synthesis of the design
as it was before them (without timing) gave 515,512 cells, which located the
largest flop arrays. Place and route (`make pnr`) has not been run.

## Known issues

Each line is a missed target, a weakness, a check not run, or a feature not
yet built.

- Not built: the CM search (partial correlation over a window from the host
  or from the L1 channel's snapshot latch). Its review cases (the CM window
  part of DR4, SR4's CM-after-L1 search) have no test.
- CL handover: the sequencer is tested alone (`tb_handover`, against a bench
  model of its rules). No test runs a handover through the correlator and
  the back end, the correlator's takeover load (`cl_take`) has no correlator
  bench case, and the reference model does not implement the handover. DR6
  therefore has no top-level test, and the scintillation and CL handover
  acceptance runs are not written.
- The mode in force in `CHAN_STATUS` and in the record is tested with a
  stand-in handover on the back-end smoke bench (`be_smoke/smoke_ho_mode_s6`)
  only. The scheduler bench has no case in which a control-context write
  changes the mode, and no top-level run changes it.
- The aided CM channel misses 0.001 cycle and 0.002 chip in the noise-free
  dual-frequency run (`loops/tec_s16`, `loops/tec_long_s16`; figures above).
  The RTL matches the model bit for bit, and the code error does not fall
  with longer settling, so the test's loop gains against the ionospheric
  divergence are suspected but not shown. The injected divergence changes by
  only 0.0010 chip over the run's window, less than the 0.0021 chip residual,
  so the run does not yet show that the divergence is recovered.
- Turning L2 aiding off or on now writes R + q or R - q from the newest L2
  rate, so the NCO rate changes by less than one unit at the switch. The back-end
  benches check these writes against their references, but
  `loops/l2_aid_switch_s13` (DR7), which measured steps of -2.60 Hz and
  -1.79 Hz under the previous rule, has not been rerun.
- The back-end model applies L2 aiding only to channels that are not held,
  while the specification says hold plays no part in aiding. No test runs a
  held L2 channel with aiding.
- The L2 code-bias run uses whole-sample arm spacings and two of the four
  delays, so SR1 (spacings that are not whole samples) has no measurement.
  The CL bias run (`loops/l2_code_bias_cl_s15`) is listed in `make accept`
  and has not been run. Every top-level L2 run takes 10 to 30 minutes, so
  none is in CI.
- A fresh L2 channel whose prompt lies within 3 composite chips after the
  start of a code period gives the arms behind the prompt stepped-back
  generator states for up to 3 chips of its first visit. No test covers this
  start. The CL rollover in CL tracking has no correlator test reached by
  jump-ahead.
- FFT: an off-bin tone reaches only -56.1 dB error vector magnitude with the
  best schedule (all ones), against -60 dB. Every one of the 2048 schedules
  was measured on the bit-accurate model (`fft/schedules_tone` in
  `make accept`), so the limit is the specified 16-bit arithmetic. The run
  `fft/evm_tone_off` fails and is listed in `dv/tests/known_issues.list`.
  The inverse reset schedule clips full-crest noise frames, so noise frames
  are tested with the forward schedule in both directions.
- FFT probes outside the mutation table: 24 random one-line faults of the
  engine were run against seven bench runs and 9 survived, six of them
  changes of `<` to `<=` that may sit on loop bounds. They were not analysed
  further. The bench's `saturation` test expects no clipping on seed 4
  where both the model and the engine clip (the listed seed 6 passes).
  Before clock-tree synthesis the fast corner shows -2 ps of hold slack into
  the engine's RAM macro pins with ideal clocks.
- FFT area: 190,231 cells, mostly pipeline registers, the flop delay lines
  and 16 twiddle tables. This is more than a layout of one unit on these
  machines can route (about 60,000 cells in 18 GB), and the back end at
  208,025 cells is too. Both need their flop arrays and pipelines reduced or
  a layout at reduced size.
- Acquisition: the unit has not been synthesized. Its four mutation rows are
  not in CI, because M39 (an out-of-range write in a shift loop) and M40
  (the reset value of a wait flag that is always set again before it is
  read) survive and were not proved equivalent (an eqy run of M39 did not
  finish in 15 minutes), and the waiver list already holds two rows. The
  reset product shift of 16 was chosen from one bench search, and the
  searches in the tests set their own schedules and product shift.
- Acquisition tests not written: a found PRN handed to tracking through
  staging, and the snapshot latches compared with the epoch latches of the
  same block (DR4 checks only the epoch count and the snapshot words). The
  acquisition CI runs take 60 to 80 s of CPU each, above the 60 s guide,
  because a 20 ms capture needs about 1.31 million core cycles.
- A capture hit by a sample reset is marked invalid only when the first
  sample pair after the reset arrives, because the sticky sample-loss flag
  rises then. A `SNAP_STATUS` read in the first cycle after the sample reset
  ends still shows the capture without its invalid mark, and
  `top/acq_resets` fails on that read (listed in
  `dv/tests/known_issues.list`). The specification does not yet say in which
  cycle the mark must show.
- A snapshot latch taken by the scheduler just before a release can still
  reach the latch store after the release, where it is dropped because it
  does not match a capture in progress.
- The lock unit's 25-bit carry chain that passed by only 6.3 ps in the first
  whole-design synthesis is taken to be the 16 x 9 partial product of its
  16 x 16 multipliers. Those multipliers now form four 16 x 4 partial
  products and add them in the next stage, with the same latency. The
  synthesis of the back end reported below was started before this change,
  so the new paths have not been timed.
- The back end misses 533 MHz at the slow corner in its own synthesis
  (`make synth UNIT=be`): 31 endpoints fail, all in the partial-product stage
  of `hwk_loop_mul` in the aiding code-rate multipliers of `hwk_be_install`
  (-157.0 ps) and `hwk_be_ctl` (-59.4 ps) and the 60/77 split (-106.6 ps).
  After that run the two aiding multipliers were given eight slices and one
  more stage (the dump merge of `hwk_be_ctl` takes one more cycle), which
  has not been synthesized. The split's multiplier is unchanged. The same run
  shows -2.3 ps of hold slack at the fast corner into the lock unit's state
  RAM macro with ideal clocks. It is still 224,788 cells, far above the
  60,000 that one layout on these machines can route.
- The back end's rate of one entry every 16 cycles holds only while the
  scheduler finishes a control-context write within 3 cycles. The handover
  sequencer handles one dump at a time (about 20 cycles for an L2 dump and
  under 100 for the dump that starts a verification), which adds to the back
  end's own time per dump.
- Area left in flops: the sample port's histogram counts and view (3,200
  flops, 17.3k cells), the measurement field store (40 x 86 bits, 18.8k
  cells), the correlator's accumulator and write-back FIFOs, and the back
  end's channel settings (40 x 22 bits), its eight dump contexts (about 5,100
  flops in four field groups) and the lock unit's 12 pipeline stages, each of
  which carries the channel's whole lock state (about 7,100 flops). None is
  over the 4,096-bit rule.
- Between CL search loads, a search arm's generator restarts from the CL
  reset state at the CL rollover. The specification leaves those sums
  undefined and no result uses them.
- Mutation rows whose lines moved in this round (sched M05, M07, M09, sp
  M26, corr M10, M22, M30, dma M06, M08, M14) were re-pointed by their text
  and rerun only in the final CI run.
- Place and route, hold after placement and the gate-level simulation of the
  netlist have not been run. Coverage and formal targets are not in CI until
  the block is feature complete.
- CI time is above its aim. In a fresh clone on 8 cores, `.ci/run` took
  31 minutes through lint, elab and tests (108 CPU-minutes; that run found
  the two failures fixed or listed since), and `make mutants` on the same
  tree took 21 minutes (114 CPU-minutes), so about 225 CPU-minutes against the guide of
  200 and the aim of 25 minutes on 8 cores. The closed-loop bench alone
  takes about 22 minutes to compile, because its tests are inlined into one
  coroutine of about 120,000 lines of C++, and each mutant rebuilds its
  bench. The closed-loop CI runs take about 100 s of CPU each, above the
  60 s guide.

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | one folder per unit, each with its `.f` file list; `rtl/hwk_top.f` is the whole block |
| `dv/` | reference models and environment (`dv/env`), unit benches (`dv/unit`), top-level benches and their shared harness (`dv/top`), test lists and generated cases (`dv/tests`), mutation table (`dv/mutants`) |
| `doc/` | specification (`interface.rst`, `tracking.rst`, `lock.rst`, `fft.rst`, `acquisition.rst`), microarchitecture, unit notes, test plan, design review |
| `syn/` | elaboration script, flow configuration and constraints |
| `sw/include/hwk_regs.h` | register header |

## Building and testing

The test command is `make ci` (lint, elab, test and mutants in that order),
which `.ci/run` calls after installing what it needs. The tools are
Verilator 5, slang, Verible, Yosys with `read_slang`, and Python 3 with NumPy.

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on `rtl/hwk_top.f` (waivers with reasons in `rtl/lint/`), and `verible-verilog-format --verify` on every RTL file |
| `make lint-fft` | the same two linters on the FFT engine alone |
| `make elab` | Yosys reads the whole design, then checks for latches, combinational loops, multiple drivers and undriven nets |
| `make test` | builds every bench in `dv/tests/ci/*.list` and runs each line on its fixed seed, printing each run's seconds |
| `make accept` | the long runs in `dv/tests/accept/*.list` |
| `make mutants` | applies the mutation table's rows of the units listed in `dv/mutants/units.txt` to copies of `rtl/` and runs the named test |
| `make tb TB=name` | builds one bench |
| `make synth` | synthesizes `hwk_top`, or one unit with `UNIT=name` |

A run that fails and is listed in `dv/tests/known_issues.list` is reported
and does not fail `make test`.
