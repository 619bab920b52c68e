#!/usr/bin/env python3
"""Bit-accurate NumPy implementation of the FFT engine's arithmetic, its error budget and variants."""

import argparse
import dataclasses
import pathlib

import numpy as np

POINTS = 2048
STAGES = 11
PRODUCT_SHIFT = 15
LEVELS_DB = (0, -12, -24)
ALL_ONES = (1 << STAGES) - 1
RESET_FWD = 0b01010101011
RESET_INV = 0b11110101010
CASE_DIR = pathlib.Path(__file__).resolve().parents[2] / "tests" / "cases"
EVEN_STAGES = (2, 4, 6, 8, 10)


@dataclasses.dataclass(frozen=True)
class Arithmetic:
    bfly_even: bool = False
    product_even: bool = False
    twiddle_scale: int = 32767
    guard: bool = False
    tail: bool = False
    inner: bool = False
    exact: bool = False

    def fraction(self, stage):
        """Fraction bits that a stage passes to the next one."""
        if self.tail and stage == STAGES - 1:
            return 2
        if self.guard and stage % 2 == 1 and stage < STAGES:
            return 1
        return 0

    def inside(self, stage):
        """Fraction bits that an even stage keeps from its butterflies into its products."""
        if self.inner and stage in EVEN_STAGES[:-1]:
            return 2
        return self.fraction(stage)


HALF_UP = Arithmetic()
GUARD_EVEN_NEAREST = Arithmetic(guard=True, bfly_even=True, product_even=True, twiddle_scale=32768)
TAIL = dataclasses.replace(GUARD_EVEN_NEAREST, tail=True)
SPECIFIED = dataclasses.replace(TAIL, inner=True)
VARIANTS = {
    "half up": HALF_UP,
    "even rounding": Arithmetic(bfly_even=True, product_even=True),
    "nearest twiddles": Arithmetic(twiddle_scale=32768),
    "guard bit": Arithmetic(guard=True),
    "guard bit, even rounding": Arithmetic(guard=True, bfly_even=True, product_even=True),
    "guard bit, even rounding, nearest twiddles": GUARD_EVEN_NEAREST,
    "all, two fraction bits into stage 11": TAIL,
    "all, two fraction bits into stage 11 and the products": SPECIFIED,
}


def bitrev(index, bits=STAGES):
    result = np.zeros_like(index)
    for b in range(bits):
        result |= ((index >> b) & 1) << (bits - 1 - b)
    return result


