#!/usr/bin/env python3
# =============================================================================
# check_model.py
# NumPy cross-check of the sequencer model's soft path
# =============================================================================

import argparse
import subprocess
import sys

import numpy as np

INT16_MIN = -32768
INT16_MAX = 32767
CHANNEL_MAX = 15
SOFT_READS = 7
CELLS = 64


# -----------------------------------------------------------------------------
# Reference in NumPy
# -----------------------------------------------------------------------------
def negate(values):
    values = np.asarray(values, np.int64)
    return np.minimum(-values, INT16_MAX)


def scale(values, shift):
    exact = np.asarray(values, np.float64) / float(2**shift)
    rounded = np.sign(exact) * np.floor(np.abs(exact) + 0.5)
    return np.clip(rounded, -CHANNEL_MAX, CHANNEL_MAX).astype(np.int64)


def table_reference(shift, table):
    table = np.asarray(table, np.int64)
    by_delta = np.array([
        negate(table[4]), negate(table[5]), negate(table[6]),
        min(table[0], negate(table[7])),
        table[1], table[2], table[3],
    ], np.int64)
    return scale(by_delta, shift)


def soft_reference(shift, table, words):
    # Without noise the count only moves away from zero, so a cell is noisy
    # exactly when it differs from the centre on both sides.
    scaled = table_reference(shift, table)
    bits = (np.asarray(words, np.uint64)[:, None] >> np.arange(CELLS, dtype=np.uint64)) & 1
    bits = bits.astype(np.int64)
    centre = bits[3]
    differs = bits != centre[None, :]
    below = differs[0:3].sum(axis=0)
    above = differs[4:7].sum(axis=0)
    noisy = (below > 0) & (above > 0)
    delta = below - above
    value = scaled[delta + 3]
    channel = np.where(centre == 0, value, -value)
    return np.where(noisy, 0, channel)


def offset_reference(low, high, tracked, retry, step):
    total = tracked + retry
    hard = int(np.clip(total, low, high))
    shifts = (np.arange(SOFT_READS) - 3) * step
    if high - low >= 6 * step:
        centre = int(np.clip(total, low + 3 * step, high - 3 * step))
        soft = centre + shifts
    else:
        soft = np.clip(total + shifts, low, high)
    return [hard, *[int(value) for value in soft]]


# -----------------------------------------------------------------------------
# Cases
# -----------------------------------------------------------------------------
def random_table(rng):
    kind = rng.integers(0, 4)
    if kind == 0:
        return rng.integers(INT16_MIN, INT16_MAX + 1, 8)
    if kind == 1:
        return rng.choice([INT16_MIN, INT16_MIN + 1, -1, 0, 1, INT16_MAX - 1, INT16_MAX], 8)
    if kind == 2:
        return rng.integers(-600, 601, 8)
    edges = np.array([-15, -8, -7, -1, 0, 1, 7, 8, 15]) * 2**int(rng.integers(0, 8))
    return rng.choice(np.append(edges, [INT16_MIN, INT16_MAX]), 8)


def random_word(rng):
    return int(rng.integers(0, 2**64, dtype=np.uint64))


def random_reads(rng):
    kind = rng.integers(0, 3)
    if kind == 0:
        return [random_word(rng) for _ in range(SOFT_READS)]

    # Cells with a threshold among the seven reads, some with flips
    thresholds = rng.integers(0, SOFT_READS + 1, CELLS)
    words = []
    for index in range(SOFT_READS):
        bits = (index < thresholds).astype(np.uint64)
        if kind == 2:
            bits ^= (rng.random(CELLS) < 0.1).astype(np.uint64)
        words.append(int((bits << np.arange(CELLS, dtype=np.uint64)).sum(dtype=np.uint64)))
    return words


def random_offset(rng):
    low, high = sorted(int(value) for value in rng.integers(-128, 128, 2))
    if rng.integers(0, 4) == 0:
        low, high = -128, 127
    step = int(rng.choice([1, 2, 5, int(rng.integers(1, 256))]))
    tracked = int(rng.choice([-128, 127, int(rng.integers(-128, 128))]))
    retry = int(rng.choice([-128, 127, int(rng.integers(-128, 128))]))
    return low, high, tracked, retry, step


def build_cases(seed, count):
    rng = np.random.default_rng(seed)
    cases = []
    for _ in range(count):
        cases.append(("table", int(rng.integers(0, 16)), random_table(rng).tolist()))
    for _ in range(count):
        cases.append(("soft", int(rng.integers(0, 16)), random_table(rng).tolist(),
                      random_reads(rng)))
    for _ in range(count):
        cases.append(("offset", *random_offset(rng)))

    # Every table entry at both 16-bit limits, at every scale
    for shift in range(16):
        for value in (INT16_MIN, INT16_MAX):
            cases.append(("table", shift, [value] * 8))
            cases.append(("soft", shift, [value] * 8, random_reads(rng)))

    # Centres at and beyond each limit, ranges just narrower than six steps
    for step in (1, 3, 6, 21):
        for low, high in ((-64, 63), (-128, 127), (0, 6 * step), (0, 6 * step - 1)):
            for total in (low - 10, low, low + 3 * step, high - 3 * step, high, high + 10):
                tracked = max(-128, min(127, total))
                cases.append(("offset", low, high, tracked, total - tracked, step))
    return cases


# -----------------------------------------------------------------------------
# Comparison
# -----------------------------------------------------------------------------
def case_line(case):
    kind = case[0]
    if kind == "table":
        return " ".join(str(value) for value in ["table", case[1], *case[2]])
    if kind == "soft":
        return " ".join(str(value) for value in ["soft", case[1], *case[2], *case[3]])
    return " ".join(str(value) for value in case)


def reference(case):
    kind = case[0]
    if kind == "table":
        return table_reference(case[1], case[2]).tolist()
    if kind == "soft":
        return soft_reference(case[1], case[2], case[3]).tolist()
    return offset_reference(*case[1:])


def main():
    parser = argparse.ArgumentParser(description="Cross-check the sequencer model with NumPy")
    parser.add_argument("--model", required=True, help="model self-test binary")
    parser.add_argument("--seed", type=int, default=31)
    parser.add_argument("--cases", type=int, default=3000)
    arguments = parser.parse_args()

    cases = build_cases(arguments.seed, arguments.cases)
    text = "\n".join(case_line(case) for case in cases) + "\n"
    try:
        run = subprocess.run([arguments.model, "--vectors"], input=text, capture_output=True,
                             text=True, timeout=300, check=False)
    except (OSError, subprocess.TimeoutExpired) as error:
        print(f"check-rrs-model: model did not run: {error}")
        return 1
    if run.returncode != 0:
        print(f"check-rrs-model: model exited with {run.returncode}")
        print(run.stderr)
        return 1

    lines = run.stdout.splitlines()
    if len(lines) != len(cases):
        print(f"check-rrs-model: {len(lines)} result lines for {len(cases)} cases")
        return 1

    errors = []
    for number, (case, line) in enumerate(zip(cases, lines)):
        try:
            observed = [int(value) for value in line.split()]
        except ValueError as error:
            errors.append(f"case {number}: output does not parse: {error}")
            continue
        expected = reference(case)
        if observed != expected:
            errors.append(f"case {number} ({case_line(case)}): model {observed}, "
                          f"NumPy {expected}")
    for error in errors[:20]:
        print(error)
    if errors:
        print(f"check-rrs-model: {len(errors)} differences in {len(cases)} cases")
        return 1

    print(f"check-rrs-model: {len(cases)} cases agree with NumPy")
    return 0


if __name__ == "__main__":
    sys.exit(main())
