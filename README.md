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
  pending rate updates by effective block, one-time steps, CL search and
  takeover loads at CM epochs, and fresh L2 starts on any composite chip.
- C/A Gold codes for PRN 1 to 37, the loadable 27-stage CM/CL LFSR with
  polynomial and reset states from registers, and the GF(2) jump unit.
- Tracking back end at one queue entry every 16 cycles: pipelined CORDIC for
  atan2 and magnitude, Costas and four-quadrant PLL discriminators,
  normalized early-minus-late, cross-dot FLL, FLL-assisted third-order PLL
  and carrier-aided DLL, exact 60/77 L1 aiding of L2 with the remainder
  carried, and control-context updates with effective blocks.
- Lock and sync: phase-lock indicator without division, C/N0 from prompt
  moments, code lock that clears after a programmable number of consecutive
  low C/N0 windows (`LOCK_CODE_COUNT`, so a fade does not end the track),
  C/A bit synchronization by a 20-bin histogram, slip flags, and the CL
  handover sequencer (75 hypotheses over 19 CM periods on the four
  non-prompt arms, verification against the CM prompt power and the
  runner-up, takeover, the half-cycle step, a second pass and the
  handover-failed state).
- L2C tracking through the top level: aided CM on 20 ms Costas dumps, the
  handover to CL and CL tracking on the pure PLL, and CL channels installed
  directly in CL mode, every dump, latch, status read and record bit exact
  against the reference model in the runs listed below.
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
- CM search of one PRN on the L2 snapshot by zero-padded partial
  correlation: 1024-sample CM segments with the CL slots zero, padded to
  2048 points, up to 20 segments added noncoherently, and a window of up to
  1024 lags. The window and the Doppler centre come from registers or from
  the L1 channel's snapshot latch (code phase since the bit edge, exactly
  60/77 of the L1 Doppler), and an L1 channel that is not locked or not
  bit-synchronized gives a record with an error status. The multipliers of
  the acquisition path are the correlator's.
- AXI4-Lite register block with SLVERR rules and sticky, individually
  enabled interrupt causes; AXI4 write master with two rings, four bursts in
  flight per ring, drop counting and stop on error.

## Measured results

Figures measured in simulation, each with the make target and run that
measured it. Targets are the requirements' figures.

