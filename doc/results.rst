Results and open issues
=======================

This document explains the measured results that need more than a line in
the README, and the open issues behind the known-issues list there. Each
figure names the make target and run that measured it.

Tracking loops
--------------

Aided CM pull-in
~~~~~~~~~~~~~~~~

An aided CM channel starts with the carrier error of its install and an
arbitrary carrier phase against the signal. The loop benches gave sets 2
and 3 the same second-order PLL (K1 0.3 and K2 0.03 per 20 ms dump) and
left ``LOCK_PLI`` at its reset value, and the CL variant of ``l2_lock`` did
so until "Aided CL pull-in" below. With a carrier error
of 1 Hz the proportional step of the first dumps then overshoots, and the
phase error returns through the slow root of the loop, about K2/K1 = 0.1 per
dump. From some starting phases the error stays between 0.05 and 0.1 cycle
for ten dumps or more, where cos 2 phi is below the 0.8 of the phase-lock
fraction, so the indicator stays low and the channel stays in
``LockFll``. The phase-lock filter at the reset shift of 3 averages over
about eight dumps, which is 160 ms on L2. It keeps the indicator low for
about ten dumps after the large errors of the first dumps, even behind a
loop that settles in three.

The double-precision loop model with the lock unit's phase-lock filter and
lock states (test plan, "Aided CM pull-in runs") gives this with the earlier
settings. At +1 Hz, 4 of the 8 phases do not reach ``LockPll`` within 16
dumps and two more need 13 and 15 dumps. At -2 Hz none of them does. At
0 and 9/16 cycle, where the first phase error is small, PLL follows from the
7th dump. ``loops_l2/l2_lock_s12`` starts its CM channel at a phase error of
+0.14 cycle (e_p +9145 on the first dump) and stayed in ``LockFll`` with
those settings. Its
earlier run on the RTL before the measurement unit's registered inputs had
-0.18 cycle (e_p -11616) and reached PLL. The bench's host draws its
AXI4-Lite delays from the same random generator as the installed carrier
phase, so a change in the number of register accesses before the L2 install
changes that phase. Which access changed with the registered inputs was not
traced, because the phase at install is arbitrary in operation and the loop
must pull in from any of them.

The fix is in the host settings and needs no RTL change. Set 2 gets an FLL
that removes half of the frequency error per dump and a K2 of 0.23 per dump,
0.08 net of the FLL's share of the proportional step, and ``LOCK_PLI`` gets
a filter shift of 1. The model then reaches ``LockPll`` from the 9th dump at
the latest at 1 Hz and -2 Hz, over 20 noise seeds at 50 dB-Hz. The runs
below install four pairs each at 50 dB-Hz with a code error of 0.2 chip and
check every dump, write-back, latch and record against the model.

.. list-table:: Aided CM pull-in at 50 dB-Hz, PLL limit 10 dumps
   :header-rows: 1

   * - Carrier error
     - Phase (cycle)
     - First e_p (cycle)
     - PLL from dump
     - Model, worst of 20 seeds
     - Run
   * - +1 Hz
     - 0
     - -0.0043
     - 7
     - 7
     - ``l2_pull_in_1hz_low_s21``
   * - +1 Hz
     - 0.125
     - +0.1112
     - 7
     - 7
     - ``l2_pull_in_1hz_low_s21``
   * - +1 Hz
     - 0.25
     - +0.2325
     - 9
     - 9
     - ``l2_pull_in_1hz_low_s21``
   * - +1 Hz
     - 0.375
     - -0.1444
     - 7
     - 8
     - ``l2_pull_in_1hz_low_s21``
   * - +1 Hz
     - 0.5625
     - +0.0582
     - 7
     - 7
     - ``l2_pull_in_1hz_high_s21``
   * - +1 Hz
     - 0.6875
     - +0.1737
     - 8
     - 8
     - ``l2_pull_in_1hz_high_s21``
   * - +1 Hz
     - 0.8125
     - -0.2050
     - 8
     - 9
     - ``l2_pull_in_1hz_high_s21``
   * - +1 Hz
     - 0.9375
     - -0.0819
     - 7
     - 7
     - ``l2_pull_in_1hz_high_s21``
   * - -2 Hz
     - 0
     - +0.0049
     - 8
     - 8
     - ``l2_pull_in_neg2hz_low_s22``
   * - -2 Hz
     - 0.125
     - +0.1394
     - 8
     - 9
     - ``l2_pull_in_neg2hz_low_s22``
   * - -2 Hz
     - 0.25
     - -0.2400
     - 9
     - 9
     - ``l2_pull_in_neg2hz_low_s22``
   * - -2 Hz
     - 0.375
     - -0.1174
     - 8
     - 8
     - ``l2_pull_in_neg2hz_low_s22``
   * - -2 Hz
     - 0.5625
     - +0.0674
     - 8
     - 8
     - ``l2_pull_in_neg2hz_high_s22``
   * - -2 Hz
     - 0.6875
     - +0.2019
     - 8
     - 9
     - ``l2_pull_in_neg2hz_high_s22``
   * - -2 Hz
     - 0.8125
     - -0.1775
     - 8
     - 9
     - ``l2_pull_in_neg2hz_high_s22``
   * - -2 Hz
     - 0.9375
     - -0.0549
     - 8
     - 8
     - ``l2_pull_in_neg2hz_high_s22``

Every run keeps its channels in ``LockPll`` from the dump given to the end,
and every dump, write-back, latch and record matches the model (205 records
and the 60/77 split at 88 epochs in each run). Every run in the table ran on
the RTL merged with these settings, before the back end's lock part, and a
run of four pairs took 727 to 756 CPU-s (``make accept``). The CI run ``loops/l2_pull_in_hard_s21``
installs the pair at 1/4 cycle and +1 Hz alone and reached ``LockPll`` from
the 9th of its 10 dumps (first e_p +0.2382 cycle), and from the 8th (first
e_p +0.2222 cycle) on the RTL of commit 1c48da6. With the same settings
``loops_l2/l2_lock_s12`` started at +0.154 cycle (e_p +10064) on that RTL
and at +0.249 cycle (e_p +16321) on the RTL of commit 1c48da6, and both
times it was in ``LockPll`` from the 8th of its 16 dumps. Dumps are counted from the first
dump after the install, which is shorter than 20 ms. Phases half a cycle
apart start a Costas loop alike, so the eight phases of each carrier error
fall on every sixteenth of a cycle of the Costas range.

The eight phases of the runs do not hold the slowest start. Over 64 phases
(``--phases 64 --dumps 30``, with the model's fall back to ``LockFll`` after
the off count) the worst of 20 seeds at 50 dB-Hz reaches ``LockPll`` from
the 11th dump, one past the limit, and from the 10th with the on count of 3
that the CL runs write. The worst start is -2 Hz at 0.7266 cycle (first e_p
+0.247 cycle), which lies between two phases of the runs.

``LOCK_PLL_COUNT`` is one register, so a station that pulls in CL channels
with the on count of 3 pulls in its CM channels with it too. The rows named
``_pll3_`` repeat the four CM rows with ``+pll_on=3`` and every other
setting as above. They ran on commit cba3623, whose RTL is that of commit
0ca14ff, with ``dv/run_tests.sh accept``, each beside a staged handover
trial on a machine that also ran a layout and other simulations. Every channel is in ``LockPll`` from dump 7 or 8 to
the end of its run. Against the rows with the on count of 4 on commit
496ec94 that is sooner at ten of the sixteen starts (by two dumps at +1 Hz
and 1/4 cycle) and the same at the other six. In each run every dump, write-back,
latch and record matches the model (205 records, and the 60/77 split at 88
epochs), and the runs took 698, 900, 942 and 754 CPU-s in the order of the
table. The model column comes from the sweep of the test plan with
``--pll-on 3``.

.. list-table:: Aided CM pull-in at 50 dB-Hz with ``LOCK_PLL_COUNT`` 0x0A03, PLL limit 10 dumps
   :header-rows: 1

   * - Carrier error
     - Phase (cycle)
     - First e_p (cycle)
     - PLL from dump
     - Model, worst of 20 seeds
     - Run
   * - +1 Hz
     - 0
     - -0.0151
     - 7
     - 7
     - ``l2_pull_in_1hz_low_pll3_s21``
   * - +1 Hz
     - 0.125
     - +0.1109
     - 7
     - 7
     - ``l2_pull_in_1hz_low_pll3_s21``
   * - +1 Hz
     - 0.25
     - +0.2243
     - 7
     - 8
     - ``l2_pull_in_1hz_low_pll3_s21``
   * - +1 Hz
     - 0.375
     - -0.1423
     - 7
     - 7
     - ``l2_pull_in_1hz_low_pll3_s21``
   * - +1 Hz
     - 0.5625
     - +0.0475
     - 7
     - 7
     - ``l2_pull_in_1hz_high_pll3_s21``
   * - +1 Hz
     - 0.6875
     - +0.1733
     - 7
     - 7
     - ``l2_pull_in_1hz_high_pll3_s21``
   * - +1 Hz
     - 0.8125
     - -0.2132
     - 7
     - 8
     - ``l2_pull_in_1hz_high_pll3_s21``
   * - +1 Hz
     - 0.9375
     - -0.0798
     - 7
     - 7
     - ``l2_pull_in_1hz_high_pll3_s21``
   * - -2 Hz
     - 0
     - +0.0054
     - 7
     - 7
     - ``l2_pull_in_neg2hz_low_pll3_s22``
   * - -2 Hz
     - 0.125
     - +0.1286
     - 7
     - 8
     - ``l2_pull_in_neg2hz_low_pll3_s22``
   * - -2 Hz
     - 0.25
     - -0.2485
     - 8
     - 8
     - ``l2_pull_in_neg2hz_low_pll3_s22``
   * - -2 Hz
     - 0.375
     - -0.1255
     - 7
     - 7
     - ``l2_pull_in_neg2hz_low_pll3_s22``
   * - -2 Hz
     - 0.5625
     - +0.0678
     - 7
     - 7
     - ``l2_pull_in_neg2hz_high_pll3_s22``
   * - -2 Hz
     - 0.6875
     - +0.1911
     - 8
     - 8
     - ``l2_pull_in_neg2hz_high_pll3_s22``
   * - -2 Hz
     - 0.8125
     - -0.1860
     - 7
     - 8
     - ``l2_pull_in_neg2hz_high_pll3_s22``
   * - -2 Hz
     - 0.9375
     - -0.0630
     - 7
     - 7
     - ``l2_pull_in_neg2hz_high_pll3_s22``

The first e_p of each start differs from that of the commit 496ec94 runs
by up to 0.011 cycle. Those runs had another RTL, and the cause of the
difference was not traced. The rows with the on count of 4
(``l2_pull_in_*_s21``, ``_s22``) and ``loops/l2_pull_in_hard_s21`` were not
run again.

Neither change is enough alone. In the same model sweep over 20 seeds and
20 dumps, the pull-in gains with the filter shift of 3 reach ``LockPll`` from
the 16th dump at the latest, and the shift of 1 with the earlier gains
leaves four of the sixteen cases outside ``LockPll`` after 20 dumps.

Below 50 dB-Hz the pull-in settings need more dumps. In the model sweep of
the test plan with ``--cn0 40`` the worst of 20 seeds reaches ``LockPll``
from the 12th dump, and with ``--cn0 35`` from the 15th, except at 3/8
cycle and +1 Hz, where one seed is still outside ``LockPll`` after 16
dumps. The earlier settings leave 13 of the 16 cases at 40 dB-Hz and 15 at
35 dB-Hz outside ``LockPll`` after 16 dumps in at least one seed. No
closed-loop run was made below 50 dB-Hz.

``LOCK_PLI`` is one register for both bands, so the shift of 1 also shortens
the filter of every C/A channel. The fix was kept in the settings and the
register was not split per band, for two reasons. The filter runs once per
dump, and a C/A channel dumps at 20 ms after bit sync, so in steady tracking
both bands see the same filter length in time. On the 1 ms C/A dumps before
bit sync the shorter filter holds a locked carrier in ``LockPll`` at least as
well as the shift of 3, because its low dumps rarely come ten in a row, which
the off count of ``LOCK_PLL_COUNT`` needs before the state falls to
``LockFll``. The loop model's hold run shows this on a carrier with no phase
error, with on 4, off 10 and 100,000 dumps per case:

.. list-table:: Share of dumps in ``LockPll`` of a locked carrier
   :header-rows: 1

   * - Dump
     - C/N0 (dB-Hz)
     - Shift 3
     - Shift 1
   * - C/A, 1 ms
     - 30
     - 0.011
     - 0.189
   * - C/A, 1 ms
     - 35
     - 0.497
     - 0.893
   * - C/A, 1 ms
     - 38
     - 0.981
     - 0.998
   * - C/A, 1 ms
     - 40
     - 1.000
     - 1.000
   * - CM, 20 ms
     - 25
     - 0.492
     - 0.891
   * - CM, 20 ms
     - 30
     - 1.000
     - 1.000
   * - C/A, 20 ms
     - 25
     - 0.981
     - 0.999

