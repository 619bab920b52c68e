#!/usr/bin/env python3
"""Double-precision model of the L1 and aided CM loops of the dual-frequency runs."""

import argparse
import math

import numpy as np

SAMPLE_RATE = 16.368e6
BLOCK = 256
L1_CYCLES_PER_CHIP = 1540.0
L2_CYCLES_PER_CHIP = 1200.0
BLOCKS_PER_MS = 64
EPOCH_SAMPLES = 163680


def gain(register):
    """Per-dump gain of one coefficient in rate units per unit of error."""
    value, shift = register
    return value * 2.0 ** (-16 - shift)


class Loop:
    def __init__(self, gains, dump_ms, early, cycles_per_chip):
        self.c1 = gain(gains["C1"])
        self.c2 = gain(gains["C2"])
        self.c3 = gain(gains["C3"])
        # the code error register counts 2^-15 of the normalized ratio, not 2^-16 cycle
        self.d1 = gain(gains["D1"]) * 0.5 / (1.0 - early)
        self.d2 = gain(gains["D2"]) * 0.5 / (1.0 - early)
        self.dump_ms = dump_ms
        self.cycles_per_chip = cycles_per_chip
        self.accel = 0.0
        self.freq = 0.0
        self.code_int = 0.0

    def update(self, phase_error, code_error, aid_doppler):
        n = self.dump_ms
        self.accel += self.c3 * n * phase_error
        self.freq += self.c2 * n * phase_error + n * self.accel
        carrier = self.freq + self.c1 * phase_error
        self.code_int += self.d2 * n * code_error
        code = (carrier + aid_doppler) / self.cycles_per_chip + self.code_int \
            + self.d1 * code_error
        return carrier, code


def costas(error):
    return error - 0.5 * math.floor(error / 0.5 + 0.5)


def run(args, l2_gains):
    rng = np.random.default_rng(args.seed)
    doppler = rng.uniform(-3000.0, 3000.0)
    rate = args.rate if rng.uniform() < 0.5 else -args.rate
    iono1 = args.iono
    iono1_rate = args.iono_rate
    iono2 = iono1 * (77.0 / 60.0) ** 2
    iono2_rate = iono1_rate * (77.0 / 60.0) ** 2

    # truth in cycles and chips at sample s, nominal IF and chip rate removed
    def truth(sample, band):
        t = sample / SAMPLE_RATE
        scale = 1.0 if band == 1 else 60.0 / 77.0
        cycles = L1_CYCLES_PER_CHIP if band == 1 else L2_CYCLES_PER_CHIP
        iono = (iono1 + iono1_rate * t) if band == 1 else (iono2 + iono2_rate * t)
        motion = scale * (doppler * t + 0.5 * rate * t * t)
        return motion + iono * cycles, motion / cycles - iono

    def true_frequency(sample, band):
        t = sample / SAMPLE_RATE
        scale = 1.0 if band == 1 else 60.0 / 77.0
        cycles = L1_CYCLES_PER_CHIP if band == 1 else L2_CYCLES_PER_CHIP
        iono_rate = iono1_rate if band == 1 else iono2_rate
        return (scale * (doppler + rate * t) + iono_rate * cycles) / SAMPLE_RATE

    # l1 starts settled in its tracking set with small errors
    l1 = Loop(L1_GAINS, 1, args.early, L1_CYCLES_PER_CHIP)
    start1 = 0
    carrier1, code1 = truth(start1, 1)
    carrier1 += args.l1_phase
    code1 += args.l1_code
    l1.freq = true_frequency(start1, 1)
    carrier_rate1 = l1.freq
    code_rate1 = carrier_rate1 / L1_CYCLES_PER_CHIP

    start2 = args.l2_start_ms * BLOCKS_PER_MS * BLOCK
    l2 = Loop(l2_gains, 20, args.early, L2_CYCLES_PER_CHIP)
    carrier2 = code2 = carrier_rate2 = code_rate2 = 0.0
    l2_on = False

    dump_blocks1 = BLOCKS_PER_MS
    dump_blocks2 = 20 * BLOCKS_PER_MS
    sum1 = np.zeros(2)
    sum2 = np.zeros(2)
    count1 = count2 = 0
    pending1 = pending2 = None
    first = start2 + args.settle_dumps * dump_blocks2 * BLOCK
    last = first + args.measure_dumps * dump_blocks2 * BLOCK
    carrier_dev = [[], []]
    code_dev = [[], []]
    divergence = []
    injected = []
    total_blocks = last // BLOCK + 2
    next_epoch = first + (-first) % EPOCH_SAMPLES

    for block in range(total_blocks):
        sample = block * BLOCK
        if pending1 is not None and pending1[0] == block:
            carrier_rate1, code_rate1 = pending1[1], pending1[2]
            pending1 = None
        if pending2 is not None and pending2[0] == block:
            carrier_rate2, code_rate2 = pending2[1], pending2[2]
            pending2 = None
        if not l2_on and sample == start2:
            l2_on = True
            carrier2, code2 = truth(sample, 2)
            carrier2 += args.l2_phase
            code2 += args.l2_code
            l2.freq = true_frequency(sample, 2) - 60.0 / 77.0 * carrier_rate1
            carrier_rate2 = l2.freq
            code_rate2 = (carrier_rate2 + 60.0 / 77.0 * carrier_rate1) / L2_CYCLES_PER_CHIP

        # epoch latches at the first sample of the block that holds them
        while next_epoch < sample + BLOCK and next_epoch < last:
            offset = next_epoch - sample
            values = []
            for band in (1, 2):
                if band == 1:
                    rep_carrier = carrier1 + carrier_rate1 * offset
                    rep_code = code1 + code_rate1 * offset
                else:
                    aid = 60.0 / 77.0 * carrier_rate1
                    rep_carrier = carrier2 + (carrier_rate2 + aid) * offset
                    rep_code = code2 + code_rate2 * offset
                true_carrier, true_code = truth(next_epoch, band)
                carrier_dev[band - 1].append(rep_carrier - true_carrier)
                code_dev[band - 1].append(rep_code - true_code)
                cycles = L1_CYCLES_PER_CHIP if band == 1 else L2_CYCLES_PER_CHIP
                values.append(rep_code - rep_carrier / cycles)
            t = next_epoch / SAMPLE_RATE
            divergence.append(values[0] - values[1])
            injected.append(2.0 * ((iono2 + iono2_rate * t) - (iono1 + iono1_rate * t)))
            next_epoch += EPOCH_SAMPLES

        # block errors at the block centre, then advance the replicas
        centre = sample + BLOCK / 2
        true_carrier, true_code = truth(centre, 1)
        sum1 += (true_carrier - (carrier1 + carrier_rate1 * BLOCK / 2),
                 true_code - (code1 + code_rate1 * BLOCK / 2))
        count1 += 1
        carrier1 += carrier_rate1 * BLOCK
        code1 += code_rate1 * BLOCK
        if l2_on:
            aid = 60.0 / 77.0 * carrier_rate1
            true_carrier, true_code = truth(centre, 2)
            sum2 += (true_carrier - (carrier2 + (carrier_rate2 + aid) * BLOCK / 2),
                     true_code - (code2 + code_rate2 * BLOCK / 2))
            count2 += 1
            carrier2 += (carrier_rate2 + aid) * BLOCK
            code2 += code_rate2 * BLOCK

        # dumps at the end of the block, effective one block later
        if count1 == dump_blocks1:
            phase = costas(sum1[0] / count1)
            code_error = sum1[1] / count1
            rate, code = l1.update(phase, code_error, 0.0)
            pending1 = (block + 2, rate, code)
            sum1[:] = 0.0
            count1 = 0
        if l2_on and count2 == dump_blocks2:
            phase = costas(sum2[0] / count2)
            code_error = sum2[1] / count2
            aid = 60.0 / 77.0 * (pending1[1] if pending1 else carrier_rate1)
            rate, code = l2.update(phase, code_error, aid)
            pending2 = (block + 2, rate, code)
            sum2[:] = 0.0
            count2 = 0

    results = {}
    for band in (0, 1):
        deviation = np.array(carrier_dev[band])
        deviation = deviation - np.mean(deviation)
        code = np.array(code_dev[band])
        results[band] = (np.sqrt(np.mean(deviation ** 2)), np.max(np.abs(deviation)),
                         np.sqrt(np.mean(code ** 2)), np.max(np.abs(code)))
    residual = np.array(divergence) - np.array(injected)
    residual -= residual[0]
    change = injected[-1] - injected[0]
    return results, change, np.sqrt(np.mean(residual ** 2)), np.max(np.abs(residual))