| Figure | Target | Measured | Measured by |
|---|---|---|---|
| Correlator engine time, 40 channels, true core-to-sample clock ratio | under 70% | 61.4% | `make test`, `top/engine_load` |
| Round in which all 40 channels dump, with epoch tokens, a marker and aiding writes, true clock ratio | 5280 of 8336 cycles | 5145 cycles, every dump released within the round | `make test`, `top/dump_round` |
| Back-end burst of 40 dumps (20 aided), scheduler port answering after 1 to 4 cycles | one entry per 16 cycles | 739 to 747 cycles | `make test`, `be_smoke/smoke_burst_slow` |
| Idle cycles between back-to-back visits | at most 4 | 0 | `make test`, `corr_smoke/back_to_back` |
| Visit time with fresh L2 starts on composite chips 0 to 2 on about two visits in three, no port gaps | at most 132 cycles | 130.2 cycles on average | `make test`, `corr/l2_restart_rate_s16` |
| Steady-state carrier phase error, noise-free (85 dB-Hz), 5 Hz/s Doppler rate | 0.001 cycle | 0.000091 cycle rms, 0.000086 cycle mean | `make accept`, `loops_l1/steady_rate5_s4` |
| Steady-state code error, same run | 0.002 chip | 0.00067 chip rms | `make accept`, `loops_l1/steady_rate5_s4` |
| Steady-state errors at zero Doppler rate | 0.001 cycle, 0.002 chip | 0.000081 cycle mean, 0.0011 chip rms | `make accept`, `loops_l1/steady_rate0_s5` |
| Code bias across sub-sample delays, zero code Doppler, 1/16-sample steps | 0.002 chip | 0.0013 chip worst | `make accept`, `loops_l1/code_bias_low_s6`, `loops_l1/code_bias_high_s6` |
| C/N0 error, whole tracking chain, at 35, 40, 45 and 50 dB-Hz | 1 dB | 0.56, 0.80, 0.86 and 0.69 dB | `make accept`, `loops_l1/cn0_35_s7` to `loops_l1/cn0_50_s10` |
| C/N0 error, 35 to 50 dB-Hz, lock unit alone | 1 dB | 0.59 dB worst window | `make accept`, `lock/cn0_20ms_long`, `lock/cn0_1ms_long` |
| Closed-loop pull-in from 200 Hz and 0.3 chip, bit sync on the right millisecond, bit exact against the model | | passes | `make test`, `loops/closed_loop_s1` |
| Epoch at offset 40 and a dump at offset 192 of one block (DR3), records bit exact | | passes | `make test`, `loops/epoch_before_dump_s11` |
| Aided CM pull-in to PLL, every dump, latch, write-back and record bit exact, 60/77 split at every epoch | | passes, 16 dumps, 33 epochs | `make accept`, `loops_l2/l2_lock_s12` |
| Aided CL pull-in to PLL at 50 dB-Hz after a direct CL install, every dump, latch, write-back and record bit exact | | passes, PLL from the 16th of 24 dumps, 148 records | `make accept`, `loops_l2/l2_lock_cl_s20` |
| L2 carrier rate step where aiding turns off and on again (DR7), from the carrier phase of the blocks either side | 0.01 Hz | -0.0034 Hz off, +0.0014 Hz on | `make accept`, `loops_l2/l2_aid_switch_s13` |
| Noise-free dual-frequency run, 5 Hz/s, ionospheric term, L1 code loop K1 0.031 per ms | 0.001 cycle, 0.002 chip | 0.000077 cycle rms (0.00017 worst), 0.00056 chip rms (0.0010 worst) | `make accept`, `loops_l2/tec_l1_code_s16` |
| Same run, aided CM with arms at 0.125 chip | 0.001 cycle, 0.002 chip | 0.00010 cycle rms (0.00019 worst), 0.00084 chip rms (0.0019 worst) | `make accept`, `loops_l2/tec_l1_code_s16` |
| Same run, recovered L1-L2 code-carrier divergence against the injected term | | residual 0.0011 chip rms (0.0017 worst), injected change 0.0026 chip over the window, all records bit exact | `make accept`, `loops_l2/tec_l1_code_s16` |
| Noise-free dual-frequency run, 5 Hz/s, ionospheric term, L1 with the default L1 code loop (K1 0.125 per ms) | 0.001 cycle, 0.002 chip | missed: 0.000077 cycle rms (0.00016 worst), 0.0012 chip rms (0.0027 worst) | `make accept`, `loops_l2/tec_narrow_s16` |
| Same run, aided CM with arms at 0.125 chip | 0.001 cycle, 0.002 chip | 0.000068 cycle rms (0.00014 worst), 0.00084 chip rms (0.0019 worst) | `make accept`, `loops_l2/tec_narrow_s16` |
| Same run, recovered L1-L2 code-carrier divergence against the injected term | | residual 0.0015 chip rms (0.0037 worst), injected change 0.0026 chip over the window | `make accept`, `loops_l2/tec_narrow_s16` |
| Same run, aided CM with arms at 0.5 chip | 0.001 cycle, 0.002 chip | missed: 0.000060 cycle rms (0.00011 worst), 0.0037 chip rms (0.0078 worst), divergence residual 0.0054 chip rms | `make accept`, `loops_l2/tec_gains_s16` |
| CL phase-error standard deviation at 45 dB-Hz, CL channel installed in CL mode with aiding, against a double-precision twin of the same loop fed the same samples | within 15% | 0.00842 cycle against 0.00785 cycle (ratio 1.073, 20 epochs) | `make accept`, `loops_l2/scint_cl_s19` |
| Same run, 15 dB fade of 200 ms on both bands | no slip | met with `LOCK_CODE_COUNT` at 2: carrier within 0.157 cycle of its lock point, code lock and PLL held, no slip flag | `make accept`, `loops_l2/scint_cl_s19` |
| Same run, carrier step of 0.65 cycle, past the four-quadrant capture | slip flag in the same epoch | flagged in the record of the first epoch after the dump that holds the step, loop settled 1.040 cycle away | `make accept`, `loops_l2/scint_cl_s19` |
| Same run, prompt I/Q at 100 Hz | every epoch | 104 L2 records, no gap, every one with a prompt and bit exact | `make accept`, `loops_l2/scint_cl_s19` |
| Same checks on aided CM (Costas, step of 0.3 cycle) | as above | jitter 0.00681 against 0.00625 cycle (ratio 1.089), missed: with `LOCK_CODE_COUNT` at 2 code lock holds and the carrier stays within 0.151 cycle in the fade, but one faded dump's phase error step of 0.139 cycle passes the test's 1/8-cycle step threshold and sets the slip flag; step flagged in the same record | `make accept`, `loops_l2/scint_cm_s19` |
| L2 code bias on CM, zero code Doppler, two of four quarter-sample delays, whole-sample arm spacings | 0.002 chip | 0.00193 chip worst, with the earlier code integrator and timing (not repeated) | `make accept`, `loops_l2/l2_code_bias_cm_s14` |
| L2 code bias on CL after a direct CL install, zero code Doppler, four quarter-sample delays, arms at 0.5 chip (8 samples) | 0.002 chip | missed: 0.00239 chip worst (0.00180 at the second delay) | `make accept`, `loops_l2/l2_code_bias_cl_s15` |
| L2 code bias on CM, zero code Doppler, four quarter-sample delays, arms at 0.2 chip (3.2 samples, SR1) | 0.002 chip | 0.00119 chip worst | `make accept`, `loops_l2/l2_code_bias_cm_frac_s17` |
| L2 code bias on CL after a direct CL install, zero code Doppler, two of four quarter-sample delays, arms at 0.2 chip (SR1) | 0.002 chip | 0.00066 chip worst, PLL from the 20th dump | `make accept`, `loops_l2/l2_code_bias_cl_frac_s18` |
| FFT error vector magnitude against NumPy, noise and snapshot frames at 0, -12 and -24 dB, both directions, reset schedules | -60 dB | -67.8 dB worst | `make test`, `fft/evm_*` |
| FFT error vector magnitude, correlation products (inverse) | -60 dB | -64.2 dB worst | `make test`, `fft/evm_*` |
| FFT error vector magnitude, tone on a bin, all-ones schedule | -60 dB | -62.5 dB worst | `make test`, `fft/evm_tone_on` |
| FFT error vector magnitude, tone between bins (bin 137.37), all-ones schedule | -60 dB | missed: -56.1 dB worst | `make test`, `fft/evm_tone_off` |
| FFT latency and throughput, 3000 frames back to back with alternating direction | 2048 cycles | 2048 cycles on every frame, 1,536,000 words in 1,540,610 cycles | `make accept`, `fft/throughput_s11` |
| Cold start: 5 PRNs (2 absent), 5 bins, 10 ms at 40 dB-Hz, records bit exact against the model | true cell wins | passes | `make test`, `top/acq_search` |
| Search of 32 PRNs, 21 bins, 10 ms through `hwk_top`, records bit exact | 8 M core cycles | 6,961,214 cycles | `make accept`, `top/acq_full` |
| CL handover at 38 dB-Hz, 20 fixed-seed trials, true class within two passes, reference model alone | 18 of 20, no wrong class verified | 20 of 20 (18 in pass 0, 2 in pass 1), no wrong class verified | `make accept`, `l2_handover/trials_38db_s200` |
| CL handover at 38 dB-Hz through `hwk_top`, five satellites per run, each with an L1 and an aided L2 channel, every result compared with the model | 18 of 20, no wrong class verified | partial: two of the four runs stopped after about 5,800 CPU-s each, with two of ten trials ended, both verifying the true class in pass 0, and no wrong class; one run deviated from the model after the takeover in the VL arm's CL sum, from an undefined sample that the correlator now takes from the prompt (not run again) | `make accept`, `l2_handover/design_trials_38db_s410`, `s411` (stopped) |
| CL handover through `hwk_top` at 50 dB-Hz, true class 7, V = 2 | true class verified | passes: class 7 in pass 0, CL prompt in phase after the half-cycle step, CL code within 0.035 chip, 43 dumps, 85 records and 42 status reads bit exact, repeated after the takeover's lagging-sample change | `make accept`, `l2_handover/handover_s1` |
| Same, true class 74 (the rollover reached by jump-ahead, DR6) | true class verified | passes: class 74 in pass 0, takeover into period 22, CL code within 0.056 chip, 36 dumps, 72 records and 35 status reads bit exact, repeated after the takeover's lagging-sample change | `make accept`, `l2_handover/handover_class74_s2` |
| Same, CL code blanked over the true class's search period | wrong class fails verification | passes: wrong class 30 (true 40) failed verification, pass 1 verified class 62 (the true class at its E0), CL code within 0.096 chip, 57 dumps, 114 records and 56 status reads bit exact, repeated after the takeover's lagging-sample change | `make accept`, `l2_handover/handover_planted_s3` |
| CL handover through `hwk_top` at 38 dB-Hz, V = 4 | true class within two passes | true class 9 won pass 0 and failed verification, pass 1 verified the true class 34, CL code within 0.0002 chip, 74 dumps, 147 records and 73 status reads bit exact, repeated after the takeover's lagging-sample change; fails the bench's check that an unplanted run finishes in pass 0 | `make accept`, `l2_handover/handover_38db_s4` |
| CM search, 64-lag window from the registers, 3 bins, 4 segments, records bit exact against the bench model, with the bench FFT model and with the engine | true cell wins | passes | `make test`, `acq_smoke/cm_host`, `acq_engine/cm_host` |
| CM search with the window and Doppler from an L1 latch after an L1 search, and the three source statuses | | passes | `make test`, `acq_smoke/cm_l1` |
| Searched cell staged on an L1 channel, 9 bins of 250 Hz, 4 ms, 50 dB-Hz | lock and bit sync | passes, staged 17 Hz and 0.058 chip off, 1.2 Hz and 0.019 chip at the end | `make accept`, `acq_track/acq_track_s21` |
| Snapshot latch store against the epoch latches and records of the same sample | field by field | passes, 4 L1 channels | `make test`, `acq_track/acq_latches_s22` |
| CM search with the window from a bit-synchronized L1 channel, records bit exact | true position within 2 samples | 22593 against 22593.4, search done within 34,118 cycles of polling | `make accept`, `acq_track/acq_cm_l1_s27` |

