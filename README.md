# Hawick-GNSS baseband

Hawick-GNSS is a dual-frequency GPS baseband for ionospheric and scintillation
monitoring stations. It takes 4-bit complex L1 and L2 samples on the front
end's sample clock and tracks 20 L1 C/A and 20 L2C channels in one
context-switched correlator on a 533 MHz core clock. Measurements are latched
on one common epoch and delivered through AXI4-Lite registers and an AXI4
write master into host rings. The RTL is SystemVerilog for ASAP7.

``
 L1/L2 4-bit I/Q ──► hwk_sp ──────────────► hwk_corr ◄──────► hwk_sched
 (clk_sample)        CDC FIFOs,             2 samples/clk,     rounds, contexts,
                     2 ms rings,            5 arms, NCOs,      staging, install,
                     histograms             dumps, latches     interlock
                                               │        ▲
                                               ▼        │ control-context updates
                                            hwk_be: discriminators, loop filters,
                                               │     lock and sync, aiding
                         epoch latches         ▼
                     hwk_corr ───────────► hwk_meas ──► hwk_dma ──► AXI4 master
 AXI4-Lite ──► hwk_regs ──► local register bus to every unit     irq_o
``

## Features

What is built and tested at the top level:

- Sample port with per-band CDC FIFOs, 2 ms rings (128 blocks of 256 samples
  per band), level histograms, FIFO overflow and sample-loss flags, and
  separate core and sample resets.
- Context-switched tracking engine for 40 channels: rounds in ascending
  channel order, prefetch and write-back of control and dynamic contexts,
  at most 4 idle cycles between visits, the dump interlock, the ring-validity
  check that halts a channel with its overrun flag, and channel start at a
  chosen block through staging and commit, with the refusal rules.
- Correlator at two samples per clock: carrier NCO with 32-bit fraction and
  32-bit cycle count, 256-entry carrier table with sample-index dither, code
  NCO with per-arm chip-count dither (the L2 rule shifts out the slot bit),
  five complex arms with CM and CL slot sums, dumps and latches at any
  sample, the mod-77 aiding remainder, pending rate updates by effective
  block, one-time steps, and CL search loads at CM epochs.
- C/A Gold codes for PRN 1 to 37, the loadable 27-stage CM/CL LFSR with
  polynomial and reset states from registers, and the GF(2) jump unit.
- Tracking back end: one pipelined CORDIC for atan2 and magnitude, Costas and
  four-quadrant PLL discriminators, normalized early-minus-late with a
  shift-subtract divider, cross-dot FLL, FLL-assisted third-order PLL and
  carrier-aided DLL with coefficient sets from registers, exact 60/77 L1
  aiding of L2 with the remainder carried, and control-context updates with
  effective blocks.
- Lock and sync: phase-lock indicator without division, C/N0 from prompt
  moments with a pipelined square root and log2 table, C/A bit
  synchronization by a 20-bin histogram, and slip flags.
- Measurement epochs from 1 to 100 Hz latched on one sample index for every
  channel, per-channel epoch tokens through the back end, 64-byte records in
  a double-buffered register view and through the DMA writer.
- AXI4-Lite register block with SLVERR rules and sticky, individually
  enabled interrupt causes; AXI4 write master with two rings, four bursts in
  flight per ring, drop counting and stop on error.

Not built yet: the snapshot decimator, the FFT engine and the acquisition
controller, the CL handover sequencer, and its tests at the top level. The register map reserves 0x1000 to 0x1FFF for acquisition, and those
addresses answer SLVERR.

## Measured results

Figures measured in simulation, each with the make target and run that
measured it. Targets are the requirements' figures.