The table comes from
``python3 dv/env/hwk_loop_float.py --pli-hold --pll-on 4``, which no make
target runs. The cost of the shorter filter is an indicator that asserts
sooner on a carrier that is not yet locked, and so a channel can take the
tracking set before its loop has settled. The model's hold run does not
cover that case, and the closed-loop runs with the pull-in settings ran only
at 50 dB-Hz. A separate shift for L2 dumps is the change to make if a C/A
channel shows such an early PLL at lower C/N0.

Aided CL pull-in
~~~~~~~~~~~~~~~~

A channel installed directly in CL mode runs the four-quadrant PLL and FLL
from its first dump, so its carrier phase at install can be anywhere in the
whole cycle, against half of it for a Costas loop.
``loops_l2/l2_lock_cl_s20`` kept the tracking gains in set 2 and the reset
``LOCK_PLI``, the settings that had left the CM channel in ``LockFll``, and
it failed in the same way. On the RTL of commit b5bbc94 its CL channel
started with a carrier error of 1 Hz and a first e_p of +0.3205 cycle
(21002). The proportional step overshot to -0.11 cycle by the
8th dump, and the error then returned through the slow root of the loop.
It stayed above 0.05 cycle through the 16th dump, and the filtered
indicator rose only on the last two of 25 dumps, so the channel ended in
``LockFll``. Every dump, latch and record matched the model. The
double-precision loop model run as a CL pull-in from the same first e_p
(``--pull-in --cl``) follows the same path, -0.11 cycle at the 9th dump and
-0.015 cycle at the 25th, and stays in ``LockFll`` for 25 dumps without
noise and in each of 20 noise seeds at 50 dB-Hz.

The run passed on earlier RTL, in PLL from the 16th dump, as commit
cc735d6 reported. Run again on that commit for two dumps, it installed its CL channel at block 804
with a first e_p of -0.2596 cycle (-17011), from which the model reaches
``LockPll`` from the 19th dump with the same settings. On commit b5bbc94
the channel was installed at block 548 on another channel number, because
the bench's host draws its AXI4-Lite delays from the same random generator
as the C/A channel number, so a change in the register accesses of the RTL
moves the channels and the install block. The loop itself did not change
between the two, since both runs match the model at every dump. From the
eight phases of the CM sweep, the earlier settings give ``LockPll`` within
10 dumps only from phase 0 at +1 Hz, and 5 of the 16 cases are not in
``LockPll`` after 25 dumps without noise (6 in the worst of 20 seeds).