The FFT reset schedules and the error vector magnitudes of every candidate
are tabulated in the FFT specification (section "Reset schedules").

### Synthesis

Every unit was synthesized alone with `make synth UNIT=name` (ASAP7, the
flow's stock speed ABC script as set in `syn/config.mk`, slow corner, before
placement, ideal clocks, unit ports given 20% of the period as io delay), and
the whole block with `make synth`. Each row names the RTL it was run on.

| Unit | RTL | Cells | Area (um2) | RAM macros | Worst setup slack at 533 MHz |
|---|---|---|---|---|---|
| `hwk_sched_top` | before the mode in force | 29,522 | 12,602 | | +722.6 ps |
| `hwk_sp_top` | before the sample-loss change | 19,911 | 29,834 | | +585.2 ps |
| `hwk_dma_top` | this release | 14,590 | 8,128 | 4 | +713.0 ps |
| `hwk_corr_top` | this release | 118,861 | 16,256 | | +233.6 ps |
| `hwk_be_top` (with `hwk_lock_top`) | this release, before the code lock window count | 225,768 | 48,056 | 8 | +61.3 ps |
| `hwk_meas_top` | before the mode in force | 34,656 | 11,930 | 3 | +803.7 ps |
| `hwk_regs_top` | this release | 1,878 | 246 | | +1,173.5 ps |
| `hwk_snap_top` | this release | 10,853 | 35,024 | 10 | +707 ps |
| `hwk_fft_top` | this release | 150,388 | 46,903 | 39 | +412.9 ps |
| `hwk_acq_top` | this release | 93,319 | 34,722 | 22 | +305.5 ps |
| `hwk_top`, whole block | before this release's CM search, FFT multiplier sharing, back-end and correlator changes | 713,796 | 240,813 | 94 | missed: -66.0 ps, 911 endpoints (909 in the correlator, 2 in the back end) |

