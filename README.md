# Hawick-GNSS baseband

Hawick-GNSS is a dual-frequency GPS baseband for ionospheric and scintillation
monitoring stations. It takes 4-bit complex L1 and L2 samples on the front
end's sample clock and tracks 20 L1 C/A and 20 L2C channels in one
context-switched correlator on a 533 MHz core clock. Measurements are latched
on one common epoch and delivered through AXI4-Lite registers and an AXI4
write master into host rings. The RTL is SystemVerilog for ASAP7.

```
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
```

## Features

FEATURES

## Measured results

RESULTS

## Known issues

KNOWN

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