The CL run now writes the pull-in settings of the README ("Host
settings"), as the CM runs do. From the run's first e_p of +0.3205 cycle
the model then reaches ``LockPll`` from the 9th dump, and from the 11th in
the worst of 20 seeds. The CL sweep over the eight phases, which covers the
whole cycle, is:

.. list-table:: Model sweep of aided CL pull-in with the pull-in settings, 50 dB-Hz
   :header-rows: 1

   * - Phase (cycle)
     - First e_p at +1 Hz
     - PLL from dump, noise-free, worst of 20 seeds
     - First e_p at -2 Hz
     - PLL from dump, noise-free, worst of 20 seeds
   * - 0
     - -0.0100
     - 7, 7
     - +0.0200
     - 7, 8
   * - 0.125
     - +0.1150
     - 7, 7
     - +0.1450
     - 9, 9
   * - 0.25
     - +0.2400
     - 9, 9
     - +0.2700
     - 9, 9
   * - 0.375
     - +0.3650
     - 11, 12
     - +0.3950
     - 12, 12
   * - 0.5625
     - -0.4475
     - 12, 12
     - -0.4175
     - 12, 12
   * - 0.6875
     - -0.3225
     - 9, 11
     - -0.2925
     - 9, 11
   * - 0.8125
     - -0.1975
     - 9, 9
     - -0.1675
     - 8, 9
   * - 0.9375
     - -0.0725
     - 7, 7
     - -0.0425
     - 7, 8

The sweep comes from ``python3 dv/env/hwk_loop_float.py --pull-in --cl
--pll-on 4 --cn0-window 2 --offsets 1.0,-2.0 --pull-gains
C2:2400:20,F2:1640:14 --pli-shift 1 --dumps 20`` with and without
``--seeds 20``. Starts more than about 0.3 cycle from lock need 11 or 12
dumps, past the limit of 10 dumps of the CM runs. The large first error
drives a proportional step of up to 11 Hz, the carrier overshoots by about
0.06 cycle, and the indicator drops once more before its four dumps in a
row. In the same model a pull-in set with K1 0.2 per dump (C1 328, shift
13) and the other pull-in gains reaches ``LockPll`` by the 10th dump in
every case and seed of the eight phases, but with no dump to spare, and
three runs below tried it on the RTL.

The runs ``loops_l2/l2_pull_in_cl_*`` install four CL channels each with
the phases, carrier errors and code error of the CM runs, check them
against the CM runs' limit of 10 dumps, and run 14 dumps so that a channel
that misses the limit still shows when it reaches ``LockPll``. With the CM
pull-in settings in set 2 they gave the table below on commit 1c48da6.

.. list-table:: Aided CL pull-in at 50 dB-Hz with the CM pull-in settings, commit 1c48da6, PLL limit 10 dumps
   :header-rows: 1

   * - Carrier error
     - Phase (cycle)
     - First e_p (cycle)
     - PLL from dump
     - Model, worst of 20 seeds
     - Run
   * - +1 Hz
     - 0
     - -0.0128
     - 7
     - 7
     - ``l2_pull_in_cl_1hz_low_s23``
   * - +1 Hz
     - 0.125
     - +0.1309
     - 7
     - 7
     - ``l2_pull_in_cl_1hz_low_s23``
   * - +1 Hz
     - 0.25
     - +0.2635
     - 11
     - 9
     - ``l2_pull_in_cl_1hz_low_s23``
   * - +1 Hz
     - 0.375
     - +0.3801
     - 12
     - 12
     - ``l2_pull_in_cl_1hz_low_s23``
   * - +1 Hz
     - 0.5625
     - -0.4503
     - 13
     - 12
     - ``l2_pull_in_cl_1hz_high_s23``
   * - +1 Hz
     - 0.6875
     - -0.3066
     - 9
     - 11
     - ``l2_pull_in_cl_1hz_high_s23``
   * - +1 Hz
     - 0.8125
     - -0.1740
     - 8
     - 9
     - ``l2_pull_in_cl_1hz_high_s23``
   * - +1 Hz
     - 0.9375
     - -0.0574
     - 7
     - 7
     - ``l2_pull_in_cl_1hz_high_s23``
   * - -2 Hz
     - 0
     - -0.0013
     - 8
     - 8
     - ``l2_pull_in_cl_neg2hz_low_s24``
   * - -2 Hz
     - 0.125
     - +0.1183
     - 8
     - 9
     - ``l2_pull_in_cl_neg2hz_low_s24``
   * - -2 Hz
     - 0.25
     - +0.2431
     - 9
     - 9
     - ``l2_pull_in_cl_neg2hz_low_s24``
   * - -2 Hz
     - 0.375
     - +0.3746
     - 9
     - 12
     - ``l2_pull_in_cl_neg2hz_low_s24``
   * - -2 Hz
     - 0.5625
     - -0.4388
     - 12
     - 12
     - ``l2_pull_in_cl_neg2hz_high_s24``
   * - -2 Hz
     - 0.6875
     - -0.3193
     - 11
     - 11
     - ``l2_pull_in_cl_neg2hz_high_s24``
   * - -2 Hz
     - 0.8125
     - -0.1944
     - 9
     - 9
     - ``l2_pull_in_cl_neg2hz_high_s24``
   * - -2 Hz
     - 0.9375
     - -0.0629
     - 7
     - 8
     - ``l2_pull_in_cl_neg2hz_high_s24``

Every channel stays in ``LockPll`` from the dump given to the end of its
run, and every dump, write-back, latch and record matches the model (259
records and the 60/77 split at 112 epochs in each run). Five of the 16
channels miss the limit, at 1/4, 3/8 and 9/16 cycle at +1 Hz and at 9/16
and 11/16 cycle at -2 Hz, and none needs more than 13 dumps. Each of the
five starts more than 0.26 cycle from lock, and two other such starts
(+0.375 cycle at -2 Hz, -0.307 cycle at +1 Hz) reach ``LockPll`` from the
9th dump. The model's phases are those of the table above it, so its first
e_p differs from the run's by up to 0.03 cycle, and it takes the L1 aiding as exact, so
the runs differ from it by three dumps fewer to two more. At 1/4 cycle and
+1 Hz the carrier overshot to +0.062 cycle at the 7th dump, the indicator
dropped, and its four dumps in a row came only from the 8th. A run of four
pairs took 1,008 to 1,096 CPU-s.

Three of the runs were repeated with C1 328 (K1 0.2 per dump) in set 2,
with ``+pull_c1=328``, which no make target runs. ``l2_pull_in_cl_1hz_low_s23``
reached ``LockPll`` from dumps 7, 7, 9 and 9 (against 7, 7, 11 and 12),
``l2_pull_in_cl_1hz_high_s23`` from dumps 12, 9, 9 and 7 (against 13, 9, 8
and 7) and ``l2_pull_in_cl_neg2hz_high_s24`` from dumps 9, 9, 9 and 7
(against 12, 11, 9 and 7), and every dump, write-back, latch and record
matched the model (961 to 1,036 CPU-s each). The gain brings four of the
five misses within the limit, and the start at 9/16 cycle and +1 Hz (first
e_p -0.450 cycle, near the loop's unstable point) still needs 12 dumps.
``l2_pull_in_cl_neg2hz_low_s24`` and no CM channel were run with it.

A CL channel installed directly can take a pull-in set of its own, because
the back end picks the set from the ``coef_set`` of the install, so the CL
runs now stage their channels with ``coef_set`` 2 and write sets 4 and 5.
The model sweep was repeated over 64 phases instead of 8 (``--phases 64``),
which spreads the starts over the whole cycle in steps of 1/64 cycle, and
with the lock unit's fall from ``LockPll`` to ``LockFll`` after the off
count, which the model lacked before. Each start runs 30 dumps, so a
channel that falls back after reaching ``LockPll`` counts from its later
entry.

.. list-table:: Model sweep of aided CL pull-in, 64 phases at +1 and -2 Hz, worst of 20 seeds
   :header-rows: 1

   * - Pull-in set
     - ``LOCK_PLL_COUNT`` on
     - PLL from dump at 50, 45 and 40 dB-Hz (worst start)
     - Mean over the starts at 50 dB-Hz
   * - CM pull-in (set 2: K1 0.3, K2 0.23, FLL 0.5)
     - 4
     - 13, 13, 29
     - 9.8
   * - CL pull-in (set 4: K1 0.3, K2 0.17, FLL 0.375)
     - 4
     - 10, 11, 13
     - 9.0
   * - CL pull-in
     - 3
     - 9, 10, 12
     - 8.1

With the on count of 4 no second-order set reaches ``LockPll`` before the
10th dump from every start. A search over C1 from 164 to 900 (shift 13), C2
from 0 to 4,000 (shift 20) and F2 from 0 to 3,300 (shift 14) found 10 dumps
at best at 50 dB-Hz and 11 at 45 dB-Hz, so the gains alone leave no dump
to spare. The limit comes from the lock states more than from the loop.
``LockPll`` can come no earlier than the 7th dump (the first dump stores
its sample, the next four fill the C/N0 window, code lock follows), and a
start 0.35 cycle or more from lock overshoots by about 0.06 cycle near the
5th dump, past the indicator's bound of 0.051 cycle (cos 2 phi of 0.8).
Phase lock is then asserted from the 7th dump, and the on count places
``LockPll`` at the 9th with an on count of 3 or the 10th with 4. A larger
K1 overshoots further and a smaller one arrives later.

A C3 in the pull-in set shortens the pull-in, but set 5 has no C3, so the
acceleration integrator keeps the value it reached in pull-in and ramps the
frequency integrator by it on every dump under set 5. With C3 72 (shift 24,
K3 0.0086 per dump), C1 488, C2 1680 and F2 1472 the phase error drifts out
to about 0.2 cycle after ``LockPll``, and 99 of the 128 noise-free starts
fall back to ``LockFll`` within 30 dumps. With C3 also in set 5 (72 or 36)
71 and 85 of them do. The CL set therefore stays second order.

The chosen settings are the CL pull-in set with ``LOCK_PLL_COUNT`` 0x0A03,
which leaves one dump to spare at 50 dB-Hz and none at 45 dB-Hz in the
model. ``LOCK_PLL_COUNT`` is one register for every channel, so the on
count of 3 also applies to C/A channels and to CM channels pulled in at the
same time. For the CM pull-in set the model gives 10 dumps at worst over
the 64 phases with it, against 11 with the on count of 4, and the handover
runs already use 3. The CM pull-in rows were not run with it. On a C/A
channel an on count of 3 declares PLL after 3 ms of phase lock.

The sweep comes from ``python3 dv/env/hwk_loop_float.py --pull-in --cl
--pll-on 3 --cn0-window 2 --offsets 1.0,-2.0 --pull-gains
C1:492:13,C2:1800:20,F2:1230:14 --pli-shift 1 --dumps 30 --phases 64
--seeds 20``, with ``--cn0`` for the lower levels and ``--pll-on 4`` or the
CM pull-in gains for the other rows.

The four CL rows were run again with these settings, on the bench of
commit c5d56a8 and the RTL of commit 765ae82:

.. list-table:: Aided CL pull-in at 50 dB-Hz with the CL pull-in settings, PLL limit 10 dumps
   :header-rows: 1

   * - Carrier error
     - Phase (cycle)
     - First e_p (cycle)
     - PLL from dump
     - Model, worst of 20 seeds
     - Run
   * - +1 Hz
     - 0
     - +0.0113
     - 7
     - 7
     - ``l2_pull_in_cl_1hz_low_s23``
   * - +1 Hz
     - 0.125
     - +0.1298
     - 7
     - 7
     - ``l2_pull_in_cl_1hz_low_s23``
   * - +1 Hz
     - 0.25
     - +0.2548
     - 7
     - 8
     - ``l2_pull_in_cl_1hz_low_s23``
   * - +1 Hz
     - 0.375
     - +0.3974
     - 8
     - 9
     - ``l2_pull_in_cl_1hz_low_s23``
   * - +1 Hz
     - 0.5625
     - -0.4262
     - 8
     - 8
     - ``l2_pull_in_cl_1hz_high_s23``
   * - +1 Hz
     - 0.6875
     - -0.3076
     - 8
     - 8
     - ``l2_pull_in_cl_1hz_high_s23``
   * - +1 Hz
     - 0.8125
     - -0.1826
     - 7
     - 8
     - ``l2_pull_in_cl_1hz_high_s23``
   * - +1 Hz
     - 0.9375
     - -0.0401
     - 7
     - 7
     - ``l2_pull_in_cl_1hz_high_s23``
   * - -2 Hz
     - 0
     - -0.0123
     - 7
     - 7
     - ``l2_pull_in_cl_neg2hz_low_s24``
   * - -2 Hz
     - 0.125
     - +0.1147
     - 7
     - 8
     - ``l2_pull_in_cl_neg2hz_low_s24``
   * - -2 Hz
     - 0.25
     - +0.2381
     - 8
     - 9
     - ``l2_pull_in_cl_neg2hz_low_s24``
   * - -2 Hz
     - 0.375
     - +0.3615
     - 8
     - 8
     - ``l2_pull_in_cl_neg2hz_low_s24``
   * - -2 Hz
     - 0.5625
     - -0.4499
     - 9
     - 9
     - ``l2_pull_in_cl_neg2hz_high_s24``
   * - -2 Hz
     - 0.6875
     - -0.3228
     - 8
     - 9
     - ``l2_pull_in_cl_neg2hz_high_s24``
   * - -2 Hz
     - 0.8125
     - -0.1995
     - 8
     - 8
     - ``l2_pull_in_cl_neg2hz_high_s24``
   * - -2 Hz
     - 0.9375
     - -0.0760
     - 7
     - 7
     - ``l2_pull_in_cl_neg2hz_high_s24``

Every channel reaches ``LockPll`` by the 9th dump and stays in it to the
end of its 14 dumps with phase lock asserted at the last dump, and every
dump, write-back, latch and record matches the model (259 records and the
60/77 split at 112 epochs in the +1 Hz runs, 268 and 116 in the -2 Hz
runs). The slowest start is the one nearest half a cycle (-0.450 cycle at
-2 Hz, 9 dumps), and no run differs from the model by more than one dump.
The final L2 carrier error that the bench checks against 2 Hz reads 0.40 to
0.91 Hz. A run of four pairs took 1,785 to 1,908 CPU-s on a machine loaded
with other runs.


A channel that reaches CL through the handover does not start in this
state. The lock specification ("CL handover") lets the sequencer search and
verify only while the lock result is ``LockPll`` with code lock, and the
takeover's half-cycle step enters the loop as e_p + 2^15 on the first CL
dump. The phase-lock filter's I^2 - Q^2 is the same for phases half a cycle
apart, so the step leaves the indicator and the lock state unchanged, and
the channel enters CL tracking in ``LockPll`` on set 3. Only a later loss
of lock puts it on set 2. The channel keeps the ``coef_set`` of its install
through the handover, so it pulls in on the CM pull-in set, as the runs on
commit 1c48da6 did, and not on the CL pull-in set.
This follows from the specification, and no handover run was made on this
release's RTL. The same property of the indicator means that it cannot
tell a four-quadrant loop near half a cycle from one in lock. In the model's
pull-ins the first 5 dumps are held in ``LockNone`` until code lock, by
which time every start has left that region, but no run checks it at lower
C/N0.

C/N0 error
~~~~~~~~~~

The ``loops_l1/cn0_*`` runs start one C/A channel 30 Hz and 0.1 chip off
the signal, close a C/N0 window every 64 dumps (``LOCK_CN0_WIN`` 6) and
average the estimates that the records carry over the four windows after
the one in which code lock is set. The signal has no data bits, so bit sync
is never declared and the channel dumps every millisecond for the whole run.

The miss of ``cn0_35_s7`` on commit 1c48da6 (33.62 dB-Hz, 1.38 dB low) has
three causes, which the double-precision loop model run with ``--cn0-run``
separates. The model runs the channel's loops, the generator's chip shape
and 4-bit levels, the lock unit's indicator, lock states and moment windows,
and the testbench's averaging, and it shares no code with the design or the
reference model.

- The generator band-limits each chip edge with a ramp of 1/8 chip on
  either side, which costs 0.56 dB of correlation power against the
  rectangular replica, and its 4-bit levels cost 0.09 dB. The prompt
  therefore sees 34.35 dB-Hz when the generator is set to 35 dB-Hz, and
  every ``cn0`` row starts 0.65 dB low. The 40 dB-Hz row read 39.30 dB-Hz.
- A 1 ms prompt at 35 dB-Hz has a signal-to-noise ratio of 3.2, so the
  filtered cos 2 phi of even a locked carrier averages 3.2/4.2 = 0.76, below
  the phase-lock fraction of 0.8. The channel never reaches ``LockPll`` and
  keeps coefficient set 0, the L1 pull-in set, whose FLL removes a quarter of
  the frequency error per dump and whose DLL has K1 0.125 per dump. At this
  C/N0 those gains let the carrier wander and the code jitter, and the FLL
  can settle 500 Hz off the signal, at the false lock of the Costas FLL on
  1 ms dumps. Both lose prompt power, and the moment estimator reads the
  power variation as noise.
- The moment estimate of one 64-dump window spreads by about 1.3 dB at
  35 dB-Hz on 1 ms dumps, so the mean of four windows spreads by 0.65 dB.

The shared ``LOCK_PLI`` is not involved, because the ``cn0`` runs do not
write it and keep the reset filter shift of 3. Nothing points to the RTL
either, since every record of the run matched the reference model.

The closed loop shows the second effect. ``cn0_35_s7`` run with ``+trace`` on
commit a51c091 with its earlier settings stayed in ``LockFll`` from code
lock at the 66th dump on, its e_p spread over the whole Costas range, and
the carrier rate it wrote was 139 Hz rms from the true Doppler over dumps 66
to 168 (between +111 and -344 Hz). That run was stopped after 276 dumps and
gave no C/N0 figure.

The row now writes the slow L1 code loop of the dual-frequency runs (K1
0.031 and K2 0.00049 per dump in both sets) and an FLL of 1/16 per dump in
set 0, because its channel keeps the pull-in set for the whole run. The
other ``cn0`` rows reach ``LockPll`` and keep their settings. Over 100 seeds
of the model:

.. list-table:: Loop model of ``cn0_35_s7``, 100 seeds
   :header-rows: 1

   * - Settings
     - Seeds with the FLL 500 Hz off
     - Carrier rate error, code error (rms, other seeds)
     - Error against 35 dB-Hz (mean, spread)
     - Seeds beyond 1 dB
   * - Earlier (set 0 FLL 0.25, DLL K1 0.125)
     - 28 (mean error -8.2 dB)
     - 54 Hz, 0.082 chip
     - -2.73 dB, 4.5 dB (-0.60 dB, 0.69 dB without the 28)
     - 46
   * - Present (set 0 FLL 0.0625, DLL K1 0.031)
     - 0
     - 24 Hz, 0.051 chip
     - -0.55 dB, 0.63 dB
     - 25, every one below

The table comes from ``python3 dv/env/hwk_loop_float.py --cn0-run --cn0 35
--pll-on 8 --cn0-window 6 --dumps 420 --seeds 100``, with ``--l1-code
D1:128:10,D2:32:14 --l1-pull F2:256:10`` for the present settings, which no
make target runs. Against the 34.35 dB-Hz at the prompt the present
settings give a mean error of +0.10 dB, with 14 of the 100 seeds beyond
1 dB. Longer windows do not bring the row inside the target against the
generator's setting, because the 0.65 dB of the chain stays: 256-dump
windows give -0.70 dB mean, a spread of 0.37 dB and 22 seeds of 100 beyond
1 dB. At 40 dB-Hz with the earlier settings the model gives -0.52 dB mean,
a spread of 0.48 dB and 17 seeds beyond 1 dB, so each ``cn0`` row is one
draw from a spread of that size.

On the RTL of commit 765ae82, with the bench of commit 5d48d22,
``cn0_35_s7`` now passes. The channel stayed in ``LockFll`` after code lock,
as the indicator predicts, the four windows read 35.06, 34.07, 32.58 and
36.66 dB-Hz, and their mean of 34.59 dB-Hz is 0.41 dB below the generator's
setting, with every record bit exact (1,742 CPU-s). The spread of the four
windows is that of the model's single window, so the pass is one draw of
the model's distribution and not a margin.

Dual-frequency runs
~~~~~~~~~~~~~~~~~~~

With the noise off, the dual-frequency code figures depend on the L1
Doppler. At the nominal code rate a chip is exactly 16 samples, so every
chip edge of a dump falls at the same phase within a sample, and the
generator's 4-bit samples of an edge's ramp, which no noise dithers, move
the zero of the early-minus-late discriminator with that phase: by up to
0.0085 chip on C/A (arms at 0.5 chip) and 0.0072 chip on CM (arms at 0.125
chip) in the loop model (``dv/env/hwk_loop_float.py --edge-bias``, which no
make target runs). The code Doppler slides the edges across the samples,
one sample in 96.25/|D| s for an L1 Doppler D, and a code loop averages the
error only where that slide is fast compared with the loop. The settings of
``loops_l2/tec_l1_code_s16`` (L1 K1 0.031 per 1 ms dump in both sets, CM K1
0.40 per 20 ms dump in both) met the targets at the L1 Doppler of seed 16
(1675 Hz) and miss at 405 Hz: ``tec_l1_code_dop405_s16`` gives 0.0040 chip
on L1 and 0.0039 chip on CM, worst epochs, every record bit exact (3,176
CPU-s).

The host settings narrow the tracking sets' code loops to a natural
frequency of 2.8 rad/s (L1 K1 0.0039 per 1 ms dump, CM K1 0.078 per 20 ms
dump, damping 0.71), and give the pull-in sets code loops that settle before
``LockPll`` without leaving a charge in the code integrator (test plan,
"Sub-sample phase of the chip edges"). In the RTL with these sets,
``tec_track_s16`` (1675 Hz), ``tec_track_dop405_s16`` and
``tec_track_dop1032_s16`` meet every target (L1 code 0.00073, 0.00079 and
0.00070 chip, CM code 0.00022, 0.00045 and 0.00042 chip, worst epochs), and
``tec_track_dop200_s16`` meets them at 200 Hz over a 50-dump window (0.0012
chip on L1, 0.0014 chip on CM), every record bit exact. In the loop model
the L1 code error is 0.0019 chip at 200 Hz and below 0.0014 chip from 300 to
4000 Hz. Below about 200 Hz the target is missed: the model gives 0.0024
chip at 150 Hz, 0.0034 chip at 100 Hz and 0.0058 chip at 50 Hz on L1,
``tec_track_dop100_s16`` gives 0.0030 chip on L1 and 0.0033 chip on CM at
100 Hz (every record bit exact), and at zero Doppler, where the edges do not
move, the loop holds the error of whatever phase they sit at, up to 0.0085
chip. A narrower loop lowers the Doppler below which the target is missed
and settles more slowly, and no code loop averages edges that do not move,
so this miss is listed in the README's known issues. With the noise of the
L1 steady-state runs (85 dB-Hz, sigma of 1 level) the sub-sample error is
smooth and at most 0.0013 chip (``--edge-bias --noise-sigma 1 --cn0 85``),
which the default L1 code loop keeps below 0.0014 chip at every Doppler of
the model, and ``loops_l1/steady_dop405_s4`` measures 0.0010 chip rms at 405
Hz.

The narrow loops need about 1.3 s in ``LockPll`` to absorb the start errors
and the code-carrier divergence rate (about 2.5 s with the fast ionospheric
term), so their runs take the window after 75 L2 dumps (125 with the fast
term) and cost 5,800 to 9,700 CPU-s each. With the fast ionospheric term
``tec_iono_fast_track_s16`` meets every target: L1 code 0.0015 chip and CM
code 0.00062 chip worst, divergence residual 0.00028 chip against an
injected change of 0.0259 chip, every record bit exact.

With the CM arms at 0.5 chip, the CL chips that the CM slot's early and late
arms take beside each CM chip move the CM code by 0.0039 chip rms from dump to
dump, because each CM period meets another part of the CL code (0.0078 chip
worst in ``tec_gains_s16``, reproduced by the loop model). Arms at 0.125 chip
reduce it below the target. ``tec_s16`` and ``tec_long_s16`` keep older L2
gains, which are still settling in their windows. Every run is bit exact
against the reference model and takes about 30 CPU-minutes.

L2 code bias
~~~~~~~~~~~~

Arm spacings that are not whole samples (review case SR1) are measured on CM
and CL with arms at plus and minus 0.2 chip
(``loops_l2/l2_code_bias_cm_frac_s17``, ``loops_l2/l2_code_bias_cl_frac_s18``)
and both pass. The CL run installs its channel directly in CL mode. At the
reset ``LOCK_IQ_SHIFT`` the 20 ms prompt of the 85 dB-Hz signal saturates the
lock unit's 16-bit prompt about 16-fold, so the runs set the shift to 13 and
use a first-order carrier-aided DLL (test plan, "L2 code bias runs").
``LOCK_IQ_EXTRA`` now lets the host give L2 dumps a larger shift than 1 ms
C/A dumps, and ``lock/iq_band_s1`` shows the same indicator on both bands at
50 and 85 dB-Hz with it. The code bias runs were not repeated with it.

The CL run with arms at 0.5 chip (``loops_l2/l2_code_bias_cl_s15``) misses
0.002 chip at two of its four delays. Its code discriminator varies from dump
to dump on the noise-free signal. The dual-frequency runs trace the same kind
of variation on CM to the neighbouring chips of the other slot inside arms at
0.5 chip, but the CL case was not modelled. The CM run with whole-sample
spacings (``loops_l2/l2_code_bias_cm_s14``) was measured with earlier
settings and not repeated.

Scintillation and fades
~~~~~~~~~~~~~~~~~~~~~~~

The moment C/N0 of a window that holds part of a 15 dB fade reads the power
change as noise (a window with two of four dumps 15 dB down gives 14 dB-Hz
even with no noise). Code lock therefore clears only after
``LOCK_CODE_COUNT`` consecutive windows below the loss threshold, and the
scintillation runs set the count to 2. At a count of 2 a fade shorter than
two C/N0 windows can still clear code lock, because both of its edge windows
may read low.

One ``LOCK_IQ_SHIFT`` served every channel until ``LOCK_IQ_EXTRA`` was added.
A 20 ms L2 prompt is ten times a 1 ms C/A prompt of equal power, so without
the extra shift a strong L2 signal saturates the prompt and blinds the
phase-lock indicator.

Correlator and handover
-----------------------

After a takeover's period adjustment the prompt's CL generator keeps its own
sequence until the takeover load, and a prompt sample that lags the takeover
epoch still takes a chip of that sequence into the first CL dump. The
interface specification states this sequence ("Accumulation"), including the
case of a prompt on composite chips 0 to 2, where the sequence follows the
correlator's stored position three chips behind. That case describes the RTL
as built rather than a chosen rule, and only the correlator bench reaches it
(``corr/l2_take_adjust_s18``).

A fresh L2 channel staged on composite chip 0, 1 or 2 spends 10 cycles in
correlator setup instead of 6, or 88 in CL period 0, and needs ``JUMP_ROW``
loaded. Only the correlator bench starts channels there
(``corr/l2_restart_s12``), and the top-level harness does not load
``JUMP_ROW``.

Between CL search loads, a search arm's generator restarts from the CL reset
state at the CL rollover. The specification leaves those sums undefined and
no result uses them.

Handover trials
---------------

The staged one-pair trials at 38 dB-Hz (``l2_handover/pair_38db_s501`` to
``s520``) stage the L1 channel on the signal and let it declare bit sync and
reach ``LockPll`` on 20 ms dumps before the aided L2 channel is installed on
the signal (test plan, "Staged pair trials"). The seed draws the PRN, the L1
Doppler and the true class, and no two trials draw the same three (for the
trials not run, as printed by a start of each run). The trials of commit
1c48da6 ran on one build of that commit through ``make accept`` with
``RUNS`` naming them, two at a time and each under the 7,200 s run limit.
``s501`` to ``s509`` ran earlier on the RTL and bench of commit 24350bc,
whose last RTL change is adb4b8c, and the RTL has changed since. Every run
compared every dump, write-back, latch, record and status read with the
model, and a run that found no difference is shown as matched. ``s518`` to
``s520`` ran on commit cba3623, whose RTL and benches are those of commit
0ca14ff, in the same way, each beside one other simulation. The commit
column gives the commit each result comes from.

Before those runs the trial bench was read to check that the seed chooses
the satellite, Doppler and true class. ``test_design_trials`` shuffles the
32 PRNs with the bench's own generator, seeded from ``+seed``, and the
same generator draws the L1 Doppler, code phase and carrier phase of each
pair and its true class, which ``place_trial_class`` sets at the E0 of pass
0 by moving the signal's CL code by whole CM periods. A start of ``s501``,
``s505`` and ``s518`` to ``s520`` on that commit printed the PRN, Doppler
and true class that the table gives for each, five PRNs and five Dopplers
with no repeat, so the bench needed no change.

.. list-table::
   :header-rows: 1

   * - Seed
     - PRN
     - L1 Doppler (Hz)
     - True class
     - Class found
     - Pass
     - Verified
     - CPU-s
     - Commit
     - Against the model
   * - 501
     - 31
     - -1,203
     - 37
     - 37
     - 0
     - yes
     - 2,142
     - 24350bc
     - every result matched
   * - 502
     - 10
     - -1,495
     - 44
     - 44
     - 0
     - yes
     - 2,137
     - 24350bc
     - every result matched
   * - 503
     - 8
     - -357
     - 38
     - 38
     - 0
     - yes
     - 2,159
     - 24350bc
     - every result matched
   * - 504
     - 26
     - +1,961
     - 6
     - 6
     - 0
     - yes
     - 2,711
     - 24350bc
     - every result matched
   * - 505
     - 23
     - +299
     - 68
     - 68
     - 0
     - yes
     - 2,323
     - 24350bc
     - every result matched
   * - 506
     - 23
     - +815
     - 2
     - 2
     - 0
     - yes
     - 2,682
     - 24350bc
     - every result matched
   * - 507
     - 27
     - -218
     - 65 in pass 0, 12 in pass 1
     - 12
     - 1
     - yes
     - 2,774
     - 24350bc
     - every result matched
   * - 508
     - 9
     - +652
     - 2
     - 2
     - 0
     - yes
     - 2,435
     - 24350bc
     - every result matched
   * - 509
     - 9
     - +1,226
     - 44
     - 44
     - 0
     - yes
     - 2,233
     - 24350bc
     - every result matched
   * - 510
     - 14
     - +1,011
     - 62
     - 62
     - 0
     - yes
     - 2,286
     - 1c48da6
     - every result matched
   * - 511
     - 31
     - +2,905
     - 59
     - 59
     - 0
     - yes
     - 2,211
     - 1c48da6
     - every result matched
   * - 512
     - 32
     - +993
     - 52
     - 52
     - 0
     - yes
     - 2,363
     - 1c48da6
     - every result matched
   * - 513
     - 15
     - +477
     - 30 in pass 0, 55 in pass 1
     - 55
     - 1
     - yes
     - 3,363
     - 1c48da6
     - every result matched
   * - 514
     - 16
     - +1,676
     - 11
     - 11
     - 0
     - yes
     - 2,553
     - 1c48da6
     - every result matched
   * - 515
     - 15
     - -1,024
     - 42
     - 42
     - 0
     - yes
     - 2,287
     - 0490f9e
     - every result matched
   * - 516
     - 13
     - +2,253
     - 73
     - 73
     - 0
     - yes
     - 2,312
     - 0490f9e
     - every result matched
   * - 517
     - 4
     - +1,877
     - 63
     - 63
     - 0
     - yes
     - 2,724
     - 0490f9e
     - every result matched
   * - 518
     - 16
     - -457
     - 24
     - 24
     - 0
     - yes
     - 2,450
     - cba3623
     - every result matched
   * - 519
     - 2
     - +806
     - 70
     - 70
     - 0
     - yes
     - 3,463
     - cba3623
     - every result matched
   * - 520
     - 30
     - +2,601
     - 37
     - 37
     - 0
     - yes
     - 3,806
     - cba3623
     - every result matched

On commit 1c48da6 ``s510`` to ``s514`` ran to their end, each verified the
true class with every result matching the model, and none verified a wrong
class. ``s510`` to ``s512`` and ``s514`` verified it in pass 0 after 35 L2
dumps. In ``s513`` the winner of pass 0 failed its fourth and last
verification dump (pass 1 began 25 dumps after the E0 of pass 0), and pass 1
verified the true class after 60 dumps in all. ``s501`` to ``s509`` were not
run again on it.

On commit 0490f9e, whose RTL has the back end's registered outputs and
discriminator part and the correlator's queue room fixes, ``s515`` to
``s517`` ran to their end, and each verified the true class in pass 0 after
35 L2 dumps with every result matching the model (226 to 260 records and
34 status reads each).

On commit cba3623 ``s518`` to ``s520`` ran to their end and verified the
true class in pass 0 after 35 L2 dumps, with every result matching the
model (236, 282 and 306 records, 34 status reads each). The log of each pass
gives the winner, its metric, the runner-up's metric and the true class:

.. list-table:: Passes of the trials on commit cba3623
   :header-rows: 1

   * - Seed
     - Pass
     - Winner
     - Metric
     - Runner-up
     - True class
     - Verification
     - CL code at the end (composite chip)
   * - 518
     - 0
     - 24
     - 572,857
     - 114,053
     - 24
     - verified
     - 0.0902
   * - 519
     - 0
     - 70
     - 806,405
     - 112,642
     - 70
     - verified
     - 0.0024
   * - 520
     - 0
     - 37
     - 1,106,725
     - 94,849
     - 37
     - verified
     - -0.1149

No trial reached pass 1, and no wrong class passed verification, so none
shows data corruption. The L1 channel was ready for its partner after 771,
794 and 844 L1 dumps. ``s501`` to ``s509`` were not run on this
commit, because a trial takes 40 to 65 minutes on this machine and none
could end before the stop. Of the 20 trials all have run, 11 on the RTL of
this release or of commits 1c48da6 and 0490f9e, all correct within two
passes and none with data corruption.

On commit 24350bc ``s501`` to ``s509`` each verified the true class, eight
in pass 0 after 35 L2 dumps and ``s507`` in pass 1 after 57. In ``s507`` the
winner of pass 0 failed its first verification dump. Both ``s507`` and
``s513`` ran before the bench logged the winner of each pass, so for them a
true class that verification rejected cannot be told from a wrong class
that it caught. The bench now gives, for every pass, the winning class with
its metric, the runner-up's metric and the true class, and whether
verification accepted or rejected the winner.

No trial on any of these commits verified a wrong class. Every verified CL
code was within 0.176 composite chip of the signal at the end, against the
bench's limit of 0.5. The L1 channel was ready for its partner 0.84 to
1.66 s into the signal (745 to 844 L1 dumps), and a trial took 2,137 to
3,806 CPU-s. The
acceptance figure of 18 of 20 on one commit is neither shown nor missed.

Staging of the L1 channel
~~~~~~~~~~~~~~~~~~~~~~~~~

In the earlier staging the L1 channel tracked 1 ms dumps at 38 dB-Hz without
bit sync, mostly in ``LockFll``, with the sets of ``tb_loops``, and its
carrier rate moved by tens of hertz about the true Doppler from dump to
dump. In ``s503`` the aiding error over the eleventh search dump of pass 0
added up to -0.45 L2 cycle (one L1 dump was 114 Hz off), the Costas loop
settled half a cycle away, and the phase-lock indicator stayed low for the
10 dumps of the ``off`` count of ``LOCK_PLL_COUNT``. The state fell to
``LockFll`` at the first verification dump, which ended the pass, and the
search that followed reached the bound of 100 dumps. ``s507``, ``s511``,
``s513`` and ``s518`` restarted pass 0 in the same way and then verified
the true class. Those 20 trials ran on earlier RTL with PRN 25 on L1 in
every trial, because the bench's shuffle did not follow the seed, and 19
verified the true class (18 in pass 0).

A station runs the L1 channel to bit sync and PLL before it relies on the
aiding. The sets of ``tb_loops`` cannot do this on 20 ms dumps, because
their proportional carrier gain of 0.12 per 1 ms dump becomes 2.4 per
20 ms dump (tracking specification, "Integration time"). The staged trials
therefore give the L1 channel the L2 sets (0.3 per 20 ms dump). The model
alone shows that the staging is reached at 38 dB-Hz. The first four trials
of ``l1_trials_38db_s700`` (``+trials=4``, 204 CPU-s) gave the figures
below, and the full run of 20 trials was not made.

.. list-table::
   :header-rows: 1

   * - Trial
     - Bit sync at dump
     - Ready at dump (signal)
     - Dumps out of PLL after it
     - L1 rate error, rms and worst (Hz)
     - Worst aiding error over one L2 dump (L2 cycle)
   * - 700
     - 781
     - 798 (1.120 s)
     - 0 of 60
     - 0.198, 0.462
     - 0.0072
   * - 701
     - 801
     - 820 (1.179 s)
     - 0 of 60
     - 0.206, 0.497
     - 0.0078
   * - 702
     - 801
     - 806 (0.899 s)
     - 0 of 60
     - 0.199, 0.528
     - 0.0082
   * - 703
     - 781
     - 786 (0.879 s)
     - 0 of 60
     - 0.218, 0.630
     - 0.0098

Code lock was set from the sixth dump in every trial. The mean prompt
magnitude of the 20 ms dumps is 19.0 to 19.7 times that of the 1 ms dumps,
so the bit edges were found on the right millisecond. The aiding error of
the staged L1 channel is about 45 times smaller than the 0.45 cycle that
ended pass 0 of the earlier ``s503``. The data bits of the staged signal
change sign at every bit edge, which halves the time to the 40 sign changes
of ``LOCK_BS_MIN`` against random data. Random data bits were not run.

Acquisition
-----------

In ``acq_smoke/cm_host`` the record's FFT saturation flag is set with the
reset schedules, and which frame clips was not analysed. With a product shift
of 12 the same search clipped its products and ranked the wrong Doppler bin
first, so the product shift of 16 is used there. The reset product shift of
16 was chosen from one bench search, and the searches in the tests set their
own schedules and product shift.

The CM search from an L1 channel's window (``acq_track/acq_cm_l1_s27``) and
the status 3 record of a locked source without bit sync
(``acq_track/acq_cm_checks_lock_s24``) run only in ``make accept``, because
they need a tracking channel. A source whose newest epoch fields carry
another generation than its latch entry has no test. A found PRN handed to
tracking (``acq_track/acq_track_s21``, ``acq_track_s25``) pulls in to lock
and bit sync in ``make accept`` only, because tracking in the closed-loop
bench costs about 50 ms of CPU per block.

A snapshot latch taken by the scheduler just before a release can still reach
the latch store after the release, where it is dropped because it does not
match a capture in progress.

FFT engine
----------

The arithmetic of the FFT specification reaches -63.17 dB error vector
magnitude on the acceptance's off-bin tone (bin 137.37, schedule
``11111111111``), against -60 dB (``fft/evm_tone_off`` on commit 8f09ce1),
and gave -62.69 dB before stages 2, 4, 6 and 8 kept two fraction bits from
their butterflies into their products. With one fraction
bit between the stages of each radix-2^2 element only, the same tone gave
-60.09 dB and its theoretical floor was -60.15 dB, set by stages 11 and 10,
which each dropped bits at full output scale. Stage 10 now passes two
fraction bits to stage 11 inside the output part, so stage 10 no longer
rounds and stage 11 rounds once. The error budget in the FFT specification
("Error budget") gives the split.

Off-bin tones vary with bin and phase, because their rounding errors are not
white. The ``fft/evm_tone_spread`` run (``make test``, ``tb_fft
+test=tones``) sends 40 tones at random bins and phases at each of 0, -12 and
-24 dB through the engine in both directions and fails if any of the 240
frames exceeds -60 dB. It took 3 CPU-s.

.. list-table:: Worst EVM of the off-bin tone set, both directions (dB)
   :header-rows: 1

   * - RTL
     - 0 dB
     - -12 dB
     - -24 dB
     - Frames above -60 dB
   * - One fraction bit (before)
     - -59.10
     - -59.20
     - -59.41
     - 24 of 240
   * - Two fraction bits into stage 11
     - -62.61
     - -61.43
     - -62.16
     - 0 of 240
   * - Also two fraction bits into the products of stages 2 to 8
     - -63.07
     - -61.62
     - -62.54
     - 0 of 240

The first two rows are the same run, built from the RTL and models before
each change, and the last is commit 8f09ce1. Every row equals
``dv/unit/fft/fft_budget.py --spread`` for its arithmetic, and the engine's
outputs of the last equal the model's bit for bit (``fft_budget.py
--check`` on a ``+dump`` of the run).