The back end's worst path runs from the dump context buffer's `issue_ptr_q`
into the 60/77 split's scaling register (+61.3 ps), followed by the split
multiplier's first partial-product level and the install path's aiding
multiplier. An earlier synthesis of the back end missed by 157.0 ps in the
aiding multipliers' partial-product stages, which now have eight slices and
one more stage. In the whole block the correlator's failing paths start at the
replicated first-beat flag that selects every NCO and arm recurrence
(-57.8 ps), although the correlator alone passes with +233.6 ps. The
acquisition controller's worst path is the L1 IF rate input into the CM
Doppler subtraction. At the fast corner with ideal clocks, paths into RAM
macro pins show -2.0 to -2.3 ps of hold slack in the FFT engine, the back
end's lock state RAM and the snapshot latch store. Place and route
(`make pnr`) has not been run.

### CI time

`.ci/run` was run with an empty HOME on 8 cores (JOBS=8) in a clone whose
build folder held the ccache of an earlier run, with no other simulation
running. It passed in 12.7 minutes (71 CPU-minutes): bench builds 2,163
CPU-s, the 165 CI runs 1,438 CPU-s (164 passed, 1 known issue), and the
mutants 37 of 41 rows run, 34 killed, 1 equivalent and 2 waived. A run in
a fresh clone with an empty cache took 29.7 minutes on an earlier release,
with bench builds of 4,857 CPU-s. Bench builds go through ccache with the
cache in the build folder, and the benches are verilated with
tree-relative paths and without file grouping, so a mutant recompiles only
the C++ files its fault changes.