def twiddle_plan():
    """Per stage 1 to 10: 0 keep, 1 rotate by -j, 2 multiply, and the angle on the 2048 circle."""
    n = np.arange(POINTS)
    plan = {}
    for s in range(1, STAGES):
        block = POINTS >> (2 * ((s - 1) // 2))
        offset = n % block
        k1 = (offset // (block // 2)) % 2
        k2 = (offset // (block // 4)) % 2
        n3 = offset % (block // 4)
        action = np.zeros(POINTS, dtype=int)
        angle = np.zeros(POINTS, dtype=int)
        if s % 2 == 1:
            action[(k1 == 1) & (k2 == 1)] = 1
        else:
            e = n3 * (k1 + 2 * k2)
            action[e == block // 4] = 1
            general = (e != 0) & (e != block // 4)
            action[general] = 2
            angle[general] = e[general] * (POINTS // block)
        plan[s] = (action, angle)
    return plan


PLAN = twiddle_plan()


def twiddles(scale, quantized):
    angles = 2.0 * np.pi * np.arange(POINTS) / POINTS
    cos = scale * np.cos(angles)
    sin = scale * np.sin(angles)
    if not quantized:
        return 32768.0 * np.cos(angles), 32768.0 * np.sin(angles)
    return np.clip(np.floor(cos + 0.5), -32767, 32767), np.clip(np.floor(sin + 0.5), -32767, 32767)


def clrsb16(values):
    magnitude = np.where(values < 0, -values - 1, values)
    length = np.zeros_like(values)
    for b in range(16):
        length = np.where(magnitude >= (1 << b), b + 1, length)
    return 15 - length


class Result:
    def __init__(self, re, im, exponent, saturated):
        self.re = re
        self.im = im
        self.exponent = exponent
        self.saturated = saturated


def transform(frames, inverse, schedules, arith=SPECIFIED, record=None, begin=None):
    """frames: complex array (F, 2048), inverse and schedules per frame.

    With record, a list, every rounding and the twiddle quantization append what they add as
    (source, stage, error re, error im). begin = (stage, twiddled) starts an exact pass on data
    that already stands after stage's butterflies, or after its twiddles too.
    """
    frames = np.atleast_2d(frames)
    count = frames.shape[0]
    inverse = np.broadcast_to(np.asarray(inverse, dtype=bool), (count,))
    schedules = np.broadcast_to(np.asarray(schedules, dtype=np.int64), (count,))
    sign = np.where(inverse, 1.0, -1.0)[:, None]
    saturated = np.zeros(count, dtype=bool)
    high = 32767.0
    low = -32768.0

    def clip(values, top):
        nonlocal saturated
        if arith.exact:
            return values
        saturated |= ((values > top) | (values < low)).any(axis=1)
        return np.clip(values, low, top)

    def rnd(values, shift, fraction, even):
        scaled = values * 2.0 ** (fraction - shift)
        if arith.exact:
            return scaled / 2.0 ** fraction
        return (np.round(scaled) if even else np.floor(scaled + 0.5)) / 2.0 ** fraction

    def note(source, stage, exact_re, exact_im, got_re, got_im):
        if record is not None:
            record.append((source, stage, got_re - exact_re, got_im - exact_im))

    # normalization
    if begin is None:
        re = frames.real.astype(np.int64)
        im = frames.imag.astype(np.int64)
        norm = np.minimum(clrsb16(re).min(axis=1), clrsb16(im).min(axis=1))
        re = (re << norm[:, None]).astype(float)
        im = (im << norm[:, None]).astype(float)
    else:
        re = frames.real.astype(float)
        im = frames.imag.astype(float)
        norm = np.zeros(count, dtype=np.int64)

    shifts = np.zeros(count, dtype=np.int64)
    for s in range(1, STAGES + 1):
        half = POINTS >> s
        k = ((schedules >> (s - 1)) & 1)[:, None, None]
        shifts += k[:, 0, 0]
        if begin is not None and s < begin[0]:
            continue

        # the first butterfly of a radix-2^2 element keeps one fraction bit, stage 10 two
        fraction = arith.fraction(s)
        inside = arith.inside(s)
        top = high + 1.0 - 2.0 ** -fraction if fraction else high
        top_inside = high + 1.0 - 2.0 ** -inside if inside else high
        if begin is None or s > begin[0]:
            view_re = re.reshape(count, -1, 2, half)
            view_im = im.reshape(count, -1, 2, half)
            pairs_re = np.empty_like(view_re)
            pairs_im = np.empty_like(view_im)
            pairs_re[:, :, 0] = view_re[:, :, 0] + view_re[:, :, 1]
            pairs_re[:, :, 1] = view_re[:, :, 0] - view_re[:, :, 1]
            pairs_im[:, :, 0] = view_im[:, :, 0] + view_im[:, :, 1]
            pairs_im[:, :, 1] = view_im[:, :, 0] - view_im[:, :, 1]
            exact_re = pairs_re.reshape(count, POINTS) / (2.0 ** k[:, :, 0])
            exact_im = pairs_im.reshape(count, POINTS) / (2.0 ** k[:, :, 0])
            shift = k[:, :, 0]
            re = clip(rnd(pairs_re.reshape(count, POINTS), shift, inside, arith.bfly_even),
                      top_inside)
            im = clip(rnd(pairs_im.reshape(count, POINTS), shift, inside, arith.bfly_even),
                      top_inside)
            # elements that meet no general twiddle drop the inner fraction bits here
            if inside != fraction:
                keep = PLAN[s][0] != 2
                re[:, keep] = clip(rnd(re[:, keep], 0, fraction, arith.bfly_even), top)
                im[:, keep] = clip(rnd(im[:, keep], 0, fraction, arith.bfly_even), top)
            note("butterfly", s, exact_re, exact_im, re, im)
        if s == STAGES:
            break
        if begin is not None and s == begin[0] and begin[1]:
            continue

        # -j forward, +j inverse, then the general twiddles
        action, angle = PLAN[s]
        rotate = action == 1
        if rotate.any():
            old_re = re[:, rotate]
            old_im = im[:, rotate]
            re[:, rotate] = clip(np.where(inverse[:, None], -old_im, old_im), top)
            im[:, rotate] = clip(np.where(inverse[:, None], old_re, -old_re), top)
        multiply = action == 2
        if multiply.any():
            cos, sin = twiddles(arith.twiddle_scale, not arith.exact)
            ideal_cos, ideal_sin = twiddles(arith.twiddle_scale, False)
            wr = cos[angle[multiply]][None, :]
            wi = sign * sin[angle[multiply]][None, :]
            ar = re[:, multiply]
            ai = im[:, multiply]
            full_re = ar * wr - ai * wi
            full_im = ar * wi + ai * wr
            if record is not None:
                ideal_wr = ideal_cos[angle[multiply]][None, :]
                ideal_wi = sign * ideal_sin[angle[multiply]][None, :]
                error_re = np.zeros((count, POINTS))
                error_im = np.zeros((count, POINTS))
                error_re[:, multiply] = (full_re - (ar * ideal_wr - ai * ideal_wi)) / 2.0 ** 15
                error_im[:, multiply] = (full_im - (ar * ideal_wi + ai * ideal_wr)) / 2.0 ** 15
                record.append(("twiddle", s, error_re, error_im))
            exact_re = re.copy()
            exact_im = im.copy()
            exact_re[:, multiply] = full_re / 2.0 ** PRODUCT_SHIFT
            exact_im[:, multiply] = full_im / 2.0 ** PRODUCT_SHIFT
            re[:, multiply] = clip(rnd(full_re, PRODUCT_SHIFT, fraction, arith.product_even), top)
            im[:, multiply] = clip(rnd(full_im, PRODUCT_SHIFT, fraction, arith.product_even), top)
            note("product", s, exact_re, exact_im, re, im)

    order = bitrev(np.arange(POINTS))
    return Result(re[:, order], im[:, order], shifts - norm, saturated)


def read_cases(path):
    """Frames of a case file as (level, input, reference spectrum)."""
    cases = []
    words = []
    spectrum = []
    level = None
    for line in path.read_text(encoding="ascii").splitlines():
        if line.startswith("//") or not line.strip():
            continue
        if line.startswith("frame"):
            if level is not None:
                cases.append((level, words, spectrum))
            level = int(line.split()[1])
            words = []
            spectrum = []
            continue
        word, y_re, y_im = line.split()
        words.append(int(word, 16))
        spectrum.append(complex(float(y_re), float(y_im)))
    if level is not None:
        cases.append((level, words, spectrum))
    result = []
    for level, words, spectrum in cases:
        words = np.array(words, dtype=np.int64)
        re = ((words >> 16) & 0xFFFF).astype(np.int16).astype(np.int64)
        im = (words & 0xFFFF).astype(np.int16).astype(np.int64)
        result.append((level, re + 1j * im, np.array(spectrum)))
    return result


def load_class(name, inverse):
    path = CASE_DIR / f"fft_{name}_{'inv' if inverse else 'fwd'}.txt"
    cases = read_cases(path)
    levels = np.array([c[0] for c in cases])
    frames = np.array([c[1] for c in cases])
    reference = np.array([c[2] for c in cases])
    return levels, frames, reference


def evm_by_level(result, levels, reference):
    scale = 2.0 ** result.exponent[:, None]
    error = np.abs(scale * (result.re + 1j * result.im) - reference) ** 2
    power = np.abs(reference) ** 2
    evm = {}
    for level in LEVELS_DB:
        pick = levels == level
        evm[level] = 10 * np.log10(error[pick].sum() / power[pick].sum())
    return evm


def classes():
    """Class, direction and schedule as the bench's evm runs use them."""
    return [
        ("noise", False, RESET_FWD), ("noise", True, RESET_FWD),
        ("snap", False, RESET_FWD), ("snap", True, RESET_INV),
        ("product", True, RESET_INV),
        ("tone_on", False, ALL_ONES), ("tone_on", True, ALL_ONES),
        ("tone_off", False, ALL_ONES), ("tone_off", True, ALL_ONES),
    ]


def check_dump(path, arith=SPECIFIED):
    """Compare with the frames that tb_fft +dump=path wrote."""
    mismatches = 0
    frames = 0
    blocks = path.read_text(encoding="ascii").split("frame ")[1:]
    for block in blocks:
        lines = block.split("\n")
        fields = lines[0].split()
        inverse, schedule, exponent, saturated = (int(fields[0]), int(fields[1], 2),
                                                  int(fields[2]), int(fields[3]))
        words = np.array([int(w, 16) for w in lines[1:1 + 2 * POINTS]], dtype=np.int64)
        inputs, outputs = words[:POINTS], words[POINTS:]
        x = (((inputs >> 16) & 0xFFFF).astype(np.int16).astype(np.int64)
             + 1j * (inputs & 0xFFFF).astype(np.int16).astype(np.int64))
        result = transform(x[None, :], inverse, schedule, arith)
        got_re = ((outputs >> 16) & 0xFFFF).astype(np.int16)
        got_im = (outputs & 0xFFFF).astype(np.int16)
        same = (np.array_equal(got_re, result.re[0].astype(np.int16))
                and np.array_equal(got_im, result.im[0].astype(np.int16))
                and exponent == result.exponent[0] and bool(saturated) == result.saturated[0])
        frames += 1
        mismatches += 0 if same else 1
    print(f"{frames} frames compared with {path}, {mismatches} differ")
    return frames > 0 and mismatches == 0


def theory(name, inverse, schedule):
    """Rounding noise per stage and per product stage, white and uniform, in dB of the signal."""
    _, frames, reference = load_class(name, inverse)
    norm = np.minimum(clrsb16(frames.real.astype(np.int64)).min(axis=1),
                      clrsb16(frames.imag.astype(np.int64)).min(axis=1))
    shifts = [(schedule >> (s - 1)) & 1 for s in range(1, STAGES + 1)]
    total = sum(shifts)
    signal = (np.abs(reference) ** 2).sum(axis=1) * 4.0 ** (-(total - norm))
    rows = {}
    for s in range(1, STAGES + 1):
        after = sum(shifts[s:])
        gain = 2.0 ** (STAGES - s) / 4.0 ** after
        # half up by one bit leaves 0 or +1/2 on each component
        per_element = 2 * 0.125 if shifts[s - 1] else 0.0
        rows[("butterfly", s)] = POINTS * per_element * gain / signal
        if s in EVEN_STAGES:
            multiplied = (PLAN[s][0] == 2).mean()
            rows[("product", s)] = POINTS * multiplied * 2 / 12 * gain / signal
    return {key: 10 * np.log10(value.mean()) for key, value in rows.items() if value.mean() > 0}


def budget(name, inverse, schedule, arith=SPECIFIED):
    """Error of every source, carried exactly to the output, in dB of the signal per level.

    The sources add up to the engine's error, so what the sum has beyond the separate energies is
    the part of different sources that adds coherently.
    """
    levels, frames, _ = load_class(name, inverse)
    record = []
    result = transform(frames, inverse, schedule, arith, record=record)
    exact = Arithmetic(exact=True)
    scale = 2.0 ** result.exponent[:, None]
    reference = np.fft.ifft(frames, axis=1) * POINTS if inverse else np.fft.fft(frames, axis=1)
    power = (np.abs(reference) ** 2)
    rows = {}
    total = np.zeros_like(reference)
    for source, stage, error_re, error_im in record:
        carried = transform(error_re + 1j * error_im, inverse, schedule, exact,
                            begin=(stage, source != "butterfly"))
        error = scale * (carried.re + 1j * carried.im)
        total += error
        rows[(source, stage)] = error
    engine = scale * (result.re + 1j * result.im) - reference

    def db(error):
        return {level: 10 * np.log10((np.abs(error[levels == level]) ** 2).sum()
                                     / power[levels == level].sum()) for level in LEVELS_DB}

    table = [(key, db(error)) for key, error in rows.items()]
    for source, plural in (("butterfly", "butterflies"), ("product", "products"),
                           ("twiddle", "twiddles")):
        group = [error for key, error in rows.items() if key[0] == source]
        if group:
            separate = {level: 10 * np.log10(sum(10 ** (db(e)[level] / 10) for e in group))
                        for level in LEVELS_DB}
            table.append(((plural + ", separate", 0), separate))
            table.append(((plural + ", together", 0), db(sum(group))))
    separate = {level: 10 * np.log10(sum(10 ** (db(e)[level] / 10) for e in rows.values()))
                for level in LEVELS_DB}
    table.append((("all, separate", 0), separate))
    table.append((("all, together", 0), db(total)))
    table.append((("engine", 0), db(engine)))
    return table


def print_budget(name, inverse, schedule, arith=SPECIFIED):
    table = budget(name, inverse, schedule, arith)
    predicted = theory(name, inverse, schedule)
    direction = "inverse" if inverse else "forward"
    print(f"budget, class {name}, {direction}, schedule {schedule:011b}")
    print(f"{'source':<24}{'theory':>8}" + "".join(f"{level:>8}" for level in LEVELS_DB))
    for (source, stage), evm in table:
        label = f"{source} {stage}" if stage else source
        expected = predicted.get((source, stage))
        if source in ("butterflies, separate", "products, separate"):
            kind = "butterfly" if source.startswith("butterflies") else "product"
            expected = 10 * np.log10(sum(10 ** (v / 10) for (k, _), v in predicted.items()
                                         if k == kind))
        text = f"{expected:8.2f}" if expected is not None else f"{'':>8}"
        print(f"{label:<24}{text}" + "".join(f"{evm[level]:8.2f}" for level in LEVELS_DB))


def print_variants():
    print(f"{'variant':<26}{'class':<10}{'dir':<5}{'schedule':<13}"
          + "".join(f"{level:>8}" for level in LEVELS_DB) + "   worst  clipped")
    for label, arith in VARIANTS.items():
        for name, inverse, schedule in classes():
            levels, frames, reference = load_class(name, inverse)
            result = transform(frames, inverse, schedule, arith)
            evm = evm_by_level(result, levels, reference)
            worst = max(evm.values())
            print(f"{label:<26}{name:<10}{'inv' if inverse else 'fwd':<5}{schedule:011b}  "
                  + "".join(f"{evm[level]:8.2f}" for level in LEVELS_DB)
                  + f"{worst:8.2f}  {int(result.saturated.sum())}")


def search(names, inverse, arith, keep=4):
    """Every schedule, scored by its worst EVM over the classes and levels, best first."""
    groups = [load_class(name, inverse) for name in names]
    batch = 256
    worst = np.full(1 << STAGES, -np.inf)
    for levels, frames, reference in groups:
        power = (np.abs(reference) ** 2).sum(axis=1)
        for start in range(0, 1 << STAGES, batch):
            schedules = np.arange(start, start + batch)
            result = transform(np.repeat(frames, batch, axis=0), inverse,
                               np.tile(schedules, len(frames)), arith)
            scale = 2.0 ** result.exponent[:, None]
            error = (np.abs(scale * (result.re + 1j * result.im)
                            - np.repeat(reference, batch, axis=0)) ** 2).sum(axis=1)
            error = error.reshape(len(frames), batch)
            for level in LEVELS_DB:
                pick = levels == level
                evm = 10 * np.log10(error[pick].sum(axis=0) / power[pick].sum())
                worst[start:start + batch] = np.maximum(worst[start:start + batch], evm)
    order = np.argsort(worst)
    return [(worst[i], int(i)) for i in order[:keep]]


def spread(label, arith):
    """Off-bin tones of the spread case file, all-ones schedule, worst and mean EVM per level."""
    cases = read_cases(CASE_DIR / "fft_tone_spread.txt")
    levels = np.array([c[0] for c in cases])
    frames = np.array([c[1] for c in cases])
    forward = np.array([c[2] for c in cases])
    for level in LEVELS_DB:
        pick = levels == level
        for inverse in (False, True):
            # the inverse transform is the forward one at bin (2048 - k) mod 2048
            reference = forward[pick]
            if inverse:
                reference = reference[:, (-np.arange(POINTS)) % POINTS]
            result = transform(frames[pick], inverse, ALL_ONES, arith)
            error = np.abs(2.0 ** result.exponent[:, None] * (result.re + 1j * result.im)
                           - reference) ** 2
            evm = 10 * np.log10(error.sum(axis=1) / (np.abs(reference) ** 2).sum(axis=1))
            print(f"{label:<44}{level:>4} dB {'inv' if inverse else 'fwd'}  worst {evm.max():7.2f}"
                  f"  mean {10 * np.log10(np.mean(10 ** (evm / 10))):7.2f}")


def wide(label, arith, tones=1000, seed=77):
    """Random tones over the whole band and within 0.1 bin of a bin, worst EVM per level."""
    rng = np.random.default_rng(seed)
    n = np.arange(POINTS)
    for level in LEVELS_DB:
        for spread_name in ("band", "near bin"):
            if spread_name == "band":
                bins = rng.uniform(1, POINTS - 1, tones)
            else:
                bins = rng.integers(1, POINTS - 1, tones) + rng.uniform(-0.1, 0.1, tones)
            phases = rng.uniform(0, 2 * np.pi, tones)
            x = 29490 * 10 ** (level / 20) * np.exp(2j * np.pi * bins[:, None] * n / POINTS
                                                    + 1j * phases[:, None])
            frames = (np.clip(np.round(x.real), -32768, 32767)
                      + 1j * np.clip(np.round(x.imag), -32768, 32767))
            for inverse in (False, True):
                reference = (np.fft.ifft(frames, axis=1) * POINTS if inverse
                             else np.fft.fft(frames, axis=1))
                result = transform(frames, inverse, ALL_ONES, arith)
                error = np.abs(2.0 ** result.exponent[:, None] * (result.re + 1j * result.im)
                               - reference) ** 2
                evm = 10 * np.log10(error.sum(axis=1) / (np.abs(reference) ** 2).sum(axis=1))
                print(f"{label:<44}{level:>4} dB {spread_name:<9}{'inv' if inverse else 'fwd'}"
                      f"  worst {evm.max():7.2f} at bin {bins[evm.argmax()]:9.4f}"
                      f"  above -60 dB {int((evm > -60).sum())} of {tones},"
                      f" clipped {int(result.saturated.sum())}", flush=True)
    for bin_index in (722.0124, 1870.0325):
        phase_scan(label, arith, bin_index)


def phase_scan(label, arith, bin_index, phases=1024):
    """One tone at 0 dB and evenly spaced phases, forward, worst EVM."""
    n = np.arange(POINTS)
    angles = 2 * np.pi * np.arange(phases) / phases
    x = 29490 * np.exp(2j * np.pi * bin_index * n / POINTS + 1j * angles[:, None])
    frames = np.clip(np.round(x.real), -32768, 32767) + 1j * np.clip(np.round(x.imag), -32768, 32767)
    reference = np.fft.fft(frames, axis=1)
    result = transform(frames, False, ALL_ONES, arith)
    error = np.abs(2.0 ** result.exponent[:, None] * (result.re + 1j * result.im) - reference) ** 2
    evm = 10 * np.log10(error.sum(axis=1) / (np.abs(reference) ** 2).sum(axis=1))
    print(f"{label:<44}   0 dB bin {bin_index:9.4f} fwd, {phases} phases  worst {evm.max():7.2f}"
          f" at phase {angles[evm.argmax()]:.3f}", flush=True)


def main():
    np.seterr(divide="ignore")
    parser = argparse.ArgumentParser()
    parser.add_argument("--check", type=pathlib.Path, action="append", default=[],
                        help="bench dump to compare bit for bit")
    parser.add_argument("--arith", choices=VARIANTS,
                        default="all, two fraction bits into stage 11 and the products",
                        help="arithmetic for --check")
    parser.add_argument("--budget", action="store_true")
    parser.add_argument("--variants", action="store_true")
    parser.add_argument("--search", action="store_true", help="every schedule on each class set")
    parser.add_argument("--spread", action="store_true", help="random off-bin tones")
    parser.add_argument("--wide", action="store_true",
                        help="1000 random tones per level over the band and near a bin")
    args = parser.parse_args()
    ok = True
    for path in args.check:
        ok &= check_dump(path, VARIANTS[args.arith])
    if args.budget:
        for arith in (HALF_UP, SPECIFIED):
            for inverse in (False, True):
                print_budget("tone_off", inverse, ALL_ONES, arith)
                print()
        print_budget("tone_on", False, ALL_ONES)
        print()
        print_budget("tone_tuned", False, ALL_ONES)
        print()
        print_budget("noise", False, RESET_FWD)
        print()
        print_budget("product", True, RESET_INV)
    if args.variants:
        print_variants()
    if args.search:
        for label, arith in (("half up", HALF_UP), ("specified", SPECIFIED)):
            for names, inverse in ((("noise", "snap"), False), (("product",), True),
                                   (("tone_on", "tone_off"), False),
                                   (("tone_on", "tone_off"), True)):
                best = search(names, inverse, arith)
                text = ", ".join(f"{s:011b} {w:.2f}" for w, s in best)
                print(f"{label:<44}{'+'.join(names):<18}{'inv' if inverse else 'fwd':<5}{text}",
                      flush=True)
    if args.spread:
        for label, arith in VARIANTS.items():
            spread(label, arith)
    if args.wide:
        for label, arith in (("all, two fraction bits into stage 11", TAIL),
                             ("all, two fraction bits into stage 11 and the products", SPECIFIED)):
            wide(label, arith)
    raise SystemExit(0 if ok else 1)


if __name__ == "__main__":
    main()