Tones outside the set come closer to the bound. ``fft_budget.py --wide``,
which no make target runs, draws 1000 tones per level across the band (bins
1 to 2047) and 1000 within 0.1 bin of a bin. None exceeds -60 dB, and the
worst are -60.83 dB across the band and -60.62 dB near a bin (bin 1870.03 at
0 dB, both directions). With one fraction bit 70 to 141 of each thousand
across the band and 178 to 285 near a bin exceeded -60 dB. Tones a few
hundredths of a bin from a bin are the worst. One of them (bin 722.0124 at
0 dB) was searched over phase. At 1.5318 rad it gives -59.95 dB forward at
0 dB and -59.99 dB at -12 dB in both directions, and the engine gives the
same in ``fft/evm_tone_tuned`` (``make test``). In its 0 dB
forward frame the rounding of stage 11 meets a tie in 46% of its components
instead of about 12%. The error of stage 11 alone is then -61.3 dB instead
of the -63.97 dB of uniform rounding (``fft_budget.py --budget``), and
the sources together give 0.75 dB more than their powers added. Nearly every
bin of this tone holds a real part close to 0.56 output steps, the tone's
leakage, and element 0 of every block of eight after stage 8 holds the same
value. Stage 8 rounded that element to an integer in the same direction in
every block, which moved every bin by about -0.06 of a step, so stage 11 then
met 0.5 exactly and rounded it to 0.