## Known issues

Each line is a missed target, a weakness, a check not run, or a feature not
yet built.

- The CM search from an L1 channel's window (`acq_track/acq_cm_l1_s27`) and
  the status 3 record of a locked source without bit sync
  (`acq_track/acq_cm_checks_lock_s24`) run only in `make accept`, because
  they need a tracking channel. A source whose newest epoch fields carry
  another generation than its latch entry has no test.
- In `acq_smoke/cm_host` the record's FFT saturation flag is set with the
  reset schedules, and which frame clips was not analysed. With a product
  shift of 12 the same search clipped its products and ranked the wrong
  Doppler bin first, so the product shift of 16 is used there.
- After a takeover's period adjustment the prompt's CL generator keeps its
  own sequence until the takeover load, and a prompt sample that lags T
  still takes a chip of that sequence into the first CL dump. The interface
  specification states this sequence ("Accumulation"), including the case
  of a prompt on composite chips 0 to 2, where the sequence follows the
  correlator's stored position three chips behind. That case describes the
  RTL as built rather than a chosen rule, and only the correlator bench
  reaches it (`corr/l2_take_adjust_s18`).
- The top-level handover runs take 18 to 31 CPU-minutes each and are not
  in CI.
- The CL handover acceptance figure (20 trials at 38 dB-Hz) is measured on
  the reference model alone (`l2_handover/trials_38db_s200`), because a
  handover through the design takes 18 to 36 CPU-minutes. The top-level run
  at 38 dB-Hz (`l2_handover/handover_38db_s4`) matches the model bit for
  bit, but the true class failed its verification in pass 0 and was
  verified in pass 1. The bench asks every run without a planted class to
  finish in pass 0, which the acceptance figure does not require, so the
  run fails and is listed in `dv/tests/known_issues.list`.
  The design trials (`l2_handover/design_trials_38db_s410` to `s413`) hand
  over five satellites at once through `hwk_top`, each with an L1 and an
  aided L2 channel, and compare every result with the model. Two of the
  four runs were started and stopped after about 5,800 CPU-s each (about
  1.05 s of signal), when two of their ten trials had ended, both with the
  true class in pass 0. The pull-in at 38 dB-Hz takes longer than planned,
  so a run of five pairs needs more than the 7,200 s that `make accept`
  allows, and the other two runs were not started. In
  `design_trials_38db_s411` the L2 channel of pair 3 differed from the
  model from the takeover on in the VL arm's CL-slot sum (arm 4 of the
  scoreboard line, not the prompt). The difference is the same in every
  later write-back, so it lies in the samples after the epoch in block
  67378, where that arm, which the sequencer had not loaded, can lag the
  epoch by one sample and kept its own undefined chip. Such samples now
  take the prompt's chip in the correlator and the model (`corr/l2_take_unloaded_s20`), but the
  run has not been repeated.