| Figure | Target | Measured | Measured by |
|---|---|---|---|
| Correlator engine time, 40 channels, true core-to-sample clock ratio | under 70% | 61.4% | `make test`, `top/engine_load` |
| Steady-state carrier phase error, noise-free (85 dB-Hz), 5 Hz/s Doppler rate | 0.001 cycle | 0.000091 cycle rms, 0.000086 cycle mean | `make accept`, `loops/steady_rate5_s4` |
| Steady-state code error, same run | 0.002 chip | 0.00067 chip rms | `make accept`, `loops/steady_rate5_s4` |
| Steady-state errors at zero Doppler rate | 0.001 cycle, 0.002 chip | 0.000081 cycle mean, 0.0011 chip rms | `make accept`, `loops/steady_rate0_s5` |
| Code bias across sub-sample delays, zero code Doppler, 1/16-sample steps | 0.002 chip | 0.0013 chip worst | `make accept`, `loops/code_bias_low_s6`, `loops/code_bias_high_s6` |
| C/N0 error, whole tracking chain, at 35, 40, 45 and 50 dB-Hz | 1 dB | 0.56, 0.80, 0.86 and 0.69 dB | `make accept`, `loops/cn0_35_s7`, `loops/cn0_40_s8`, `loops/cn0_45_s9`, `loops/cn0_50_s10` |
| C/N0 error, 35 to 50 dB-Hz, lock unit alone with synthetic prompts | 1 dB | 0.59 dB worst window | `make accept`, `lock/cn0_20ms_long`, `lock/cn0_1ms_long` |
| Idle cycles between back-to-back visits | at most 4 | 0 | `make test`, `corr_smoke/back_to_back` |
| Closed-loop pull-in from 200 Hz and 0.3 chip, bit sync on the right millisecond, bit exact against the model | | passes | `make test`, `loops/closed_loop_s1` |
| Epoch at offset 40 and a dump at offset 192 of the same block (DR3), records bit exact | | passes, 2 epochs | `make test`, `loops/epoch_before_dump_s11` |
| Aided CM pull-in from 1 Hz and 0.2 chip to PLL, every dump, latch, write-back and record bit exact, 60/77 split at every epoch | | passes, 16 dumps, 33 epochs | `make accept`, `loops/l2_lock_s12` |
| Aiding off and on through L1 installs, L1 channel reassigned 3.5 kHz away (DR7) | no rate step | steps of -2.60 and -1.79 Hz, split exact | `make accept`, `loops/l2_aid_switch_s13` |
| Noise-free dual-frequency run, 5 Hz/s, ionospheric term, L1 carrier and code | 0.001 cycle, 0.002 chip | 0.000075 cycle rms (0.000139 worst), 0.00085 chip rms (0.0015 worst) | `make accept`, `loops/tec_s16` |
| Same run, aided CM after 8 dumps of settling | 0.001 cycle, 0.002 chip | 0.00097 cycle rms (0.00197 worst), 0.0039 chip rms (0.0047 worst) | `make accept`, `loops/tec_s16` |
| L2 code bias on CM at zero code Doppler, arms at 0.5 and 1 chip (whole samples), delays 0 and 1/4 sample | 0.002 chip | 0.00193 chip worst | `make accept`, `loops/l2_code_bias_cm_s14` |
| Same run, L1 minus L2 code-carrier divergence against the injected term | | residual 0.0021 chip rms, 0.0040 worst, for an injected change of 0.0010 chip | `make accept`, `loops/tec_s16` |

Synthesis (`make synth`, ASAP7, slow corner, before placement, ideal clocks)
gave 401,801 cells and 113,498 um2 with 22 RAM macros. The core clock misses
533 MHz by 375.5 ps with the flow's speed-oriented ABC script and by
100.6 ps with its area script. The failing paths and the fixes they need are
listed under known issues. Place and route (`make pnr`) has not been run.

## Known issues

Each line is a missed target, a weakness, a check not run, or a feature not
yet built.

- Timing: the first synthesis misses 533 MHz before placement (worst slack
  -375.5 ps with the speed script, -100.6 ps with the area script). Failing
  paths: the AXI write response into the DMA drop counter (now registered at
  the port, not yet re-synthesized); the scheduler's 56-bit next-round
  increment in one cycle, which also breaks the rule to split counters wider
  than 32 bits; the fan-out of the correlator's first-beat flop (needs
  replication); the middle stage of the back end's 34 x 24 aiding multiply
  and its 38-bit CORDIC iterations. The lock unit passes by 6.3 ps on a
  25-bit carry chain. A second synthesis has not been run.
- Turning L2 aiding off or on steps the L2 carrier rate (-2.60 Hz and
  -1.79 Hz in `loops/l2_aid_switch_s13`, against 0.01 Hz). The model and the
  RTL agree. The specification recomputes R2 from W2 alone, which leaves out
  the last L2 proportional correction, a term of about the size of the
  steps. The run is listed in `dv/tests/known_issues.list`.
- The back-end model sets an L2 channel's aiding `want` only when the channel
  is not held, and makes aiding writes only into partners that are not held,
  while the specification says hold plays no part in aiding. No test runs a
  held L2 channel with aiding, so this was not run against the RTL.
- In `loops/tec_s16` (8 L2 dumps of settling) and `loops/tec_long_s16` (20
  dumps) the L2 figures miss their targets: 0.0012 cycle rms (0.0018 worst)
  and 0.0062 chip rms (0.0069 worst) in the longer run, where L1 code also
  reaches 0.0023 chip worst. The code error does not fall with settling, so
  the test's code loop gains against the ionospheric divergence are the
  likely cause. The RTL matches the model bit for bit in both runs. Over the 80 ms window the
  injected divergence changes by 0.0010 chip, less than the 0.0021 chip
  residual, so the run does not yet show that the divergence is recovered.