With two fraction bits kept from the butterflies of stages 2, 4, 6 and 8
into their products (commit 8f09ce1), ``fft/evm_tone_tuned`` passes with
-60.18 dB forward at 0 dB and -60.19 to -60.28 dB in its other five frames.
The wide sets give -60.98 dB across the band and -60.74 dB near a bin at
0 dB as their worst (``fft_budget.py --wide``), and a local search of bin
and phase near bin 722.0124 in the same model found -60.32 dB at bin
722.01268 and phase 1.5308 rad. The error budget (``fft_budget.py
--budget``) gives the tuned tone -61.33 dB from stage 11 alone, so its
margin is set by the output rounding and not by the stages before it.

The schedule search finds schedules tied with both reset schedules
(``fft/schedules`` on commit 8f09ce1: 01001100111 with 01010101011 at
-71.94 dB, 11101100110 with 11110101010 at -70.55 dB), so the reset
schedules are tied for best, not uniquely best.

An earlier probe of 24 random one-line faults of the engine is not kept and
is not part of any figure. Its loop-bound cases were read again against the
present engine, and every loop and constant index was found in range.

The read hold register of ``hwk_ram_sp`` took about 8,600 cells including
2,855 flops of the engine in a synthesis that kept the hierarchy. The engine
clears ``HoldRead`` on every RAM, and the part synthesis
(``make submodules UNIT=fft``) fell from 123,481 to 120,032 cells, because
flattening had already removed the half of each delay line's hold register
that was never selected. The bench's nine CI runs that write their outputs
(``+dump``) gave the same words, exponents and flags before and after, and a
planted read of the stale word in a copy of the delay line failed the
bench's random test (seed 1, 20 frames) with every output of its first frames
wrong. The other users of the wrapper keep the
hold, because their reads were not checked.

With the present SDC every part of the engine meets 533 MHz after the pairs
and the output part register their inputs. Before that, the first stage of
each part took the frame valid and word index from its ports into the
butterflies and missed by 579 to 941 ps.

Cut parts
---------

With the present SDC, which gives an input 1,000 ps of logic to its first
register, every cut part of the correlator and the acquisition unit meets
533 MHz in ``make synth UNIT=name``. The front and merge parts, which missed
by 271.5 and 172.5 ps with an input budget of 150 ps, meet without a change
(+139.1 and +148.6 ps), and their input registers are kept. Two parts were
changed.

The NCO part took the setup parameters and state (2,160 bits) from its ports
into its recurrences on the first beat of a visit and missed by 333.0 ps,
from ``setup_param_i`` through 28 levels into the arm step registers. It now
takes them through a copy register that loads on every cycle, and meets by
125.2 ps with 2,160 more flops. The setup stage holds its outputs from the
cycle it finishes until beat 0, and beat 0 comes at least one cycle after
the ring request, so the copy costs no cycle. The ``l2_restart_rate_s16``
visit time stays at 130.3 cycles.

The copy was later replaced by a setup load. The NCO part's registers load
the setup values on every cycle from the last beat of a visit until the
cycle before beat 0, so the recurrences start from their own registers and
no first-beat select sits in front of them. The whole block had missed by
72.6 ps from ``first_q`` through 33 levels, about 200 ps worse than the
part's own run. In ``make synth UNIT=corr_nco`` the paths from ``first_q``
went from 29 levels (+429.1 ps) to 6 levels (+1,509.9 ps), the worst
register path is from the parameter register into an arm step register
(27 levels, +502.0 ps), and the part has 5,307 flops instead of 6,637.

The lock unit's bit-sync rank register missed by 126.5 ps in the whole
block, 38 levels from the state RAM. The unit now registers the histogram
bins, the bumped bin and the eligibility from the RAM outputs, and ranks
each group of four bins one slot ahead, with and without the increment. In
``make synth UNIT=lock`` the rank register's worst path has 19 levels
(+999.5 ps) and no path from the RAM reaches it, and the group rank
registers have 28 levels (+584.0 ps). The front part's setup chain, which
missed by 1.8 ps through 39 levels in the whole block, now steps its eight
positions in two halves over two setup cycles, and ``make synth
UNIT=corr_front`` gives the chain register 25 levels (+623.0 ps). The whole
block was not synthesized after any of the three changes.

The feed part drove ``req_o`` from the request registers, which also load the
sequencer, the CM setup and the record. Five buffers and inverters behind the
flop took the output 71.8 ps past its 300 ps budget. The part now sends a
copy that follows the request registers one cycle later, and meets by
45.8 ps, on ``reg_req_i`` into the CM setup's Doppler centre. A request
cannot be written while a search runs, so the product and search parts do
not see the lag.

Back end
--------

The loop filter, the control-context updates and the 60/77 split share two
pipelined multipliers under the slot tables of the tracking specification
("Issue slots"), and the lock unit processes each dump as a 16-slot entry
with one multiplier. The discriminators have one CORDIC of four iteration
stages, which every vector goes round four times, a divider with one
subtract stage, and one multiplier for the four products of the frequency
discriminator (tracking specification, "Order of CORDIC use"). Their errors
leave 54 cycles after the dump enters, as they did with the unrolled CORDIC,
so the rest of the back end keeps its cycle timing. The loop state and
CL-slot arms of the dumps in flight are held in a RAM of twelve words that is
read ahead of the loop-filter step. The discriminator and lock results are
written straight into the context buffer, and the loop results and handover
outputs wait in FIFOs of four and five entries.

The table gives the cells of each part of ``hwk_be_top`` from
``syn/parts_be.sh`` (yosys with the ASAP7 slow-corner cells, hierarchy kept,
each row the sum of its submodules). The first column is the RTL before
these changes and the second the present RTL.

.. list-table:: Back-end cells by part, yosys
   :header-rows: 1

   * - Part
     - Before
     - Present
   * - Queue, marker FIFO, dump buffer
     - 9,720
     - 9,715
   * - Context buffer
     - 39,358
     - 16,903
   * - Discriminators
     - 26,733
     - 10,651
   * - Lock unit
     - 27,224
     - 27,299
   * - Loop filter
     - 8,986
     - 8,986
   * - Result and handover FIFOs
     - 19,302
     - 7,405
   * - Discriminator and lock FIFOs
     - 4,644
     - 0
   * - Dump path control
     - 1,762
     - 1,828
   * - Shared multipliers
     - 12,208
     - 11,954
   * - Control-context engine
     - 10,527
     - 10,528
   * - Channel settings and report fields
     - 5,879
     - 5,875
   * - Register block
     - 5,786
     - 5,947
   * - Install
     - 3,927
     - 3,879
   * - Completion
     - 2,228
     - 2,228
   * - Aiding split
     - 1,698
     - 1,688
   * - Reorder buffer
     - 887
     - 892
   * - Loop state RAMs
     - 680
     - 685
   * - Top level
     - 1,684
     - 1,686
   * - Total
     - 183,233
     - 128,149

The flow's figures for the whole unit are in the README ("Synthesis"), and
the flow counts about 16% more cells than this table. The largest remaining
parts are the lock unit, the context buffer's flop fields (settings, tag,
prompt, discriminator and lock results of twelve entries with four read
ports), the two shared multipliers, the control-context engine, the entry
queue of 96 entries in flops, the loop filter and the register block.