- The noise-free dual-frequency run meets every target only with a slower
  L1 code loop than the other L1 runs use (`loops_l2/tec_l1_code_s16`, K1
  0.031 and K2 0.00049 per 1 ms dump, with the CM arms at 0.125 chip). The
  runs with other settings fail and are listed in
  `dv/tests/known_issues.list`. With the default L1 code loop (K1 0.125) the
  L1 code error reaches 0.0027 chip (0.0012 rms) in `tec_gains_s16` and
  `tec_narrow_s16`. Without noise the generator's 4-bit samples of the
  clean signal carry a quantization error that changes the early and late
  sums from dump to dump, and the faster loop passes it. The
  double-precision loop model (`dv/env/hwk_loop_float.py --sampled
  --quantized`) reproduces it (0.0023 chip worst) and chose the slower
  loop. With the CM arms at 0.5 chip, the CL chips that the CM slot's early
  and late arms take beside each CM chip move the CM code by 0.0039 chip
  rms from dump to dump, because each CM period meets another part of the
  CL code (0.0078 chip worst in `tec_gains_s16`, reproduced by the model).
  Arms at 0.125 chip reduce it below the target. `tec_s16` and
  `tec_long_s16` keep the older L2 gains, which are still settling in their
  windows. Every run is bit exact against the model, and each takes about
  30 CPU-minutes. The recovered divergence follows the injected term with
  a residual of 0.0017 chip at the worst epoch, which is most of the
  injected change of 0.0026 chip over the short window, so the window is
  too short to show the divergence itself with margin.
- SR1 (arm spacings that are not whole samples) is measured on CM and CL
  with arms at plus and minus 0.2 chip (`loops_l2/l2_code_bias_cm_frac_s17`,
  `loops_l2/l2_code_bias_cl_frac_s18`), and both pass. The CL run installs
  its channel directly in CL mode. Its earlier failure (-0.0024 chip, no
  phase lock) came from the test. At the reset `LOCK_IQ_SHIFT` the 20 ms
  prompt of the 85 dB-Hz signal saturated the lock unit's 16-bit prompt
  about 16-fold, so the phase-lock indicator needed a phase error below
  about 1 degree, and the code integrator's charge from the install error
  read as a bias. The runs now set the shift to 13 and use a first-order
  carrier-aided DLL (test plan, "L2 code bias runs"). No rule of the
  specification changed. `lock/cl_range_s1` checks the saturated and the
  in-range CL prompt in the lock bench. The CL run with arms at 0.5 chip
  (`loops_l2/l2_code_bias_cl_s15`) misses 0.002 chip at two of its four
  delays and is listed in `dv/tests/known_issues.list`. Its code
  discriminator varies from dump to dump on the noise-free signal. The
  dual-frequency runs above trace the same kind of variation on CM to the
  neighbouring chips of the other slot inside arms at 0.5 chip, but the CL
  case was not modelled. The CM run with whole-sample spacings
  (`loops_l2/l2_code_bias_cm_s14`) was measured with the earlier settings
  and not repeated.
- The scintillation runs (`loops_l2/scint_cl_s19` on CL,
  `loops_l2/scint_cm_s19` on aided CM) failed on the 15 dB fade of 200 ms.
  The carrier did not slip, but the 4-dump C/N0 window that holds the
  first two faded dumps reads 20.5 dB-Hz (19.7 on CM). The moment method of
  the lock specification takes the power change inside the window for
  noise (a window with two of four dumps 15 dB down gives 14 dB-Hz even with
  no noise), so code lock cleared, the lock state fell from PLL to none, and
  the loss-of-lock rule set the slip flag in the next record. The lock
  specification now clears code lock only after `LOCK_CODE_COUNT`
  consecutive windows below the loss threshold (reset value 1, the earlier
  rule), and both runs set the count to 2. With it `loops_l2/scint_cl_s19`
  passes: the window inside the fade reads 32.6 dB-Hz and restarts the
  count, and no record carries the slip flag. In `loops_l2/scint_cm_s19`
  the count holds code lock too, but the Costas phase error of one faded
  dump moves by 0.139 cycle, past the 1/8-cycle discriminator step
  threshold that the test sets for CM, so the step rule sets the slip flag
  once in the fade. The step past capture moves it by about 0.2 cycle, so a
  threshold near 3/16 cycle would separate the two, and that setting has
  not been run. The run stays listed as a known issue. Each run takes 56
  CPU-minutes.
