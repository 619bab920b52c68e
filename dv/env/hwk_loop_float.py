#!/usr/bin/env python3
"""Double-precision model of the L1 and aided CM loops of the dual-frequency runs.

The loops follow the tracking specification in floating point: the FLL-assisted
PLL and carrier-aided DLL of each lock state, dumps at the replica's code
epochs, updates from the block after the dump, the exact 60/77 aiding and the
truth of the testbench generator, ionospheric term included. The correlator is
ideal apart from the CM slot's early and late arms, which also take the CL
chips beside each CM chip. --sampled sums the early and late arms over the
samples with the specified code dither, --quantized gives the L1 arms the
generator's 4-bit samples and --quantized-l2 does the same for the CM arms.
--pull-in runs the aided CM pull-in alone from a set of carrier phases, with the
lock unit's phase-lock filter and lock states, and --cl runs it on a CL channel
with the four-quadrant discriminators. --pli-hold runs the phase-lock
filter and lock states alone on the noisy prompts of a locked carrier. --cn0-run
runs the C/A channel of the cn0 runs on 1 ms dumps, with the generator's
band-limited chips and 4-bit input, the lock unit's indicator, lock states and
moment C/N0, and averages the windows as the testbench does.
"""

import argparse
import math
import re

import numpy as np

SAMPLE_RATE = 16.368e6
CHIP_RATE = 1.023e6
BLOCK = 256
EPOCH_SAMPLES = 163680
L1_CYCLES_PER_CHIP = 1540.0
L2_CYCLES_PER_CHIP = 1200.0
CA_LENGTH = 1023
CM_LENGTH = 10230
CL_LENGTH = 75 * CM_LENGTH
COMPOSITE_LENGTH = 2 * CM_LENGTH
LFSR_POLY = 0o0445112474

# coefficient sets as the testbench programs them (value, shift)
L1_SETS = (
    {"C1": (614, 10), "C2": (199, 10), "C3": (0, 20), "F2": (1024, 10), "D1": (512, 10),
     "D2": (256, 14)},
    {"C1": (492, 10), "C2": (315, 14), "C3": (268, 20), "F2": (0, 10), "D1": (512, 10),
     "D2": (256, 14)},
)
L2_DEFAULT = "C1:492:13,C2:315:20,C3:0:0,D1:410:13,D2:168:20"


def gain(register):
    """Rate in cycles (or chips) per sample for one cycle (or chip) of error."""
    value, shift = register
    return value * 2.0 ** (-16 - shift)


class Loop:
    """Carrier and code loop filter of one channel, per the specification's equations."""

    def __init__(self, sets, dump_ms, early, cycles_per_chip):
        self.sets = sets
        self.dump_ms = dump_ms
        # e_c counts 2^-15 of the normalized ratio, which is the error over (1 - e1)
        self.code_scale = 0.5 / (1.0 - early)
        self.cycles_per_chip = cycles_per_chip
        self.accel = 0.0
        self.freq = 0.0
        self.code_int = 0.0

    def update(self, pll, phase_error, freq_error, code_error, aid):
        gains = self.sets[1 if pll else 0]
        n = self.dump_ms
        self.accel += gain(gains.get("C3", (0, 0))) * n * phase_error
        self.freq += gain(gains["C2"]) * n * phase_error \
            + gain(gains.get("F2", (0, 0))) * freq_error + n * self.accel
        rate = self.freq + gain(gains["C1"]) * phase_error
        self.code_int += gain(gains["D2"]) * self.code_scale * n * code_error
        code_rate = (rate + aid) / self.cycles_per_chip + self.code_int \
            + gain(gains["D1"]) * self.code_scale * code_error
        return rate, code_rate


def costas(cycles):
    return cycles - 0.5 * math.floor(cycles / 0.5 + 0.5)


def wrap(value, span):
    folded = value - span * math.floor(value / span)
    return folded - span if folded >= span / 2.0 else folded


def lfsr_chips(state, length):
    chips = np.empty(length, dtype=np.int8)
    for k in range(length):
        chips[k] = -1 if state & 1 else 1
        state = (state >> 1) ^ (LFSR_POLY if state & 1 else 0)
    return chips


def cl_cross_sums(cm_reset, cl_reset):
    """Per CM period p of the CL code, sum of CM_j CL_(j-1) and of CM_j CL_j."""
    cm = lfsr_chips(cm_reset, CM_LENGTH).astype(np.int64)
    cl = lfsr_chips(cl_reset, CL_LENGTH).astype(np.int64)
    tiled = np.tile(cm, 75)
    before = (tiled * np.roll(cl, 1)).reshape(75, CM_LENGTH).sum(axis=1)
    after = (tiled * cl).reshape(75, CM_LENGTH).sum(axis=1)
    return before, after


class Truth:
    """The generator's signal of one band, nominal IF taken out."""

    def __init__(self, params, band):
        scale = 1.0 if band == 1 else 60.0 / 77.0
        self.doppler = params["doppler"] * scale
        self.rate = params["rate"] * scale
        self.cycles = L1_CYCLES_PER_CHIP if band == 1 else L2_CYCLES_PER_CHIP
        iono_scale = 1.0 if band == 1 else (77.0 / 60.0) ** 2
        self.iono = params["iono"] * iono_scale
        self.iono_rate = params["iono_rate"] * iono_scale
        self.code0 = params["l1_code" if band == 1 else "l2_code"]
        self.offset = params["offset"]

    def time(self, sample):
        return (sample + self.offset) / SAMPLE_RATE

    def carrier(self, sample):
        t = self.time(sample)
        return self.doppler * t + 0.5 * self.rate * t * t \
            + (self.iono + self.iono_rate * t) * self.cycles

    def code(self, sample):
        t = self.time(sample)
        return self.code0 + CHIP_RATE * t \
            + (self.doppler * t + 0.5 * self.rate * t * t) / self.cycles \
            - (self.iono + self.iono_rate * t)

    def doppler_at(self, sample):
        """The testbench's true Doppler, with the ionospheric carrier rate."""
        return self.doppler + self.rate * self.time(sample) + self.iono_rate * self.cycles


def ca_chips(prn):
    """C/A code of one PRN as the testbench's generator makes it, +1 for a 0 bit."""
    tap1 = (0, 2, 3, 4, 5, 1, 2, 1, 2, 3, 2, 3, 5, 6, 7, 8, 9, 1, 2, 3, 4, 5, 6, 1, 4, 5, 6, 7,
            8, 1, 2, 3, 4, 5, 4, 1, 2, 4)
    tap2 = (0, 6, 7, 8, 9, 9, 10, 8, 9, 10, 3, 4, 6, 7, 8, 9, 10, 4, 5, 6, 7, 8, 9, 3, 6, 7, 8,
            9, 10, 6, 7, 8, 9, 10, 10, 7, 8, 10)
    g1 = [1] * 10
    g2 = [1] * 10
    chips = np.empty(CA_LENGTH, dtype=np.int8)
    for k in range(CA_LENGTH):
        bit = g1[9] ^ g2[tap1[prn] - 1] ^ g2[tap2[prn] - 1]
        chips[k] = -1 if bit else 1
        g1 = [g1[2] ^ g1[9]] + g1[:9]
        g2 = [g2[1] ^ g2[2] ^ g2[5] ^ g2[7] ^ g2[8] ^ g2[9]] + g2[:9]
    return chips