A cut into two layout parts would put the arithmetic (discriminators, loop
filter, shared multipliers and aiding split, 33,279 cells in this count) in
one part and the sequencer with its state (queue, context buffer, lock unit,
control-context engine, completion, install, channel settings, registers and
the FIFOs, 94,870 cells) in the other. The discriminator and filter outputs
are registered already. The filter's operands and the requests to the shared
multipliers come from the sequencer without a register, so the cut adds one
register stage to each, and one cycle to every product, which moves every
entry of the slot tables by one. The sequencer part stays far over 40,000
cells. It needs the queue and the rest of the context buffer in RAM behind
the wrapper with a read-ahead word per step, the coefficient sets in a RAM
read ahead of the filter, and a smaller lock unit. None of this was built.

The lock and handover part (``hwk_be_lock``) was cut first, because the lock
unit shares no multiplier or CORDIC with the rest. Its dumps and handover
inputs cross as registered entries against two credits each, and its results
return in order from flops. The crossing adds two cycles before the lock
unit, so the issue-slot counter now starts at 9 instead of 11 on a dispatch
into an empty back end, and a burst entry still reaches the loop filter in
slot 0. With one extra register on every crossing (``be_model_cross``) the
records stay bit exact against the model. Before the lock unit's registered ranking
``make synth UNIT=be_lock`` missed 533 MHz by 51.4 ps inside the lock unit,
from its state RAM to the bit-sync rank register, and it now meets it. The
part registers its handover output, so the lock unit's own ``ho_o`` and
``ho_ready_o`` paths stay inside the part.

``make synth UNIT=be`` missed 533 MHz by 204.3 ps on 336 endpoints, all at
output ports: the control-context read and write requests came from the
engine's state and operation registers through up to 9 levels, and
``fields_o`` came straight from the report RAM. The read request is now
formed from the engine's next state and the write is captured when the merge
ends, so both leave flops with the same timing as before. The fields pass
one more register after the RAM and leave one cycle later, and the round
markers take one more flop to stay behind them.
``syn/registered_outputs.py hwk_be_top`` finds no output driven by logic or
a macro. ``make synth UNIT=be`` on commit 765ae82, which also has the
discriminator part, misses by 18.9 ps on one endpoint only, the idle
register's path to ``install_ready_o`` through five buffer levels, because
that register also drives the install take and the idle flag inside the
unit (158,245 cells, +61.6 ps between registers).