- A top-level L2 run needs about 3 s of CPU per millisecond of signal (the
  aiding switch run took 217 s for 68 ms), so the L2 acceptance runs take
  20 to 50 minutes of CPU each, and none is in CI.
- A fresh L2 channel staged on composite chip 0, 1 or 2 spends 10 cycles in
  correlator setup instead of 6, or 88 in CL period 0, and needs `JUMP_ROW`
  loaded. Only the correlator bench starts channels there
  (`corr/l2_restart_s12`), and the top-level harness does not load
  `JUMP_ROW`.
- The mode in force in `CHAN_STATUS` and in the record is checked in CI
  only with a stand-in handover on the back-end smoke bench
  (`be_smoke/smoke_ho_mode_s6`). The top-level handover runs, which check
  it at every status read and record, are in `make accept`. The scheduler
  bench has no case in which a control-context write changes the mode.
- FFT: an off-bin tone reaches only -56.1 dB error vector magnitude with the
  best schedule (all ones), against -60 dB. Every one of the 2048 schedules
  was measured on the bit-accurate model (`fft/schedules_tone` in
  `make accept`), so the limit is the specified 16-bit arithmetic. The run
  `fft/evm_tone_off` fails and is listed in `dv/tests/known_issues.list`.
  The inverse reset schedule clips full-crest noise frames, so noise frames
  are tested with the forward schedule in both directions.