def normal_cdf(values):
    return 0.5 * (1.0 + np.frompyfunc(math.erf, 1, 1)(values / math.sqrt(2.0)).astype(float))


BITREV8 = np.array([int(f"{value:08b}"[::-1], 2) for value in range(256)])
RAMP_CHIPS = 0.125
CLEAN_AMPLITUDE = 6.0
IF_HZ = 4.112e6


class SampledArms:
    """Early and late sums over the samples, with the specified code dither on each arm.

    The received chips have the generator's linear ramp across each edge. The carrier is
    taken as wiped off exactly and the samples are not quantized.
    """

    def __init__(self, chips, period, early, composite):
        self.chips = chips
        self.period = period
        self.early = early
        self.composite = composite
        self.sums = np.zeros(2, dtype=complex)
        self.amplitude = CLEAN_AMPLITUDE
        self.noise_sigma = 0.0

    def level(self, value):
        """The generator's odd 4-bit level, or its mean over Gaussian noise of noise_sigma."""
        if self.noise_sigma == 0.0:
            return 2.0 * np.clip(np.floor(value / 2.0), -8, 7) + 1.0
        grid = np.linspace(-24.0, 24.0, 48001)
        mean = np.full_like(grid, -15.0)
        for k in range(-7, 8):
            mean += 2.0 * normal_cdf((grid - 2.0 * k) / self.noise_sigma)
        return np.interp(value, grid, mean)

    def value(self, chip):
        if not self.composite:
            return self.chips[0][np.mod(chip, CA_LENGTH).astype(np.int64)]
        index = np.mod(chip, 2 * CL_LENGTH).astype(np.int64)
        cm = self.chips[0][np.mod(index // 2, CM_LENGTH)]
        cl = self.chips[1][np.mod(index // 2, CL_LENGTH)]
        return np.where(index % 2 == 0, cm, cl)

    def dither(self, chip):
        count = np.mod(chip, self.period).astype(np.int64)
        if self.composite:
            count >>= 1
        return (2.0 * BITREV8[count % 256] - 255.0) * 2.0 ** -13

    def add(self, replica, truth, carrier=None):
        frac = truth - np.floor(truth)
        here = self.value(np.floor(truth)).astype(float)
        before = self.value(np.floor(truth) - 1)
        after = self.value(np.floor(truth) + 1)
        received = np.where(frac < RAMP_CHIPS,
                            here * (0.5 + 0.5 * frac / RAMP_CHIPS)
                            + before * (0.5 - 0.5 * frac / RAMP_CHIPS), here)
        received = np.where(frac > 1.0 - RAMP_CHIPS,
                            here * (0.5 + 0.5 * (1.0 - frac) / RAMP_CHIPS)
                            + after * (0.5 - 0.5 * (1.0 - frac) / RAMP_CHIPS), received)
        if carrier is not None:
            # the generator's clean amplitude and 4-bit odd levels, wiped by an exact replica
            signal, replica_carrier = carrier
            level_i = self.level(self.amplitude * received * np.cos(2.0 * np.pi * signal))
            level_q = self.level(self.amplitude * received * np.sin(2.0 * np.pi * signal))
            received = (level_i + 1j * level_q) * np.exp(-2j * np.pi * replica_carrier)
        for arm, offset in enumerate((self.early, -self.early)):
            phase = replica + offset
            chip = np.floor(phase)
            chip = chip + (phase >= chip + 1.0 - self.dither(chip + 1.0)) \
                - (phase < chip - self.dither(chip))
            weight = self.value(chip)
            if self.composite:
                weight = np.where(np.mod(chip, 2) == 0, weight, 0)
            self.sums[arm] += np.sum(weight * received)

    def take(self):
        early, late = np.abs(self.sums)
        self.sums[:] = 0.0
        if early + late == 0.0:
            return 0.0
        return (early - late) / (early + late) * (1.0 - self.early)


class Channel:
    """Replica, integration and loop state of one channel."""

    def __init__(self, truth, loop, period, arms=None):
        self.truth = truth
        self.loop = loop
        self.period = period
        self.arms = arms
        self.quantized = False
        self.carrier = 0.0
        self.own = 0.0
        self.code = 0.0
        self.code_rate = 0.0
        self.phasor = 0j
        self.code_sum = 0.0
        self.weight = 0.0
        self.prev_angle = None
        self.dumps = 0
        self.pending = []
        self.block_start = 0

    def accumulate(self, start, stop, aid):
        """Errors over samples [start, stop) of the current block, truth minus replica."""
        if stop <= start:
            return
        middle = 0.5 * (start + stop - 1)
        ahead = middle - self.block_start
        carrier = self.carrier + (self.own + aid) * ahead
        code = self.code + self.code_rate * ahead
        length = stop - start
        self.phasor += length * np.exp(2j * math.pi * (self.truth.carrier(middle) - carrier))
        self.code_sum += length * (self.truth.code(middle) - code)
        self.weight += length
        if self.arms is not None:
            samples = np.arange(start, stop, dtype=float)
            carrier = None
            if self.quantized:
                ahead = samples - self.block_start
                if_phase = IF_HZ * self.truth.time(samples)
                carrier = (if_phase + self.truth.carrier(samples),
                           if_phase + self.carrier + (self.own + aid) * ahead)
            self.arms.add(self.code + self.code_rate * (samples - self.block_start),
                          self.truth.code(samples), carrier)

    def take_dump(self):
        angle = math.atan2(self.phasor.imag, self.phasor.real) / (2.0 * math.pi)
        code_error = self.code_sum / self.weight
        if self.arms is not None:
            code_error = self.arms.take()
        self.phasor = 0j
        self.code_sum = 0.0
        self.weight = 0.0
        return angle, code_error


def dump_state(channel, cn0_window, pll_on):
    """Whether the dump just taken runs in PLL, with phase lock on every dump (no noise).

    The first dump only stores its sample, the next 2^k fill the C/N0 window, the dump after
    sets code lock (LockFll) and the one after that reaches LockPll once pll_on dumps had
    phase lock.
    """
    return channel.dumps >= 2 ** cn0_window + 3 and channel.dumps >= pll_on


def cm_slot_error(tau, early, period_index, before, after):
    """Normalized early-minus-late of the CM slot times (1 - e1), in chips."""
    if before is None:
        return tau
    e_arm = CM_LENGTH * (1.0 - early + tau) + (early - tau) * before[period_index]
    l_arm = CM_LENGTH * (1.0 - early - tau) + (early + tau) * after[period_index]
    return (abs(e_arm) - abs(l_arm)) / (abs(e_arm) + abs(l_arm)) * (1.0 - early)


def parse_gains(text):
    gains = {}
    for item in text.split(","):
        name, value, shift = item.split(":")
        gains[name] = (int(value), int(shift))
    return gains


def tracking_sets(args):
    """L1 sets 0 and 1 with --l1-code, and set 1 with --l1-track-code over it."""
    sets = [dict(gains, **parse_gains(args.l1_code)) for gains in L1_SETS]
    if args.l1_track_code:
        sets[1].update(parse_gains(args.l1_track_code))
    return tuple(sets)


def l2_track(l2_sets, args):
    """The L2 tracking set: --gains with --l2-track over it."""
    return dict(l2_sets, **parse_gains(args.l2_track)) if args.l2_track else l2_sets


def parse_log(path):
    params = {}
    with open(path, encoding="utf-8") as log:
        text = log.read()
    match = re.search(r"truth: doppler (\S+) Hz, rate (\S+) Hz/s, L1 code (\S+) chip", text)
    if match:
        params.update(doppler=float(match[1]), rate=float(match[2]), l1_code=float(match[3]))
    match = re.search(r"truth: L2 code (\S+) chip, L2 carrier \S+, sample offset (\d+), "
                      r"cm (\S+) cl (\S+)", text)
    if match:
        params.update(l2_code=float(match[1]), offset=int(match[2]), cm_reset=int(match[3], 16),
                      cl_reset=int(match[4], 16))
    match = re.search(r"start ch\d+ mode 1 prn (\d+)", text)
    if match:
        params["prn"] = int(match[1])
    for chan, block, carrier_error, code_error in re.findall(
            r"start ch(\d+) mode \d+ .*? B (\d+) .*?carrier error (\S+) Hz, "
            r"code error (\S+) chip", text):
        key = "l1" if int(chan) < 20 else "l2"
        if key + "_block" not in params:
            params[key + "_block"] = int(block)
            params[key + "_carrier_hz"] = float(carrier_error)
            params[key + "_code_error"] = float(code_error)
    match = re.search(r"record ch\d+ epoch (\d+)", text)
    if match:
        params["first_epoch"] = int(match[1])
    return params


def run(params, l2_sets, args):
    truth1 = Truth(params, 1)
    truth2 = Truth(params, 2)
    arms = [None, None]
    before = after = None
    if args.sampled:
        arms[0] = SampledArms((ca_chips(params["prn"]),), CA_LENGTH, args.l1_early, False)
        arms[1] = SampledArms((lfsr_chips(params["cm_reset"], CM_LENGTH),
                               lfsr_chips(params["cl_reset"], CL_LENGTH)), COMPOSITE_LENGTH,
                              args.l2_early, True)
    elif args.cross:
        before, after = cl_cross_sums(params["cm_reset"], params["cl_reset"])
    l1_sets = tracking_sets(args)
    l1 = Channel(truth1, Loop(l1_sets, 1, args.l1_early, L1_CYCLES_PER_CHIP), CA_LENGTH,
                 arms[0])
    l1.quantized = args.quantized
    l2 = Channel(truth2, Loop((l2_sets, l2_track(l2_sets, args)), 20, args.l2_early, L2_CYCLES_PER_CHIP),
                 COMPOSITE_LENGTH, arms[1])
    l2.quantized = args.quantized_l2

    start1 = BLOCK * params["l1_block"]
    start2 = BLOCK * params["l2_block"]
    first = start2 + BLOCK * 64 * 20 * args.settle_dumps
    last = first + BLOCK * 64 * 20 * args.measure_dumps
    next_epoch = params["first_epoch"]
    aid_pending = []
    aid = 0.0
    newest_l1_rate = 0.0
    installed = [False, False]
    epochs = []
    l2_dumps = []

    for block in range(params["l1_block"], last // BLOCK + 2):
        sample = block * BLOCK

        # updates and aiding in force from this block
        for channel in (l1, l2):
            while channel.pending and channel.pending[0][0] <= block:
                _, channel.own, channel.code_rate = channel.pending.pop(0)
        while aid_pending and aid_pending[0][0] <= block:
            aid = aid_pending.pop(0)[1]

        # installs with the testbench's staged values
        if sample == start1:
            installed[0] = True
            doppler = truth1.doppler_at(sample) + params["l1_carrier_hz"]
            l1.own = doppler / SAMPLE_RATE
            l1.carrier = truth1.carrier(sample) - args.l1_phase
            l1.code = truth1.code(sample) + params["l1_code_error"]
            l1.code_rate = (CHIP_RATE + doppler / L1_CYCLES_PER_CHIP) / SAMPLE_RATE
            l1.loop.freq = l1.own
            l1.loop.code_int = l1.code_rate - 1.0 / 16.0 - l1.own / L1_CYCLES_PER_CHIP
            newest_l1_rate = l1.own
        if sample == start2:
            installed[1] = True
            aid = 60.0 / 77.0 * newest_l1_rate
            l2.own = (truth2.doppler_at(sample) - 60.0 / 77.0 * truth1.doppler_at(sample)
                      + params["l2_carrier_hz"]) / SAMPLE_RATE
            l2.carrier = truth2.carrier(sample) - args.l2_phase
            l2.code = truth2.code(sample) + params["l2_code_error"]
            l2.code_rate = (CHIP_RATE + truth2.doppler_at(sample) / L2_CYCLES_PER_CHIP) \
                / SAMPLE_RATE
            l2.loop.freq = l2.own
            l2.loop.code_int = l2.code_rate - 1.0 / 16.0 - (l2.own + aid) / L2_CYCLES_PER_CHIP

        # epoch latches inside this block, replica minus truth
        while next_epoch < sample + BLOCK:
            if installed[1] and next_epoch < last:
                ahead = next_epoch - sample
                row = [next_epoch]
                for channel, channel_aid in ((l1, 0.0), (l2, aid)):
                    carrier = channel.carrier + (channel.own + channel_aid) * ahead
                    code = channel.code + channel.code_rate * ahead
                    row += [carrier - channel.truth.carrier(next_epoch),
                            code - channel.truth.code(next_epoch),
                            code - carrier / channel.truth.cycles]
                epochs.append(row)
            next_epoch += EPOCH_SAMPLES

        # integrate, and dump where the prompt replica enters a new code period
        for index, channel in enumerate((l1, l2)):
            if not installed[index]:
                continue
            channel.block_start = sample
            channel_aid = aid if index == 1 else 0.0
            boundary = (math.floor(channel.code / channel.period) + 1) * channel.period
            steps = math.ceil((boundary - channel.code) / channel.code_rate)
            if steps >= BLOCK:
                channel.accumulate(sample, sample + BLOCK, channel_aid)
                continue
            dump = sample + steps
            channel.accumulate(sample, dump, channel_aid)
            angle, tau = channel.take_dump()
            channel.dumps += 1
            pll = dump_state(channel, args.cn0_window, args.pll_on)
            freq_error = 0.0
            if channel.prev_angle is not None:
                freq_error = costas(angle - channel.prev_angle)
            channel.prev_angle = angle
            if index == 0:
                code_error = tau
                rate, code_rate = channel.loop.update(pll, costas(angle), freq_error, code_error,
                                                      0.0)
                newest_l1_rate = rate
                if installed[1]:
                    aid_pending.append((block + 1, 60.0 / 77.0 * rate))
            else:
                period_index = int(math.floor(truth2.code(dump - 0.5 * 327360)
                                              / COMPOSITE_LENGTH)) % 75
                code_error = tau if args.sampled \
                    else cm_slot_error(tau, args.l2_early, period_index, before, after)
                rate, code_rate = channel.loop.update(pll, costas(angle), 0.0, code_error,
                                                      60.0 / 77.0 * newest_l1_rate)
                l2_dumps.append((block + 1, costas(angle), tau, code_error, period_index))
            channel.pending.append((block + 1, rate, code_rate + 1.0 / 16.0))
            channel.accumulate(dump, sample + BLOCK, channel_aid)

        # advance the replicas
        for index, channel in enumerate((l1, l2)):
            if installed[index]:
                channel.carrier += (channel.own + (aid if index == 1 else 0.0)) * BLOCK
                channel.code += channel.code_rate * BLOCK

    return epochs, l2_dumps, first, last


def judge(epochs, first, last, params):
    """The testbench's figures over the window."""
    rows = [row for row in epochs if first <= row[0] < last]
    results = []
    for band in (0, 1):
        carrier = np.array([row[1 + 3 * band] for row in rows])
        angle = np.angle(np.mean(np.exp(4j * np.pi * carrier))) / (4.0 * np.pi)
        deviation = np.array([wrap(value - angle, 0.5) for value in carrier])
        code = np.array([row[2 + 3 * band] for row in rows])
        results.append((np.sqrt(np.mean(deviation ** 2)), np.max(np.abs(deviation)),
                        np.sqrt(np.mean(code ** 2)), np.max(np.abs(code))))
    iono1 = params["iono_rate"]
    iono2 = iono1 * (77.0 / 60.0) ** 2
    divergence = np.array([row[3] - row[6] for row in rows])
    injected = np.array([2.0 * (iono2 - iono1) * (row[0] + params["offset"]) / SAMPLE_RATE
                         for row in rows])
    residual = (divergence - divergence[0]) - (injected - injected[0])
    change = 2.0 * (iono2 - iono1) * (last - first) / SAMPLE_RATE
    return results, change, np.sqrt(np.mean(residual ** 2)), np.max(np.abs(residual))


def loop_matrix(k1, k2):
    """Per-dump state matrix of a code loop on [error at the dump, integrator, rate]."""
    error = np.array([1.0, 0.0, -0.5])
    integrator = np.array([0.0, 1.0, 0.0]) + k2 * error
    return np.array([[1.0, 0.0, -1.0], integrator, integrator + k1 * error])


def steady_state(params, l2_sets, args, before, after):
    """Code error of each band from the loop equations, as a check on the simulation."""
    lines = []
    for name, sets, dump_ms, early, iono_scale in (
            ("L1", tracking_sets(args)[1], 1, args.l1_early, 1.0),
            ("L2", l2_track(l2_sets, args), 20, args.l2_early, (77.0 / 60.0) ** 2)):
        samples = dump_ms * SAMPLE_RATE / 1000.0
        scale = 0.5 / (1.0 - early)
        k1 = gain(sets["D1"]) * scale * samples
        k2 = gain(sets["D2"]) * scale * dump_ms * samples
        # carrier aiding gives the code the carrier's ionospheric advance, the code sees a delay
        divergence = 2.0 * params["iono_rate"] * iono_scale
        per_dump = divergence * dump_ms / 1000.0
        poles = np.abs(np.linalg.eigvals(loop_matrix(k1, k2)))
        first_order = per_dump / k1
        line = (f"{name} code loop: K1 {k1:.4f}, K2 {k2:.5f} per dump, slowest pole "
                f"{poles.max():.4f}, code-carrier divergence {divergence:.5f} chip/s, ramp error "
                f"{first_order:.6f} chip first order, 0 second order")
        if name == "L2" and before is not None:
            bias = args.l2_early * 0.5 * (before - after) / CM_LENGTH
            matrix = loop_matrix(k1, k2)
            response = np.array([0.0, k2, k2 + k1])
            state = response.copy()
            power = 0.0
            for _ in range(400):
                power += state[0] ** 2
                state = matrix @ state
            lines.append(line)
            line = (f"L2 CM slot: CL chips beside the CM chips move early-minus-late by "
                    f"{np.std(bias):.5f} chip rms ({np.max(np.abs(bias)):.5f} worst) from one "
                    f"CM period to the next, {np.sqrt(power) * np.std(bias):.5f} chip rms at the "
                    f"dumps after the loop")
        lines.append(line)
    return lines


def segment_phasor(start, stop):
    """Mean of exp(2 pi j phase) while the phase moves linearly from start to stop."""
    span = stop - start
    scale = 1.0 if abs(span) < 1e-12 else math.sin(math.pi * span) / (math.pi * span)
    return scale * np.exp(1j * math.pi * (start + stop))


class LockModel:
    """Phase-lock indicator and lock state of the lock unit, on unscaled prompts."""

    def __init__(self, shift, fraction, pll_on, cn0_window, pll_off=10):
        self.shift = shift
        self.fraction = fraction
        self.pll_on = pll_on
        self.pll_off = pll_off
        self.code_lock_dump = 2 ** cn0_window + 1
        self.diff = 0.0
        self.power = 0.0
        self.run = 0
        self.loss = 0
        self.state = 0
        self.dumps = 0

    def step(self, prompt):
        """Lock state after this dump: 0 LockNone, 1 LockFll, 2 LockPll."""
        self.diff += (prompt.real ** 2 - prompt.imag ** 2 - self.diff) / 2.0 ** self.shift
        self.power += (abs(prompt) ** 2 - self.power) / 2.0 ** self.shift
        phase_lock = 256.0 * self.diff > self.fraction * self.power
        self.run = self.run + 1 if phase_lock else 0
        self.loss = 0 if phase_lock else self.loss + 1
        # the C/N0 window of 2^k dumps after the first sets code lock, assumed above threshold
        if self.dumps < self.code_lock_dump:
            self.state = 0
        elif self.state == 0:
            self.state = 1
        elif self.state == 1 and self.run >= self.pll_on:
            self.state = 2
        elif self.state == 2 and self.loss >= self.pll_off:
            self.state = 1
        self.dumps += 1
        return phase_lock, self.state


def pull_in_case(sets, args, phase, offset_hz, rng=None, trace=False):
    """Aided CM or CL pull-in from a carrier phase (signal minus replica) and a carrier error.

    The L1 aiding is taken as exact, so the L2 loop sees only its own install error. Dumps are
    20 ms long and every update takes effect one block after its dump. Returns the dump
    (from 1) from which the channel stays in LockPll, or None, and the first phase error.
    """
    dump_samples = EPOCH_SAMPLES * 2
    loop = Loop(sets, 20, args.l2_early, L2_CYCLES_PER_CHIP)
    lock = LockModel(args.pli_shift, args.pli_fraction, args.pll_on, args.cn0_window,
                     args.pll_off)
    rate = offset_hz / SAMPLE_RATE
    loop.freq = rate
    error = phase
    previous = None
    noise = 0.0
    if rng is not None:
        noise = 1.0 / math.sqrt(2.0 * 0.01 * 10.0 ** (args.cn0 / 10.0))
    pll_from = None
    first = None
    if args.cl:
        def discriminator(cycles):
            return wrap(cycles, 1.0)
    else:
        discriminator = costas
    for dump in range(args.dumps):
        stop = error - rate * dump_samples
        prompt = segment_phasor(error, stop)
        error = stop
        if rng is not None:
            prompt += noise * complex(rng.normal(), rng.normal())
        angle = discriminator(math.atan2(prompt.imag, prompt.real) / (2.0 * math.pi))
        freq_error = 0.0
        if previous is not None:
            change = np.conj(previous) * prompt
            freq_error = discriminator(math.atan2(change.imag, change.real) / (2.0 * math.pi))
        previous = prompt
        phase_lock, state = lock.step(prompt)
        new_rate, _ = loop.update(state == 2, angle, freq_error, 0.0, 0.0)
        error += (new_rate - rate) * BLOCK
        rate = new_rate
        if first is None:
            first = angle
        if state != 2:
            pll_from = None
        elif pll_from is None:
            pll_from = dump + 1
        if trace:
            print(f"offset {offset_hz:+.2f} Hz phase {phase:.4f}: dump {dump + 1} e_p "
                  f"{angle:+.4f} e_f {freq_error:+.4f} pl {int(phase_lock)} state {state} "
                  f"rate {rate * SAMPLE_RATE:+.3f} Hz")
    return pll_from, first


def pull_in_phases(count):
    """count phases over the cycle, the upper half moved by half a step.

    Phases half a cycle apart start a Costas loop alike, so the move makes them distinct.
    """
    return [k / count + (0.5 / count if 2 * k >= count else 0.0) for k in range(count)]


def pull_in(args):
    tracking = parse_gains(args.gains)
    pull = dict(tracking, **parse_gains(args.pull_gains)) if args.pull_gains else tracking
    sets = (pull, tracking)
    offsets = [float(value) for value in args.offsets.split(",")]
    for offset in offsets:
        for phase in pull_in_phases(args.phases):
            if args.seeds:
                results = [pull_in_case(sets, args, phase, offset, np.random.default_rng(seed))
                           for seed in range(args.seeds)]
                known = [value for value, _ in results if value is not None]
                worst = None if len(known) < len(results) else max(known)
                first = results[0][1]
                spread = f", {sum(known) / max(len(known), 1):.1f} mean over {args.seeds} seeds"
            else:
                worst, first = pull_in_case(sets, args, phase, offset, trace=args.trace)
                spread = ""
            print(f"MODEL pull_in{'_cl' if args.cl else ''} offset {offset:+.2f} Hz phase {phase:.4f} cycle first e_p "
                  f"{first:+.4f}: PLL from dump {worst if worst else 'none'} of "
                  f"{args.dumps}{spread}")


def pli_hold(args):
    """Share of dumps in LockPll and drops to LockFll of a channel whose carrier is locked.

    The prompt carries no phase error, only the noise of --cn0 over a dump of the given
    coherent length, so the figures show the phase-lock filter and counters alone.
    """
    rng = np.random.default_rng(1)
    for name, coherent_s in (("C/A 1 ms", 0.001), ("CM 20 ms", 0.01), ("C/A 20 ms", 0.02)):
        for cn0 in [float(value) for value in args.hold_cn0.split(",")]:
            noise = 1.0 / math.sqrt(2.0 * coherent_s * 10.0 ** (cn0 / 10.0))
            prompts = 1.0 + noise * (rng.normal(size=args.hold_dumps)
                                     + 1j * rng.normal(size=args.hold_dumps))
            cells = []
            for shift in [int(value) for value in args.hold_shifts.split(",")]:
                diff = 0.0
                power = 0.0
                run = 0
                loss = 0
                locked = True
                in_pll = 0
                drops = 0
                for prompt in prompts:
                    diff += (prompt.real ** 2 - prompt.imag ** 2 - diff) / 2.0 ** shift
                    power += (abs(prompt) ** 2 - power) / 2.0 ** shift
                    phase_lock = 256.0 * diff > args.pli_fraction * power
                    run = run + 1 if phase_lock else 0
                    loss = 0 if phase_lock else loss + 1
                    if locked and loss >= args.pll_off:
                        locked = False
                        drops += 1
                    elif not locked and run >= args.pll_on:
                        locked = True
                    in_pll += locked
                dump_s = 0.001 if coherent_s < 0.005 else 0.02
                cells.append(f"shift {shift} PLL {in_pll / len(prompts):.3f} drops "
                             f"{drops / (len(prompts) * dump_s):.3f}/s")
            print(f"MODEL pli_hold {name} {cn0:.0f} dB-Hz: " + ", ".join(cells))


def quantizer_gain(sigma=4.0):
    """Signal-to-noise factor of the generator's 4-bit odd levels (step 2) on noise of sigma."""
    x = np.linspace(-10.0 * sigma, 10.0 * sigma, 400001)
    pdf = np.exp(-0.5 * (x / sigma) ** 2) / (sigma * math.sqrt(2.0 * math.pi))
    levels = 2.0 * np.clip(np.floor(x / 2.0), -8, 7) + 1.0
    power = np.sum(levels ** 2 * pdf) * (x[1] - x[0])
    thresholds = 2.0 * np.arange(-7, 8)
    slope = 2.0 * np.sum(np.exp(-0.5 * (thresholds / sigma) ** 2)) / (sigma * math.sqrt(2.0 * math.pi))
    return slope ** 2 * sigma ** 2 / power


def shaped_correlation(prn, points=64):
    """Correlation of the generator's band-limited C/A chips with a rectangular replica.

    Returns R(tau) for the signal leading the replica by tau chips, over one code period.
    """
    chips = ca_chips(prn).astype(float)
    grid = (np.arange(CA_LENGTH * points) + 0.5) / points
    chip = np.floor(grid).astype(np.int64)
    frac = grid - chip
    here = chips[chip % CA_LENGTH]
    before = chips[(chip - 1) % CA_LENGTH]
    after = chips[(chip + 1) % CA_LENGTH]
    shaped = np.where(frac < RAMP_CHIPS, here * (0.5 + 0.5 * frac / RAMP_CHIPS)
                      + before * (0.5 - 0.5 * frac / RAMP_CHIPS), here)
    shaped = np.where(frac > 1.0 - RAMP_CHIPS, here * (0.5 + 0.5 * (1.0 - frac) / RAMP_CHIPS)
                      + after * (0.5 - 0.5 * (1.0 - frac) / RAMP_CHIPS), shaped)
    replica = here
    values = np.fft.ifft(np.fft.fft(shaped) * np.conj(np.fft.fft(replica))).real / grid.size
    lags = np.arange(grid.size, dtype=float)
    lags[lags > grid.size / 2] -= grid.size
    order = np.argsort(lags)
    lags = lags[order] / points
    values = values[order]

    def correlation(tau):
        return np.interp(tau, lags, values)
    return correlation


class CaLock:
    """Phase-lock indicator, lock states, moment C/N0 and code lock of one C/A channel."""

    def __init__(self, args):
        self.shift = args.pli_shift
        self.fraction = args.pli_fraction
        self.pll_on = args.pll_on
        self.pll_off = args.pll_off
        self.window = 2 ** args.cn0_window
        self.code_on = args.code_on
        self.code_off = args.code_off
        self.diff = 0.0
        self.power = 0.0
        self.run = 0
        self.loss = 0
        self.state = 0
        self.code_lock = False
        self.low = 0
        self.started = False
        self.sums = [0.0, 0.0, 0]
        self.pending = None
        self.cn0 = 0.0

    def step(self, prompt, dump_s):
        """Lock state after this dump, and the C/N0 of a window that closes with it."""
        if self.pending is not None:
            self.cn0 = self.pending
            self.pending = None
            self.low = self.low + 1 if self.cn0 < self.code_off else 0
            if self.cn0 >= self.code_on:
                self.code_lock = True
            elif self.low >= 1:
                self.code_lock = False
        power = abs(prompt) ** 2
        self.diff += (prompt.real ** 2 - prompt.imag ** 2 - self.diff) / 2.0 ** self.shift
        self.power += (power - self.power) / 2.0 ** self.shift
        phase_lock = 256.0 * self.diff > self.fraction * self.power
        self.run = self.run + 1 if phase_lock else 0
        self.loss = 0 if phase_lock else self.loss + 1
        if not self.code_lock:
            self.state = 0
        elif self.state == 0:
            self.state = 1
        elif self.state == 1 and self.run >= self.pll_on:
            self.state = 2
        elif self.state == 2 and self.loss >= self.pll_off:
            self.state = 1
        closed = None
        if not self.started:
            self.started = True
            return self.state, closed
        self.sums[0] += power
        self.sums[1] += power ** 2
        self.sums[2] += 1
        if self.sums[2] >= self.window:
            second = self.sums[0] / self.sums[2]
            fourth = self.sums[1] / self.sums[2]
            signal = math.sqrt(max(2.0 * second ** 2 - fourth, 0.0))
            closed = 0.0
            if signal >= second:
                closed = 255.0
            elif signal > 0.0:
                closed = 10.0 * math.log10(signal / (second - signal) / dump_s)
            self.pending = closed
            self.sums = [0.0, 0.0, 0]
        return self.state, closed


def cn0_case(args, correlation, snr_factor, rng):
    """C/A channel of the cn0 runs from its staged carrier and code errors, on 1 ms dumps.

    Returns the C/N0 that the testbench averages, and the loop's carrier and code errors over
    the dumps that feed it.
    """
    dump_samples = 16368
    dump_s = 0.001
    sets = tuple(dict(gains, **parse_gains(args.l1_code)) for gains in L1_SETS)
    if args.l1_pull:
        sets = (dict(sets[0], **parse_gains(args.l1_pull)), sets[1])
    loop = Loop(sets, 1, args.l1_early, L1_CYCLES_PER_CHIP)
    lock = CaLock(args)
    snr = 10.0 ** (args.cn0 / 10.0) * dump_s * snr_factor
    sigma = 1.0 / math.sqrt(2.0 * snr)
    rate = args.carrier_error / SAMPLE_RATE
    loop.freq = rate
    code_rate = rate / L1_CYCLES_PER_CHIP
    phase = rng.uniform()
    tau = -args.code_error
    previous = None
    early = args.l1_early
    windows = []
    rows = []
    code_lock_run = 0
    lock_dump = None
    for dump in range(args.dumps):
        stop = phase - rate * dump_samples
        middle = tau - 0.5 * code_rate * dump_samples
        carrier = segment_phasor(phase, stop)
        phase = stop
        tau -= code_rate * dump_samples
        noise = sigma * (rng.normal(size=3) + 1j * rng.normal(size=3))
        arm_noise = (noise[0], 0.5 * noise[0] + math.sqrt(0.75) * noise[1],
                     0.5 * noise[0] - math.sqrt(1.0 / 12.0) * noise[1]
                     + math.sqrt(2.0 / 3.0) * noise[2])
        prompt = correlation(middle) * carrier + arm_noise[0]
        early_arm = correlation(middle - early) * carrier + arm_noise[1]
        late_arm = correlation(middle + early) * carrier + arm_noise[2]
        angle = costas(math.atan2(prompt.imag, prompt.real) / (2.0 * math.pi))
        freq_error = 0.0
        if previous is not None:
            change = np.conj(previous) * prompt
            freq_error = costas(math.atan2(change.imag, change.real) / (2.0 * math.pi))
        previous = prompt
        magnitude_sum = abs(early_arm) + abs(late_arm)
        ratio = (abs(early_arm) - abs(late_arm)) / magnitude_sum if magnitude_sum > 0.0 else 0.0
        state, closed = lock.step(prompt, dump_s)
        new_rate, new_code_rate = loop.update(state == 2, angle, freq_error,
                                              ratio * (1.0 - early), 0.0)
        phase += (new_rate - rate) * BLOCK
        tau -= (new_code_rate - code_rate) * BLOCK
        rate = new_rate
        code_rate = new_code_rate
        if closed is not None:
            windows.append((dump + 1, closed))
        rows.append((state, rate * SAMPLE_RATE, middle, costas(phase)))
        code_lock_run = code_lock_run + 1 if lock.code_lock else 0
        if lock_dump is None and code_lock_run >= 3:
            lock_dump = dump + 1
    if lock_dump is None:
        return None, rows, windows

    # the testbench's windows: the value in force at each 100 Hz epoch of its span
    span_ms = 64 * BLOCK / SAMPLE_RATE * 1000.0 * lock.window
    first = lock_dump + span_ms
    last = first + args.windows * span_ms + 4 * BLOCK / SAMPLE_RATE * 1000.0
    epoch = first + rng.uniform(0.0, 10.0)
    values = []
    while epoch < last:
        closed = [value for end, value in windows if end + 0.05 < epoch]
        if closed and (not values or closed[-1] != values[-1]):
            values.append(closed[-1])
        epoch += 10.0
    measured = [row for index, row in enumerate(rows) if first - span_ms <= index + 1 < last]
    return values, measured, windows


def edge_bias(args):
    """Code error at the zero of early-minus-late against the sub-sample phase of the edges.

    The code rate is nominal, so every chip edge of a dump sits at the same sub-sample phase.
    Each phase is the mean over four carrier phases of a quarter cycle. A linear tracking code
    loop (the tracking set's D1 and D2, one update per dump, the error taken half a dump late)
    is then driven by that error as the code Doppler slides the edges across the samples, and
    the worst code error after two seconds is given for each Doppler. At zero Doppler it is the
    largest error of the table, the phase at which edges that do not move can hold the loop.
    """
    phases = 64
    carriers = 4
    if args.edge_band == 1:
        chips = ((ca_chips(args.prn),), CA_LENGTH, args.l1_early, False)
        samples = int(SAMPLE_RATE / 1000.0)
        sets, dump_ms, early = tracking_sets(args)[1], 1, args.l1_early
    else:
        chips = ((lfsr_chips(1, CM_LENGTH), lfsr_chips(2, CL_LENGTH)), COMPOSITE_LENGTH,
                 args.l2_early, True)
        samples = int(SAMPLE_RATE / 50.0)
        sets, dump_ms, early = l2_track(parse_gains(args.gains), args), 20, args.l2_early
    amplitude = CLEAN_AMPLITUDE
    if args.noise_sigma > 0.0:
        amplitude = args.noise_sigma * math.sqrt(2.0 * 10.0 ** (args.cn0 / 10.0) / SAMPLE_RATE)
    index = np.arange(samples, dtype=float)

    def discriminator(truth, signal, offset):
        arms = SampledArms(*chips)
        arms.amplitude = amplitude
        arms.noise_sigma = args.noise_sigma
        arms.add(truth + offset, truth, (signal, signal))
        return arms.take()

    table = np.zeros(phases)
    for phase in range(phases):
        truth = (index + phase / phases) / 16.0
        for carrier in range(carriers):
            signal = IF_HZ * index / SAMPLE_RATE + carrier / (4.0 * carriers)
            zero = discriminator(truth, signal, 0.0)
            slope = (discriminator(truth, signal, 0.01) - zero) / 0.01
            table[phase] -= zero / slope / carriers
    print(f"EDGE band {args.edge_band} amplitude {amplitude:.2f} noise {args.noise_sigma}: "
          f"worst {np.max(np.abs(table)):.6f} chip, mean {np.mean(table):+.6f} chip over "
          f"{phases} sub-sample phases")

    scale = 0.5 / (1.0 - early)
    k1 = gain(sets["D1"]) * scale * samples
    k2 = gain(sets["D2"]) * scale * dump_ms * samples
    integral = np.concatenate(([0.0], np.cumsum(np.tile(table, 2)))) / phases
    points = np.arange(2 * phases + 1)

    def mean_over(start, stop):
        offset = math.floor(start)
        start, stop = start - offset, stop - offset
        whole = math.floor(stop)
        total = whole * integral[phases] + np.interp((stop - whole) * phases, points, integral) \
            - np.interp(start * phases, points, integral)
        return total / (stop - start)

    dump_s = dump_ms / 1000.0
    for doppler in (float(value) for value in args.dopplers.split(",")):
        # edges slide by the code Doppler, D / 1540 chip/s on both bands, 16 samples a chip
        slide = abs(doppler) / L1_CYCLES_PER_CHIP * 16.0 * dump_s
        # edges that do not move hold the loop at the bias of any phase
        worst = np.max(np.abs(table)) if slide == 0.0 else 0.0
        for start in ((0.0, 0.33, 0.61) if slide > 0.0 else ()):
            error = integrator = previous = 0.0
            for dump in range(int(6.0 / dump_s)):
                first = start + slide * dump
                bias = mean_over(first, first + slide) if slide > 0.0 \
                    else table[int(first * phases) % phases]
                step = -(error + 0.5 * previous - bias)
                integrator += k2 * step
                previous = integrator + k1 * step
                error += previous
                if dump * dump_s >= 2.0:
                    worst = max(worst, abs(error))
        print(f"EDGE doppler {doppler:g} Hz: K1 {k1:.4f}, K2 {k2:.6f} per dump, worst code "
              f"error {worst:.6f} chip")


def cn0_runs(args):
    correlation = shaped_correlation(args.prn)
    snr_factor = quantizer_gain()
    loss = -10.0 * math.log10(correlation(0.0) ** 2 * snr_factor)
    print(f"MODEL cn0 chain: band-limited chips {-20.0 * math.log10(correlation(0.0)):.3f} dB, "
          f"4-bit input {-10.0 * math.log10(snr_factor):.3f} dB, "
          f"{args.cn0 - loss:.2f} dB-Hz at the prompt")
    errors = []
    for seed in range(args.seeds or 1):
        values, rows, _ = cn0_case(args, correlation, snr_factor, np.random.default_rng(seed))
        if not values:
            print(f"MODEL cn0 seed {seed}: no code lock")
            errors.append(None)
            continue
        mean = sum(values) / len(values)
        freq = np.array([row[1] for row in rows])
        code = np.array([row[2] for row in rows])
        in_pll = np.mean([row[0] == 2 for row in rows])
        errors.append(mean - args.cn0)
        print(f"MODEL cn0 seed {seed}: {len(values)} windows {mean:.2f} dB-Hz "
              f"(error {mean - args.cn0:+.2f} dB), carrier {np.sqrt(np.mean(freq ** 2)):.1f} Hz "
              f"rms, code {np.sqrt(np.mean(code ** 2)):.4f} chip rms, PLL on {in_pll:.2f} of "
              f"the dumps")
    known = [value for value in errors if value is not None]
    if known:
        known = np.array(known)
        print(f"MODEL cn0 {args.cn0:.0f} dB-Hz over {len(known)} seeds: error {known.mean():+.2f} dB "
              f"mean, {known.std():.2f} dB spread, {np.mean(np.abs(known) > 1.0):.2f} of the "
              f"seeds beyond 1 dB, {len(errors) - len(known)} without code lock")


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--log", help="run log to take the truth and the starts from")
    parser.add_argument("--gains", default=L2_DEFAULT, help="L2 gains as name:value:shift")
    parser.add_argument("--l1-code", default="D1:512:10,D2:256:14",
                        help="L1 code gains of both sets as name:value:shift")
    parser.add_argument("--l1-track-code", default="",
                        help="L1 code gains of the tracking set alone, over --l1-code")
    parser.add_argument("--l2-track", default="",
                        help="L2 gains of the tracking set alone, over --gains")
    parser.add_argument("--edge-bias", action="store_true",
                        help="code error against the sub-sample phase of the chip edges, and the "
                        "tracking code loop's worst error at each of --dopplers")
    parser.add_argument("--edge-band", type=int, default=1, choices=(1, 2))
    parser.add_argument("--noise-sigma", type=float, default=0.0,
                        help="with --edge-bias, Gaussian noise in levels, amplitude from --cn0")
    parser.add_argument("--dopplers", default="0,50,100,150,200,300,405,700,1032,2257,4000")
    parser.add_argument("--doppler", type=float, default=0.0)
    parser.add_argument("--rate", type=float, default=5.0)
    parser.add_argument("--iono", type=float, default=0.2)
    parser.add_argument("--iono-rate", type=float, default=0.01)
    parser.add_argument("--l1-early", type=float, default=0.5, help="L1 arm spacing e1 in chip")
    parser.add_argument("--l2-early", type=float, default=0.5, help="CM arm spacing e1 in chip")
    parser.add_argument("--l1-phase", type=float, default=0.0)
    parser.add_argument("--l2-phase", type=float, default=0.25)
    parser.add_argument("--settle-dumps", type=int, default=20)
    parser.add_argument("--measure-dumps", type=int, default=10)
    parser.add_argument("--cn0-window", type=int, default=4)
    parser.add_argument("--pll-on", type=int, default=8)
    parser.add_argument("--no-cross", dest="cross", action="store_false",
                        help="ideal triangle on the CM slot, no CL chips beside the CM chips")
    parser.add_argument("--sampled", action="store_true",
                        help="early and late arms summed over the samples with the code dither")
    parser.add_argument("--quantized", action="store_true",
                        help="with --sampled, L1 samples at the generator's 4-bit levels")
    parser.add_argument("--quantized-l2", action="store_true",
                        help="with --sampled, L2 samples at the generator's 4-bit levels")
    parser.add_argument("--trace", action="store_true", help="print every epoch and L2 dump")
    parser.add_argument("--pull-in", action="store_true",
                        help="aided CM pull-in from --phases carrier phases and --offsets")
    parser.add_argument("--pull-gains", default="",
                        help="L2 gains of the pull-in set where they differ from --gains")
    parser.add_argument("--cl", action="store_true",
                        help="with --pull-in, a CL channel with four-quadrant PLL and FLL")
    parser.add_argument("--phases", type=int, default=8)
    parser.add_argument("--offsets", default="1.0,-2.5", help="carrier errors at install, Hz")
    parser.add_argument("--dumps", type=int, default=16)
    parser.add_argument("--pli-shift", type=int, default=3)
    parser.add_argument("--pli-fraction", type=int, default=205)
    parser.add_argument("--cn0", type=float, default=50.0)
    parser.add_argument("--seeds", type=int, default=0,
                        help="with --pull-in, noisy runs per case at --cn0, worst reported")
    parser.add_argument("--pli-hold", action="store_true",
                        help="time in LockPll of a locked carrier for --hold-shifts")
    parser.add_argument("--pll-off", type=int, default=10)
    parser.add_argument("--hold-shifts", default="3,1")
    parser.add_argument("--hold-cn0", default="25,30,35,38,40,45")
    parser.add_argument("--hold-dumps", type=int, default=100000)
    parser.add_argument("--cn0-run", action="store_true",
                        help="C/N0 of a C/A channel as the cn0 runs measure it, over --seeds")
    parser.add_argument("--carrier-error", type=float, default=30.0, help="C/A start error, Hz")
    parser.add_argument("--code-error", type=float, default=0.1, help="C/A start error, chip")
    parser.add_argument("--windows", type=int, default=4)
    parser.add_argument("--prn", type=int, default=11)
    parser.add_argument("--code-on", type=float, default=30.0)
    parser.add_argument("--code-off", type=float, default=27.0)
    parser.add_argument("--l1-pull", default="",
                        help="L1 pull-in gains where they differ from set 0, as name:value:shift")
    args = parser.parse_args()
    if args.pli_hold:
        pli_hold(args)
        return
    if args.pull_in:
        pull_in(args)
        return
    if args.cn0_run:
        cn0_runs(args)
        return
    if args.edge_bias:
        edge_bias(args)
        return

    params = {"doppler": args.doppler, "rate": args.rate, "l1_code": 0.0, "l2_code": 0.0,
              "offset": 0, "cm_reset": 1, "cl_reset": 2, "l1_block": 8, "l1_carrier_hz": 5.0,
              "l1_code_error": 0.05, "l2_block": 8 + 64 * 300, "l2_carrier_hz": 0.0,
              "l2_code_error": 0.05, "first_epoch": 3143, "prn": 1}
    if args.log:
        params.update(parse_log(args.log))
    params.update(iono=args.iono, iono_rate=args.iono_rate)
    l2_sets = parse_gains(args.gains)

    epochs, l2_dumps, first, last = run(params, l2_sets, args)
    if args.trace:
        for row in epochs:
            for band in (0, 1):
                print(f"epoch {row[0]} band {band + 1}: carrier {row[1 + 3 * band]:.6f} cycle, "
                      f"code {row[2 + 3 * band]:.6f} chip" + (" (window)" if row[0] >= first
                                                              else ""))
        for block, phase, tau, code_error, period_index in l2_dumps:
            print(f"L2 dump block {block}: phase {phase:.6f} cycle, code {tau:.6f} chip, "
                  f"discriminator {code_error:.6f} chip, CL period {period_index}")
    before = after = None
    if args.cross:
        before, after = cl_cross_sums(params["cm_reset"], params["cl_reset"])
    for line in steady_state(params, l2_sets, args, before, after):
        print(line)
    results, change, residual_rms, residual_worst = judge(epochs, first, last, params)
    for band, name in ((0, "l1"), (1, "l2")):
        carrier_rms, carrier_worst, code_rms, code_worst = results[band]
        print(f"MODEL tec_{name}_carrier_rms {carrier_rms:.6f} cycle worst {carrier_worst:.6f}")
        print(f"MODEL tec_{name}_code_rms {code_rms:.6f} chip worst {code_worst:.6f}")
    print(f"MODEL divergence change {change:.5f} chip, residual {residual_rms:.6f} chip rms "
          f"worst {residual_worst:.6f}")


if __name__ == "__main__":
    main()