- No test exists yet for the CL handover (DR6) or for the scintillation and
  CL handover acceptance runs. The L2 code bias on CM was run at two of the
  four quarter-sample delays and passes with little margin, but with arm
  spacings of 8 and 16 samples, so it does not yet cover SR1, which needs
  spacings that are not whole samples. The CL run
  (`loops/l2_code_bias_cl_s15`) is in `make accept` but has not been run. A top-level L2 run takes 20 to 30
  minutes on a loaded machine, so none of them is in CI.
- Place and route, hold after placement and the gate-level simulation of the
  netlist have not been run.
- The back end updates the control context of one dump at a time. It takes
  about 16 cycles per dump with a scheduler that answers in one cycle and
  about 21 with a slower one, against the specification's one entry every 16
  cycles. The round budget still holds (40 dumps in well under a round).
- A fresh L2 channel whose prompt lies within 3 composite chips after the
  start of a code period gives the arms behind the prompt stepped-back
  generator states for up to 3 chips of its first visit, which cannot be
  right across the CM or CL restart. No test covers this start.
- Between CL search loads, a search arm's generator restarts from the CL
  reset state at the CL rollover. The specification leaves those sums
  undefined and no result uses them.
- An `EPOCH_START_HI` write that lands in the very cycle the scheduler
  starts that epoch's block is accepted, but the epoch is missed instead of
  the write being refused. Software should start epochs at least two blocks
  ahead.
- After a sample-domain reset asserts, the two sample pairs captured just
  after it are still written into the rings.
- The lock unit's `in_ready_o` depends combinationally on the input
  channel number. The lock state only starts to move after the first C/N0
  window closes (0.26 s with the reset window of 256 dumps of 1 ms).
- The scheduler's top file is 717 lines and should be split. Its 56-bit block
  comparisons are exercised only below 2^32 blocks.
- The closed-loop CI runs take about 75 s of CPU each, above the 60 s guide.
  The "noise-free" loop runs use a signal at 85 dB-Hz with the smallest noise
  the generator allows.
- `top/dma_1hz` in `make accept` takes about 1460 s.
- `.ci/run` took about 35 minutes in a fresh clone on 8 cores (tests about
  14 minutes, mutants about 15), well above the ten-minute aim.
- The long closed-loop run (`loops/closed_loop_long_s3`) in `make accept`
  has not been run, and the acceptance runs were made one by one, not
  through one `make accept`.
- Mutation table (`dv/mutants/mutants.tsv`, 30 rows drawn across the units,
  half in control logic): the unit tests kill 26 rows, a full-scale prompt
  test added to the lock bench kills M18, M04 is proved equivalent with eqy
  (about 25 minutes on 4 cores, with the configuration that
  `dv/mutants/prove.sh` writes; the script itself was not run end to end,
  and no proof runs in CI), and M20 and M27 are waived with
  their reasons in `dv/mutants/waived.txt`, because they change nothing
  under legal inputs but were not proved.
- Not built: the snapshot decimator, the FFT engine and the acquisition
  controller, and the CL handover sequencer. Their review cases (DR4, DR6,
  DR8, DR9, SR3, SR4) have no test yet, and
  coverage and formal targets are not in CI until the block is feature
  complete.

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | one folder per unit, each with its `.f` file list; `rtl/hwk_top.f` is the whole block |
| `dv/` | reference model and environment (`dv/env`), unit benches (`dv/unit`), top-level bench (`dv/top`), test lists (`dv/tests`), mutation table (`dv/mutants`) |
| `doc/` | specification (`interface.rst`, `tracking.rst`, `lock.rst`), microarchitecture, unit notes, design review |
| `syn/` | elaboration script and checks |
| `sw/include/hwk_regs.h` | register header |

## Building and testing

The test command is `make ci` (lint, elab, test and mutants in that order),
which `.ci/run` calls after installing what it needs. The tools are Verilator 5, slang, Yosys with
`read_slang`, and Python 3 with NumPy.

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on `rtl/hwk_top.f`; waivers with reasons in `rtl/lint/` |
| `make elab` | Yosys reads the whole design, then checks for latches, combinational loops, multiple drivers and undriven nets |
| `make test` | builds every bench in `dv/tests/ci/*.list` and runs each line on its fixed seed |
| `make accept` | the long runs in `dv/tests/accept/*.list` |
| `make mutants` | applies the mutation table's rows of the units listed in `dv/mutants/units.txt` to copies of `rtl/` and runs the named test |
| `make tb TB=name` | builds one bench |