- FFT probes outside the mutation table: 24 random one-line faults of the
  engine were run against seven bench runs and 9 survived, six of them
  changes of `<` to `<=`. That fault list is not kept, so seven of the
  engine's `<` comparisons, at least one of each kind, were changed to `<=`
  one at a time and run against `fft/random_s1`, and the other loop bounds
  were classified by reading. A loop bound one too high only adds a write
  past the end of an array, which the language ignores. The three such
  faults run (the top's frame record loop, the odd stage's rotation loop
  and the even stage's align loop) survive as equivalents. The input
  buffer's peak loop reads one lane past the end, where Verilator returns
  zero, so it survives too, although a synthesis tool may give that read
  any value. The flop delay line loop makes the same kind of write, but in
  Verilator it disturbs the line, and the leading-zero loop's extra read
  gives a wrong normalization, so `fft/random_s1` kills both. The same
  change in `clips16` flags a result of exactly -32768 and is killed by
  `fft/extremes_s8`, not by random frames. The low clip test of `clip16`
  was not run and is equivalent, because -32768 clips to itself. No missing
  test was found among these. The bench's `saturation` test expects no
  clipping on seed 4 where both the model and the engine clip (the listed
  seed 6 passes). Before clock-tree synthesis the fast corner shows -2 ps of
  hold slack into the engine's RAM macro pins with ideal clocks.
- FFT area: 150,388 cells, down from 190,231 since lanes 0 and 2 of each
  even stage share one multiplier and each complex product takes three real
  products. The twelve complex multipliers remain about half of the engine,
  and at four samples per clock an even stage needs three of them in its
  busiest words, so the 60,000 cells that a layout of one unit can route on
  these machines (in about 18 GB) are out of reach at the specified rate and
  arithmetic. The area fell only from 47,442 to 46,903 um2, because the new
  stage 2 and stage 4 lane delays and the stage 5 commutator take three more
  macros. The back end (224,788 cells), the correlator (118,358) and the
  acquisition controller (93,319) are also above that size. All four need a
  layout at reduced size, or for the FFT a lower rate or a different
  arithmetic.
- Acquisition mutation rows: M37 and M38 are killed by `acq_smoke/search`,
  and M39 (an out-of-range write in a shift loop) is proved equivalent with
  eqy on `hwk_acq_wipe` in under 4 minutes, after the proof script maps the
  carrier table ROM and tries yosys `sat` on each partition before `sby`.
  M40 (the reset value of a wait flag that every latch-store read sets again
  before the store answers) cannot be told apart by any test. eqy on
  `hwk_acq_regs` finds it not equivalent at that module's ports, because
  the store's answer is a free input there, and no proof on `hwk_acq_top`
  was run. The row is recorded in `dv/mutants/survived.txt`, and acq is
  therefore not in `dv/mutants/units.txt`. The proof of M04 was not rerun
  with the changed script. The reset product shift of 16 was chosen from
  one bench search, and the searches in the tests set their own schedules
  and product shift.
- A found PRN handed to tracking (`acq_track/acq_track_s21`,
  `acq_track_s25`) pulls in to lock and bit sync in `make accept` only.
  Tracking in the closed-loop bench costs about 50 ms of CPU per block, and
  a run cut to 800 blocks for CI was still in FLL at its last record. The
  acquisition CI runs take 30 to 95 s of CPU each, some above the 60 s
  guide, because a 20 ms capture needs about 1.31 million core cycles.
- A snapshot latch taken by the scheduler just before a release can still
  reach the latch store after the release, where it is dropped because it
  does not match a capture in progress.
- The whole block misses 533 MHz by 66.0 ps in its second synthesis
  (`make synth`, run on the RTL from before this release's back-end,
  correlator, FFT and CM search changes; table above), against 375.5 ps in
  the first. Two attempts at the clock have been made, so the miss is
  listed here with that best figure. The back end's and correlator's paths
  are described under "Synthesis".
- The back end alone (`make synth UNIT=be`) has 225,768 cells, far above
  the 60,000 that one layout on these machines can route, and shows -2.3 ps
  of hold slack at the fast corner into the lock unit's state RAM macro with
  ideal clocks.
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
- Place and route, hold after placement and the gate-level simulation of the
  netlist have not been run. Coverage and formal targets are not in CI until
  the block is feature complete.
- The unit benches other than the handover bench still inline their tests.
  `tb_sched` (439 CPU-s), `tb_dma` (324 CPU-s) and the top-level
  `tb_acq_track` (596 CPU-s) are the longest builds left. The mutant stage's
  CPU time was not measured.
- The closed-loop CI runs take 110 to 173 CPU-s each and the acquisition
  runs of `tb_top` and `tb_acq_track` 65 to 82 CPU-s, above the 60 s guide.
  The closed-loop runs cannot be shortened without dropping a check. Their
  lengths are set by
  what they check (pull-in and bit sync over 20 ms data bits, an epoch after
  the phase step, two epochs 16 ms apart). At two core cycles per sample
  they passed in 42 to 59 CPU-s, but four is the fastest ratio the sample
  port allows, so they stay at four. The same limit keeps `top/dma_*`
  (33 CPU-s for `top/dma_100hz`) and the `top/acq_*` captures at four.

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
Verilator 5, slang, Verible, Yosys with `read_slang`, Python 3 with NumPy, and
ccache when it is installed.

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on `rtl/hwk_top.f` (waivers with reasons in `rtl/lint/`), and `verible-verilog-format --verify` on every RTL file |
| `make lint-fft` | the same two linters on the FFT engine alone |
| `make elab` | Yosys reads the whole design, then checks for latches, combinational loops, multiple drivers and undriven nets |
| `make test` | builds every bench in `dv/tests/ci/*.list` and runs each line on its fixed seed, printing each build's and each run's seconds and CPU seconds and their totals |
| `make accept` | the long runs in `dv/tests/accept/*.list` |
| `make mutants` | applies the mutation table's rows of the units listed in `dv/mutants/units.txt` to copies of `rtl/` and runs the named test |
| `make tb TB=name` | builds one bench |
| `make synth` | synthesizes `hwk_top`, or one unit with `UNIT=name` |

A run that fails and is listed in `dv/tests/known_issues.list` is reported
and does not fail `make test`.

Benches are verilated with source paths relative to the tree and compiled
through ccache, with the cache in `build/ccache`. A mutant therefore
recompiles only the C++ files that its one-line fault changes, and the
Verilator runtime is compiled once for all benches. The closed-loop runs are
split over three benches so that each compiles only its own tests
(`tb_loops` for CI, `tb_loops_l1` and `tb_loops_l2` for the acceptance runs).
The helpers of `dv/top/hwk_top_harness.svh` and `dv/top/loops_common.svh` are
marked `no_inline_task`, because Verilator otherwise copies every call into
the test coroutine and gcc spends many minutes on one function. A new
closed-loop bench includes the harness, `loops_common.svh` and its own tests,
and defines `run_test`.