L1_GAINS = {"C1": (492, 10), "C2": (315, 14), "C3": (268, 20), "D1": (512, 10), "D2": (256, 14)}


def parse_gains(text):
    gains = {}
    for item in text.split(","):
        name, value, shift = item.split(":")
        gains[name] = (int(value), int(shift))
    return gains


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--gains", default="C1:492:13,C2:315:20,C3:0:0,D1:410:13,D2:168:20",
                        help="L2 gains as name:value:shift")
    parser.add_argument("--seed", type=int, default=16)
    parser.add_argument("--rate", type=float, default=5.0)
    parser.add_argument("--iono", type=float, default=0.2)
    parser.add_argument("--iono-rate", type=float, default=0.01)
    parser.add_argument("--early", type=float, default=0.5)
    parser.add_argument("--l1-phase", type=float, default=0.0)
    parser.add_argument("--l1-code", type=float, default=0.0)
    parser.add_argument("--l2-start-ms", type=int, default=300)
    parser.add_argument("--l2-phase", type=float, default=0.25)
    parser.add_argument("--l2-code", type=float, default=0.05)
    parser.add_argument("--settle-dumps", type=int, default=20)
    parser.add_argument("--measure-dumps", type=int, default=4)
    args = parser.parse_args()

    results, change, residual_rms, residual_worst = run(args, parse_gains(args.gains))
    for band, name in ((0, "L1"), (1, "L2")):
        carrier_rms, carrier_worst, code_rms, code_worst = results[band]
        print(f"{name} carrier {carrier_rms:.6f} cycle rms {carrier_worst:.6f} worst, "
              f"code {code_rms:.6f} chip rms {code_worst:.6f} worst")
    print(f"divergence change {change:.6f} chip, residual {residual_rms:.6f} chip rms "
          f"{residual_worst:.6f} worst")


if __name__ == "__main__":
    main()