The discriminators are the second part (``hwk_be_disc``), because their
CORDIC, divider and multiplier have no other user. The dump leaves a register
for the part and enters another at the part's input, which adds two cycles,
so the issue-slot counter starts at 7 instead of 9 on a dispatch into an
empty back end. The results come back in order with their channel. The
first ``make synth UNIT=be_disc``, with the part's input going straight into
the first discriminator stage, gave 14,507 cells and missed 533 MHz by
47.0 ps on 4 endpoints, from ``in_i`` to ``u_disc.carrier_q`` through 19
levels, which is why the input register was added. With one extra register on every crossing of both
parts (``be_model_cross``) the records stay bit exact against the model.
``make synth UNIT=be_disc`` gives 15,816 cells, 2,104 flops and 2,190.5 um2
with no RAM macro, and meets 533 MHz with +181.9 ps, with no output driven
by logic and no path from an input to an output. On the final RTL the
40-dump burst takes 742 to 758 cycles over seeds 5 and 11 to 16 (740 to 757
before the cut, against the bench's limit of 760), and the dump round takes
5145 cycles at the true clock ratio, as before (``make test``,
``be_smoke/smoke_burst_slow``, ``smoke_burst_slow_s11`` to ``s16`` and
``top/dump_round``). The rest of the arithmetic part, the sequencer front and
the sequencer settings were not cut, and the rest of the back end was not
synthesized again.

The rest of the arithmetic part (``hwk_be_arith``) is the third part. It
holds the loop filter, the two shared multipliers, the 60/77 split, the
control-context engine and the fold and initial product of an install, so
every user of a multiplier issues in the part's own slots. A coefficient
write sends the whole updated set to a RAM copy in the part, and a dump's
filter entry carries only the set index. ``make synth UNIT=be_arith`` on
commit 6efd804 gives 45,126 cells, 8,137 flops and 8,215.3 um2 with one RAM
macro, and meets 533 MHz with +139.9 ps and no unregistered output. By
``make submodules UNIT=be_arith`` on the same commit the control-context
engine is 11,946 cells, the multiplier pair 12,052 and the loop filter 8,567
of 37,934, and the coefficient RAM with its read hold is 445 cells, so the
part is past 40,000 cells because of the engine, the multipliers and the
filter and not because of the coefficients. A first version that was not
committed, with the coefficient copy in flops, two operation credits and no
input register on the split, gave 49,192 cells and missed 533 MHz by 67.5 ps
on 3 endpoints, from ``in_i`` to ``u_split.scaled_q`` through 27 levels.
With two credits the engine waited for each credit's round trip, and the
slow-scheduler bursts took up to 791 cycles against the bench's limit of
760. With a third credit and a skid register at the part's input they take
746 to 760 cycles over seeds 5 and 11 to 16, and the dump round takes
5145 cycles at the true clock ratio (``dv/run_tests.sh ci`` on commit
6efd804, ``be_smoke/smoke_burst_slow``, ``smoke_burst_slow_s11`` to ``s16``
and ``top/dump_round``). On the same commit the back-end, lock, loop,
scheduler and top runs of ``dv/run_tests.sh ci`` (``RUNS`` of
``^(be_smoke|be_model|be_model_cross|be_lock|sched|top|loops|lock)/``) passed,
87 of 87, and so did ``loops_l2/l2_lock_s12`` of ``dv/run_tests.sh accept``.
The other runs of ``loops_l1`` and ``loops_l2`` were not run. The
completion-stage and back-end order proofs (``be_done``, ``be_order``
dispatch and complete) pass with three operations outstanding on commit
596586a. The sequencer front and the sequencer settings are not cut, and the
back end was not synthesized whole after this cut.

The paths between registers have +49.5 ps of slack in the present
synthesis and -128.5 ps before these changes, both in the lock unit's bit-sync
histogram. These two figures come from an OpenSTA query on the netlist of
``make synth UNIT=be`` for paths that start and end at a register or RAM
macro, which is not part of the make target.

The slot waits of the shared multipliers lengthen a dump's path from
dispatch to retirement to 119 to 138 cycles, so the reorder and context
buffers hold twelve entries. With eight, a 40-dump burst took 762 cycles on
one seed against the bench's limit of 760.

``be_model/model_s11`` failed ``marker_margin_a`` with the earlier lock unit
and passes on the merged tree, most likely because the lock unit's timing changed
which dumps the bench sends. The bench can push 24 entries
in 175 cycles and four round markers within 144 cycles, and at one entry
every 16 cycles the first of those markers cannot retire before the fourth
arrives. The specification allows one epoch round per 10 ms, so the bench is
far outside the specified marker rate. When the discriminator part added
one cycle to every dump (before its input register), ``be_model/model_s2`` and
``be_model_cross/model_cross_s1`` tripped the same assertion with four
places, so the marker FIFO now holds eight. At the specified rate it never
holds more than one.

The ordering rules for entries of one channel hold because entries retire in
order and the scheduler's interlock allows one dump per channel in flight.
There is no separate per-channel scoreboard. ``be_model/same_chan_slip_s7``
and ``same_chan_aid_s8`` check that a slip on a dump reaches the epoch token
right behind it.

The lock unit's handover sequencer takes an L2 dump every 16 cycles, except
the dump that starts a verification (up to 91 cycles) and a failed pass-0
verification (20 cycles), as the lock specification states.

Host settings
-------------

A tracking or acquisition figure holds only under the register settings
that its run writes. The tables below give those settings for every
``make accept`` row of the README, as the testbench code writes them. A
register that a run does not write keeps its reset value. No run writes
``LFSR_POLY`` or ``LOCK_IQ_EXTRA`` (0). Only the ``l2_lock`` and
``l2_pull_in`` runs write ``LOCK_PLI``, with 0x1CD (phase-lock fraction
205/256, filter shift 1), and every other run keeps its reset value 0x3CD
(filter shift 3). The ``cn0`` runs keep it too.

Every run that tracks a C/A channel sets ``L1_IF_RATE``, and every run that
tracks an L2 channel sets ``L2_IF_RATE``, both to 0x40501405 (4.112 MHz in
2^-32 cycle per sample). Epochs are placed every 163,680 samples
(``EPOCH_PERIOD``, 100 Hz), except in ``acq_track/acq_cm_l1_s27`` (163,840
samples). Every tracking channel is staged with hold clear and an
integration length of 1 in ``STG_MODE``, which gives 1 ms C/A dumps until
bit sync and the fixed 20 ms dumps of the L2 modes. C/A channels are staged
with coefficient set 0 and L2 channels with set 1, so a C/A channel uses
sets 0 (FLL pull-in) and 1 (PLL) and an L2 channel sets 2 and 3. The
testbenches write the same words into sets 2 and 3, except in the
``l2_lock`` and ``l2_pull_in`` runs, whose set 2 holds the L2 pull-in
gains. The ``l2_pull_in_cl`` runs stage their CL channels with set 2, so
those channels use sets 4 and 5. The loop and handover
runs also stage a held C/A channel on another PRN, from whose ring stream
the testbench finds sample index 0. It takes no part in the figures.

Loop gains
~~~~~~~~~~

Each coefficient is given as its register word and as the dimensionless
gain of one dump, which follows from the value c, the shift s and the loop
equations of the tracking specification ("Loop filters"). K1 is the change
of replica phase over the next dump per cycle (or chip) of discriminator
error, K2 and K3 are the same for the frequency (or code) integrator and the
acceleration integrator, and F2 is the fraction of the measured frequency
error that one dump removes. A code gain scales with 1/(1 - e1) for an early
spacing of e1 chip, so it is given at the spacing of the runs that use it.
L2 code gains are in composite chips. F3 is 0x00000000 in every set.

.. list-table:: Coefficient sets of the acceptance runs
   :header-rows: 1

   * - Name
     - Sets
     - ``COEF_C1``
     - ``COEF_C2``
     - ``COEF_C3``
     - ``COEF_F2``
     - ``COEF_D1``
     - ``COEF_D2``
   * - L1 pull-in
     - 0
     - 0x000A0266, K1 0.150
     - 0x000A00C7, K2 0.0485
     - 0x00140000, 0
     - 0x000A0400, F2 0.250
     - 0x000A0200, K1 0.125 at 0.5 chip
     - 0x000E0100, K2 0.0039
   * - L1 tracking
     - 1
     - 0x000A01EC, K1 0.120
     - 0x000E013B, K2 0.0048
     - 0x0014010C, K3 6.4e-5
     - 0x000A0000, 0
     - as L1 pull-in
     - as L1 pull-in
   * - L1 slow code
     - 0 and 1
     - unchanged
     - unchanged
     - unchanged
     - unchanged
     - 0x000A0080, K1 0.031 at 0.5 chip
     - 0x000E0020, K2 0.00049
   * - L2 standard
     - 2 and 3
     - 0x000D01EC, K1 0.300
     - 0x0014013B, K2 0.030
     - 0x00000000
     - 0x00000000
     - 0x000D019A, K1 0.250 at 0.5 chip
     - 0x001400A8, K2 0.016
   * - L2 pull-in
     - 2
     - 0x000D01EC, K1 0.300
     - 0x00140960, K2 0.229
     - 0x00000000
     - 0x000E0668, F2 0.500
     - as L2 standard
     - as L2 standard
   * - L2 wide
     - 2 and 3
     - 0x000D0384, K1 0.549
     - 0x001405DC, K2 0.143
     - 0x00000000
     - 0x00000000
     - 0x000D0384, K1 0.549 at 0.5 chip
     - 0x001405DC, K2 0.143
   * - L2 narrow arms
     - 2 and 3
     - as L2 wide
     - as L2 wide
     - 0x00000000
     - 0x00000000
     - 0x000D047C, K1 0.400 at 0.125 chip
     - 0x001405BD, K2 0.080
   * - L2 slow code
     - 2 and 3
     - as L2 wide
     - as L2 wide
     - 0x00000000
     - 0x00000000
     - 0x000D023E, K1 0.200 at 0.125 chip
     - 0x0014016F, K2 0.020
   * - L2 first-order code
     - 2 and 3
     - as L2 standard
     - as L2 standard
     - 0x00000000
     - 0x00000000
     - 0x000D03D7 at 0.5 chip, 0x000D0624 at 0.2 chip, K1 0.599
     - 0x00000000
   * - L1 narrow code
     - 0 and 1
     - unchanged
     - unchanged
     - unchanged
     - unchanged
     - set 0 0x000A0200, K1 0.125, and set 1 0x000C0040, K1 0.0039, at
       0.5 chip
     - set 0 0x00000000, and set 1 0x00160080, K2 7.6e-6
   * - L2 narrow code
     - 2 and 3
     - as L2 wide
     - as L2 wide
     - 0x00000000
     - 0x00000000
     - set 2 as L2 narrow arms, set 3 0x000D00E0, K1 0.078 at 0.125 chip
     - set 2 as L2 narrow arms, set 3 0x00140037, K2 0.0030
   * - L1 narrow FLL
     - 0
     - unchanged
     - unchanged
     - unchanged
     - 0x000A0100, F2 0.0624
     - unchanged
     - unchanged
   * - CL pull-in
     - 4
     - 0x000D01EC, K1 0.300
     - 0x00140708, K2 0.171
     - 0x00000000
     - 0x000E04CE, F2 0.375
     - as L2 standard
     - as L2 standard
   * - CL tracking
     - 5
     - as L2 standard
     - as L2 standard
     - 0x00000000
     - 0x00000000
     - as L2 standard
     - as L2 standard

The L1 slow code and L1 narrow code sets keep the carrier gains of the L1
pull-in and tracking sets and replace their code gains. The L1 narrow FLL
replaces only F2 of the L1 pull-in set. The CL sets serve channels staged
with ``coef_set`` 2, so they stand beside sets 2 and 3 of the CM channels.

Tracking runs
~~~~~~~~~~~~~

``STG_SPACING`` 0x04000200 places the early arms at 0.5 chip and the very
early arms at 1 chip. The start errors are those of the staged carrier rate
and code phase against the signal.

.. list-table:: Settings of the tracking runs
   :header-rows: 1

   * - Runs
     - Coefficient sets
     - Channels
     - Lock and handover registers
   * - ``loops_l1/steady_rate5_s4``, ``steady_rate0_s5``,
       ``steady_dop405_s4``, ``code_bias_low_s6``, ``code_bias_high_s6``
     - L1 pull-in, L1 tracking
     - One C/A channel, ``STG_SPACING`` 0x04000200, started 100 Hz and
       0.2 chip off (50 Hz and 0.1 chip in the code bias runs)
     - ``LOCK_PLL_COUNT`` 0x0A08 (PLL after 8 dumps in phase lock, FLL
       after 10 out of it), ``LOCK_CN0_WIN`` 4 (16 dumps), ``LOCK_BS_MIN``
       255, ``LOCK_BS_CTRL`` 0x1401 (margin 1, 20 ms after alignment)
   * - ``loops_l1/cn0_40_s8``, ``cn0_45_s9``, ``cn0_50_s10``
     - L1 pull-in, L1 tracking
     - As above, started 30 Hz and 0.1 chip off
     - As above with ``LOCK_CN0_WIN`` 6 (64 dumps)
   * - ``loops_l1/cn0_35_s7``
     - L1 pull-in with the L1 narrow FLL, L1 tracking, both with the L1
       slow code gains
     - As the other ``cn0`` runs
     - As the other ``cn0`` runs
   * - ``loops_l2/l2_lock_s12``, ``l2_lock_cl_s20``, ``l2_aid_switch_s13``
     - L1 pull-in, L1 tracking, L2 standard. In the two ``l2_lock`` runs
       set 2 then takes the L2 pull-in words of the README (``COEF_C2``
       2400 and ``COEF_F2`` 1640), as in the ``l2_pull_in`` rows
     - C/A channel i as above, started 5 Hz and 0.05 chip off. Aided L2
       channel 20+i in CM mode (CL in ``l2_lock_cl_s20``), ``STG_SPACING``
       0x04000200, committed once channel i has held PLL for 3 dumps,
       started 1 Hz and 0.2 chip off (0.1 chip in ``l2_aid_switch_s13``).
       The aiding switch run then commits channel i off, on again on the
       same satellite, and on a second satellite 3.5 kHz away, 15 ms apart
       (early spacing 0.5 chip, very early spacing drawn from the seed)
     - ``LOCK_PLL_COUNT`` 0x0A04, ``LOCK_CN0_WIN`` 2 (4 dumps, which is
       4 ms on L1 and 80 ms on L2), ``LOCK_BS_MIN`` 255, ``LOCK_BS_CTRL``
       0x1401, and ``LOCK_PLI`` 0x1CD in the two ``l2_lock`` runs
   * - ``loops_l2/l2_pull_in_*``, ``l2_pull_in_cl_*``
     - L1 pull-in, L1 tracking, L2 standard, with set 2 replaced by L2
       pull-in. The CL runs also write CL pull-in and CL tracking into sets
       4 and 5
     - Four C/A channels on one satellite as in ``l2_lock_s12``, each
       aiding its own L2 channel, installed in CM or CL mode as the run name
       says in one block, 0.2 chip off, with the carrier error and phases
       of "Aided CM pull-in" and "Aided CL pull-in". The CL channels are
       staged with ``coef_set`` 2
     - As ``l2_lock_s12``, with ``LOCK_PLI`` 0x1CD, and ``LOCK_PLL_COUNT``
       0x0A03 in the CL runs
   * - ``loops_l2/l2_code_bias_cm_s14``, ``l2_code_bias_cl_s15``,
       ``l2_code_bias_cm_frac_s17``, ``l2_code_bias_cl_frac_s18``
     - L1 pull-in, L1 tracking, L2 first-order code
     - C/A channel started on the signal. Aided L2 channel installed in CM
       or CL mode as the run name says, ``STG_SPACING`` 0x04000200, or
       0x02CD00CD (early 0.2 chip, very early 0.7 chip) in the two frac
       runs, started 0.05 chip off
     - ``LOCK_IQ_SHIFT`` 13, ``LOCK_PLL_COUNT`` 0x0A04, ``LOCK_CN0_WIN`` 2,
       ``LOCK_BS_MIN`` 255, ``LOCK_BS_CTRL`` 0x1401
   * - ``loops_l2/tec_s16``, ``tec_long_s16``
     - L1 pull-in, L1 tracking, L2 standard
     - C/A channel started 5 Hz and 0.05 chip off. Aided CM channel,
       ``STG_SPACING`` 0x04000200, committed once the C/A channel has held
       PLL for 3 dumps, started 0.05 chip off
     - ``LOCK_IQ_SHIFT`` 13, ``LOCK_PLL_COUNT`` 0x0A08, ``LOCK_CN0_WIN`` 4
       (16 ms on L1, 320 ms on L2), ``LOCK_BS_MIN`` 255, ``LOCK_BS_CTRL``
       0x1401
   * - ``loops_l2/tec_gains_s16``
     - L1 pull-in, L1 tracking, L2 wide
     - As ``tec_s16``
     - As ``tec_s16``
   * - ``loops_l2/tec_narrow_s16``
     - L1 pull-in, L1 tracking, L2 narrow arms
     - As ``tec_s16`` with the CM channel at ``STG_SPACING`` 0x04000080
       (early 0.125 chip)
     - As ``tec_s16``
   * - ``loops_l2/tec_l1_code_s16``, ``tec_iono_fast_s16``
     - L1 slow code, L2 narrow arms
     - As ``tec_narrow_s16``
     - As ``tec_s16``
   * - ``loops_l2/tec_iono_fast_dll_s16``
     - L1 slow code, L2 slow code
     - As ``tec_narrow_s16``
     - As ``tec_s16``
   * - ``loops_l2/tec_track_s16``, ``tec_track_dop*_s16``,
       ``tec_iono_fast_track_s16``
     - L1 narrow code, L2 narrow code
     - As ``tec_narrow_s16``, at the L1 Doppler of the run name where it
       names one
     - As ``tec_s16``
   * - ``loops_l2/tec_l1_code_dop405_s16``
     - L1 slow code, L2 narrow arms
     - As ``tec_narrow_s16``, at an L1 Doppler of 405 Hz
     - As ``tec_s16``
   * - ``loops_l2/scint_cl_s19``, ``scint_cm_slip3_s19``, ``scint_cm_s19``
     - L1 pull-in, L1 tracking, L2 wide. After the L2 commit, set 0 is
       rewritten with the L1 tracking words
     - As ``l2_lock_s12`` at 45 dB-Hz, with the aided L2 channel installed
       in CL mode (``scint_cl_s19``) or CM mode and started 0 Hz and
       0.05 chip off
     - As ``l2_aid_switch_s13`` until the L2 commit. Then ``LOCK_CODE_THR``
       0x15001800 (code lock at 24 dB-Hz, loss below 21 dB-Hz),
       ``LOCK_CODE_COUNT`` 2, and ``LOCK_SLIP_THR`` 0x4000 (1/4 cycle) on CL,
       0x3000 (3/16 cycle) in ``scint_cm_slip3_s19`` and 0x2000 (1/8 cycle)
       in ``scint_cm_s19``. ``LOCK_IQ_SHIFT`` stays at 8
   * - ``l2_handover/handover_s1``, ``handover_class74_s2``,
       ``handover_planted_s3``, ``handover_38db_s4``
     - L2 standard
     - One unaided CM channel, ``STG_SPACING`` 0x04000200, started 0.5 Hz
       and 0.1 chip off with its period count a random number of CM
       periods away. ``JUMP_ROW[0..26]`` hold the matrix of one CM period
       for the reset ``LFSR_POLY``
     - ``LOCK_PLL_COUNT`` 0x0A03 (PLL after 3 dumps in phase lock),
       ``LOCK_CN0_WIN`` 2,
       ``HO_THR`` 0x0201 (CM power shift 1, runner-up shift 2),
       ``HO_CTRL`` 0x0201 (enabled, V = 2), or 0x0401 (V = 4) in
       ``handover_38db_s4``. The code lock, slip and bit sync registers and
       ``LOCK_IQ_SHIFT`` keep their reset values
   * - ``l2_handover/pair_38db_s501`` to ``s520``
     - L1 pull-in, L1 tracking, L2 standard
     - C/A channel and aided CM channel, both at ``STG_SPACING``
       0x04000200 and staged on the signal's code, Doppler and carrier
       phase
     - As ``handover_38db_s4``, with ``LOCK_BS_MIN`` 40 and
       ``LOCK_BS_CTRL`` 0x1408 at their reset values

``l2_handover/trials_38db_s200`` runs the reference model alone with the
L2 standard sets and the lock and handover settings of
``handover_38db_s4``.

Acquisition and lock unit runs
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Doppler steps and centres are in the acquisition's rate unit of 2097.152
per Hz. The C/A channels that these runs track use the L1 pull-in and
tracking sets and ``STG_SPACING`` 0x04000200.

.. list-table:: Settings of the acquisition and lock unit runs
   :header-rows: 1

   * - Runs
     - Registers
   * - ``top/acq_full``
     - ``SNAP_L1_IF_RATE`` 0x40501405, ``SNAP_SHIFT`` 8, ``ACQ_MODE`` 0,
       ``ACQ_PRNS`` 0xFFFFFFFF, ``ACQ_CENTRE`` 0, ``ACQ_STEP`` 1048576
       (500 Hz), ``ACQ_BINS`` 21, ``ACQ_LENGTH`` 10 (10 ms),
       ``ACQ_SCHED`` 0x07FF07FF, ``ACQ_SHIFT`` 7
   * - ``acq_smoke/budget``
     - ``ACQ_PRNS`` 0xFFFFFFFF, and the reset values of the other request
       registers (21 bins of 500 Hz, 10 ms, ``ACQ_SCHED`` 0x07AA02AB,
       ``ACQ_SHIFT`` 16)
   * - ``acq_track/acq_track_s21``, ``acq_track_s25``
     - Search as ``top/acq_full`` with two PRNs in ``ACQ_PRNS``,
       ``ACQ_BINS`` 9, ``ACQ_LENGTH`` 4 and ``ACQ_STEP`` 524288 (250 Hz).
       The found cell is staged on a C/A channel with ``LOCK_PLL_COUNT``
       0x0A04, ``LOCK_CN0_WIN`` 2, ``LOCK_BS_MIN`` 1 and ``LOCK_BS_CTRL``
       0x0201 (margin 1, 2 ms after alignment)
   * - ``acq_track/acq_cm_l1_s27``
     - C/A channel and lock registers as ``acq_track_s21``, started 50 Hz
       and 0.15 chip off, ``EPOCH_PERIOD`` 163840. ``SNAP_SHIFT`` 0x0808
       with both snapshot IF rates at 0x40501405. An L1 search with
       ``ACQ_BINS`` 5, ``ACQ_LENGTH`` 2 and ``ACQ_STEP`` 1048576 around the
       L1 Doppler, then the CM search with ``ACQ_MODE`` 3, one PRN,
       ``ACQ_BINS`` 3, ``ACQ_LENGTH`` 4, ``ACQ_STEP`` 262144 (125 Hz),
       ``ACQ_CM_WINDOW`` 0x00080000 (256 positions), ``ACQ_CM_SOURCE`` bit 0
       set with the C/A channel in [12:8], and ``ACQ_CM_STATE`` the PRN's
       CM reset state. Both searches use ``ACQ_SCHED`` 0x07FF07FF and
       ``ACQ_SHIFT`` 7
   * - ``lock/cn0_20ms_long``, ``lock/cn0_1ms_long``
     - Lock unit testbench with 20 ms or 1 ms dumps: ``LOCK_CN0_WIN`` 10
       (1024 dumps), ``LOCK_IQ_SHIFT`` 8, ``LOCK_BS_MIN`` 65535, and the
       reset values of every other lock register

``fft/throughput_s11`` drives the FFT engine's own ports and has no host
settings.

Acceptance runs on the present RTL
----------------------------------

The rows below were run on the RTL of commit 1c48da6, each with the
simulator arguments of its ``make accept`` line, the run command of
``dv/run_tests.sh`` and the 7,200 s run limit. They ran two at a time on a
machine shared with a layout run and other simulations, so the wall time of
a run was about 1.2 times its CPU time. The rows ran in order of priority
and stopped at 05:05 machine time, and a row that could not end by then
was not started.

.. list-table:: Acceptance rows run on commit 1c48da6
   :header-rows: 1

   * - Run
     - Result
     - Figures
     - CPU-s
   * - ``loops_l2/tec_iono_fast_s16``
     - fails (known)
     - CM code 0.002114 chip worst (0.00095 rms), L1 carrier 0.000026
       cycle, L1 code 0.00096 chip and CM carrier 0.000062 cycle worst,
       divergence residual 0.0017 chip worst (0.00082 rms) against an
       injected change of 0.0259 chip, every record bit exact
     - 1,650
   * - ``loops_l2/tec_iono_fast_dll_s16``
     - passes
     - worst L1 carrier 0.000054 cycle, L1 code 0.0011 chip, CM carrier
       0.00012 cycle, CM code 0.0011 chip (rms 0.000032, 0.00039, 0.000084
       and 0.00041), divergence residual 0.0021 chip worst (0.0010 rms)
       against an injected change of 0.0259 chip, every record bit exact
     - 2,453
   * - ``loops_l2/tec_l1_code_s16``
     - passes
     - L1 0.000068 cycle and 0.00056 chip rms, CM 0.000063 cycle and
       0.00081 chip rms (worst 0.00015, 0.0010, 0.00013 and 0.0017),
       divergence residual 0.0011 chip rms (0.0016 worst) against an
       injected change of 0.0026 chip, every record bit exact
     - 1,753
   * - ``loops_l2/tec_narrow_s16``
     - fails (known)
     - L1 code 0.0012 chip rms, 0.0027 chip worst, L1 carrier 0.000067
       cycle rms (0.00014 worst), CM 0.000055 cycle and 0.00083 chip rms
       (0.000098 and 0.0018 worst), divergence residual 0.0015 chip rms
       (0.0036 worst), every record bit exact
     - 1,779
   * - ``loops_l2/tec_gains_s16``
     - fails (known)
     - CM code 0.0037 chip rms, 0.0078 chip worst, CM carrier 0.000062
       cycle rms (0.00012 worst), L1 as in ``tec_narrow_s16``, divergence
       residual 0.0054 chip rms (0.0080 worst), every record bit exact
     - 1,728
   * - ``loops_l2/tec_long_s16``
     - fails (known)
     - CM code 0.0062 chip rms, 0.0069 chip worst, CM carrier 0.00062 cycle
       rms, 0.0011 cycle worst, L1 code 0.0013 chip rms, 0.0023 chip worst,
       divergence residual 0.0021 chip rms (0.0041 worst), every record bit
       exact
     - 1,388
   * - ``loops_l2/tec_s16``
     - fails (known)
     - CM carrier 0.00062 cycle rms, 0.0012 cycle worst, CM code 0.0038
       chip rms, 0.0046 chip worst, L1 0.000073 cycle and 0.00085 chip rms
       (0.00013 and 0.0015 worst), divergence residual 0.0020 chip rms
       (0.0040 worst), every record bit exact
     - 756
   * - ``loops_l1/cn0_35_s7``
     - fails
     - 33.62 dB-Hz against 35.0 dB-Hz (error 1.38 dB), the channel in
       ``LockFll`` without phase lock over the four windows, every record
       bit exact
     - 1,026
   * - ``loops_l1/cn0_40_s8``
     - passes
     - 39.30 dB-Hz against 40.0 dB-Hz (error 0.70 dB)
     - 1,016
   * - ``loops_l2/l2_aid_switch_s13``
     - passes
     - rate step -0.0021 Hz at aiding off, +0.0015 Hz at aiding on, every
       record bit exact
     - 209
   * - ``acq_track/acq_track_s21``
     - passes
     - staged 17.0 Hz and 0.005 chip off, 1.07 Hz and 0.017 chip at the end
     - 178
   * - ``acq_track/acq_cm_l1_s27``
     - passes
     - CM position 22594 against 22593.5, search done in 34,146 cycles
     - 164
   * - ``acq_track/acq_track_s25``
     - passes
     - staged 58.0 Hz and 0.128 chip off, 0.54 Hz and 0.027 chip at the end
     - 176
   * - ``acq_track/acq_latches_full_s26``
     - passes
     - 45 store entries and 18 records compared
     - 56
   * - ``acq_track/acq_cm_checks_lock_s24``
     - passes
     - source statuses 0 to 3 as the model gives them
     - 93
   * - ``fft/throughput_s11``
     - passes
     - latency 2048 cycles on every frame, 1,536,000 words in 1,540,610
       cycles
     - 17
   * - ``fft/schedules_tone``
     - passes
     -
     - 10

The scintillation rows (about 3,300 CPU-s each), ``cn0_45_s9``,
``cn0_50_s10``, the L1 and L2 code bias rows, the pull-in and L1
steady-state rows, ``l2_lock_s12``, ``l2_lock_cl_s20`` and ``top/acq_full``
could not end before the stop and were not started. The other FFT, top,
lock and unit rows were not reached, and the handover rows were not run.

``cn0_35_s7`` gave 0.56 dB on the RTL of commit 9d8dd7d. On commit 1c48da6
its channel did not reach phase lock at 35 dB-Hz. "C/N0 error" gives the
causes and the settings with which the row passes on the RTL of commit
765ae82.

The rows below were last run on the RTL of commit b5bbc94 and were not
repeated on commit 1c48da6. Every other row of ``make accept`` keeps the
figure and commit that the README gives for it.

.. list-table:: Acceptance rows last run on commit b5bbc94
   :header-rows: 1

   * - Run
     - Result
     - Figures
     - CPU-s
   * - ``loops_l2/scint_cl_s19``
     - passes
     - jitter 0.00803 against 0.00741 cycle (ratio 1.084), carrier within
       0.130 cycle in the fade, step flagged, 104 records at 100 Hz
     - 2,695
   * - ``loops_l2/l2_lock_cl_s20``
     - fails
     - FLL after 25 L2 dumps, 0.685 Hz and -0.0275 chip at the end, 149
       records bit exact
     - 1,196

``l2_lock_cl_s20`` failed in the same way as ``l2_lock_s12`` had before
the pull-in settings. The CL channel reached code lock at its 6th L2 dump
but held phase lock only on its last two, so it ended in FLL, while every
dump, latch and record matched the model. "Aided CL pull-in" gives the cause
and the run with the pull-in settings, which passes.

On the RTL of commit 1c48da6, which has every RTL change of this release,
``loops_l2/l2_lock_s12`` (900 CPU-s) and ``l2_lock_cl_s20`` (1,367 CPU-s)
pass with the pull-in settings, and the four ``loops_l2/l2_pull_in_cl``
rows ran as "Aided CL pull-in" gives, two at a time beside a layout run.

The rows below ran with the bench of commit 5d48d22 (``cn0_35_s7``) or
c5d56a8 (the CL rows) on the RTL of commit 765ae82, which is the RTL of
this release, each with the simulator arguments of its ``make accept``
line, the run command of ``dv/run_tests.sh`` and the 7,200 s limit, two at
a time on a machine loaded with a layout run and other simulations.

.. list-table:: Acceptance rows run on the RTL of commit 765ae82
   :header-rows: 1

   * - Run
     - Result
     - Figures
     - CPU-s
   * - ``loops_l1/cn0_35_s7``
     - passes
     - 34.59 dB-Hz against 35.0 dB-Hz (error 0.41 dB), channel in
       ``LockFll``, every record bit exact
     - 1,742
   * - ``loops_l2/l2_pull_in_cl_1hz_low_s23``
     - passes
     - PLL from dumps 7, 7, 7 and 8, 259 records bit exact
     - 1,806
   * - ``loops_l2/l2_pull_in_cl_1hz_high_s23``
     - passes
     - PLL from dumps 8, 8, 7 and 7, 259 records bit exact
     - 1,785
   * - ``loops_l2/l2_pull_in_cl_neg2hz_low_s24``
     - passes
     - PLL from dumps 7, 7, 8 and 8, 268 records bit exact
     - 1,798
   * - ``loops_l2/l2_pull_in_cl_neg2hz_high_s24``
     - passes
     - PLL from dumps 9, 8, 8 and 7, 268 records bit exact
     - 1,908

A short staged trial, ``+test=design_trials +pairs=1 +staged +cn0=50
+periods=2 +min_found=0 +seed=300`` on ``tb_l2_handover``, which no make
target runs, checked the log of each pass on the bench of commit c5d56a8.
It printed class 20 as the winner of pass 0 with metric 1,073,680,133
against a runner-up of 7,411,969, the true class 20, and then its
verification, and it passed (1,707 CPU-s). The same line without the word
that named the class true or wrong is in the bench now.

The rows below ran on commit cba3623, whose RTL and benches are those of
commit 0ca14ff, with ``RUNS`` naming each row, ``nice -n 5`` and
``dv/run_tests.sh accept``, two at a time on a machine that also ran a
layout and other simulations. The run limit of each row was the time left
to a stop at 17:05 machine time when it was taken up (17:10 for
``l2_lock_pll3_s12``). ``s520`` ended four minutes inside its limit. ``s501`` to ``s509`` could
not end by then and were not started. The ``_pll3_`` rows write ``LOCK_PLL_COUNT``
0x0A03 and are otherwise the CM pull-in rows and ``l2_lock_s12``.

.. list-table:: Acceptance rows run on commit cba3623
   :header-rows: 1

   * - Run
     - Result
     - Figures
     - CPU-s
   * - ``loops_l2/l2_pull_in_1hz_low_pll3_s21``
     - passes
     - PLL from dumps 7, 7, 7 and 7, 205 records bit exact
     - 698
   * - ``loops_l2/l2_pull_in_1hz_high_pll3_s21``
     - passes
     - PLL from dumps 7, 7, 7 and 7, 205 records bit exact
     - 900
   * - ``loops_l2/l2_pull_in_neg2hz_low_pll3_s22``
     - passes
     - PLL from dumps 7, 7, 8 and 7, 205 records bit exact
     - 942
   * - ``loops_l2/l2_pull_in_neg2hz_high_pll3_s22``
     - passes
     - PLL from dumps 7, 8, 7 and 7, 205 records bit exact
     - 754
   * - ``loops_l2/l2_lock_pll3_s12``
     - passes
     - PLL from the 7th of 16 dumps (first e_p +0.199 cycle), final carrier
       error 1.813 Hz against the bench's 2 Hz, 100 records bit exact
     - 1,102
   * - ``l2_handover/pair_38db_s518``
     - passes
     - PRN 16, true class 24 verified in pass 0, 236 records and 34 status
       reads bit exact
     - 2,450
   * - ``l2_handover/pair_38db_s519``
     - passes
     - PRN 2, true class 70 verified in pass 0, 282 records and 34 status
       reads bit exact
     - 3,463
   * - ``l2_handover/pair_38db_s520``
     - passes
     - PRN 30, true class 37 verified in pass 0, 306 records and 34 status
       reads bit exact
     - 3,806

``l2_lock_s12``, ``l2_lock_cl_s20``, the CM pull-in rows with the on count
of 4 and ``loops/l2_pull_in_hard_s21`` were not run again, nor was any
other row of ``make accept``.

Test cost
---------

A top-level L2 run needs about 3 s of CPU per millisecond of signal, so the
L2 acceptance runs take 12 to 56 CPU-minutes each (12 for a CM pull-in run
of four pairs, 17 to 18 for a CL pull-in run of 14 dumps), except the
aiding switch run (190 CPU-s) and the dual-frequency runs with the narrow
code sets, which need 1.7 to 2.7 s of L2 signal and took 97 to 161
CPU-minutes each, so their lines set a run limit of 14,400 s. The only L2 run in CI is the CM pull-in from
one hard phase (``loops/l2_pull_in_hard_s21``), which took 276 and 292 CPU-s
in two runs, and 318 and 294 CPU-s on the RTL of commit 1c48da6.
Its limit of 10 dumps is 200 ms of L2 signal, so no shorter run checks it,
and the run takes two core cycles per sample, as the handover runs do,
instead of four (520 CPU-s). The closed-loop CI runs take 110 to 173 CPU-s
each and the acquisition runs of ``tb_top`` and ``tb_acq_track`` 65 to 85
CPU-s, above the 60 s guide (``top/host_errors`` took 85 CPU-s, nearly all
of it the 20 ms capture). Their lengths are set by what they check (pull-in
and bit sync over 20 ms data bits, an epoch after the phase step, two epochs
16 ms apart), and four core cycles per sample is the lowest ratio at which
the sample port streams without gaps, which the captures need.
