#!/usr/bin/env python3
# =============================================================================
# check_model.py
# NumPy cross-check of the valley and LLR model
# =============================================================================

import argparse
import subprocess
import sys

import numpy as np

BIN_MAX = 2**32 - 1
LLR_TOLERANCE = 1e-9
LLR_LIMIT_POSITIVE = 32767
LLR_LIMIT_NEGATIVE = -32768
OFFSETS = np.arange(-128, 128)


# -----------------------------------------------------------------------------
# Reference in NumPy
# -----------------------------------------------------------------------------
def reference(case):
    width, soft_step, visited, hist_a, hist_b, above_a, above_b = case
    visited = np.unique(np.asarray(visited, dtype=np.int64))
    count = visited.size
    bins_a = hist_a[visited + 128]
    bins_b = hist_b[visited + 128]
    peak_a = int(np.argmax(bins_a))
    peak_b = int(np.argmax(bins_b))

    # Moving sum with zero padding
    padded = np.concatenate([np.zeros(width, np.int64), bins_a + bins_b, np.zeros(width, np.int64)])
    running = np.concatenate([[0], np.cumsum(padded)])
    moving = running[2 * width + 1:2 * width + 1 + count] - running[:count]

    if count == 1:
        index = 0
    else:
        low = max(min(peak_a, peak_b), 1)
        high = max(max(peak_a, peak_b), 1)
        index = low + int(np.argmin(moving[low:high + 1]))
    valley = int(visited[index])

    soft = np.clip(valley + (np.arange(7) - 3) * soft_step, -128, 127)
    regions = (soft[None, :] < OFFSETS[:, None]).sum(axis=1)
    sum_a = np.zeros(8, np.int64)
    sum_b = np.zeros(8, np.int64)
    np.add.at(sum_a, regions, hist_a)
    np.add.at(sum_b, regions, hist_b)
    sum_a[7] += above_a
    sum_b[7] += above_b

    zero_a = int(np.sum((sum_a == 0) << np.arange(8)))
    zero_b = int(np.sum((sum_b == 0) << np.arange(8)))
    both = (sum_a != 0) & (sum_b != 0)
    with np.errstate(divide="ignore", invalid="ignore"):
        exact = np.where(both, np.log2(sum_a.astype(np.float64) / sum_b.astype(np.float64)), 0.0)
    limit = np.where(sum_b == 0, LLR_LIMIT_POSITIVE, LLR_LIMIT_NEGATIVE)
    limit = np.where((sum_a == 0) & (sum_b == 0), 0, limit)
    return {
        "valley": valley,
        "index": index,
        "soft": soft.tolist(),
        "sum_a": sum_a.tolist(),
        "sum_b": sum_b.tolist(),
        "zero_a": zero_a,
        "zero_b": zero_b,
        "both": both,
        "exact": exact,
        "limit": limit,
    }


# -----------------------------------------------------------------------------
# Cases
# -----------------------------------------------------------------------------
def progression(start, step, levels, descending):
    sign = -1 if descending else 1
    return [start + sign * i * step for i in range(levels)]


def random_progression(rng):
    while True:
        levels = int(rng.choice([1, 2, 3, rng.integers(1, 257), 256]))
        step = 1 if levels == 256 else int(rng.integers(1, max(2, 256 // levels)))
        span = (levels - 1) * step
        if span > 255:
            continue
        low = int(rng.integers(-128, 128 - span))
        descending = bool(rng.integers(0, 2))
        start = low + span if descending else low
        return progression(start, step, levels, descending)


def edge_values():
    values = {0, 1, BIN_MAX}
    for power in range(33):
        for delta in (-1, 0, 1):
            value = 2**power + delta
            if 0 <= value <= BIN_MAX:
                values.add(value)
    return sorted(values)


def empty_hist():
    return np.zeros(256, np.int64), np.zeros(256, np.int64)


def random_counts(rng, size):
    kind = rng.integers(0, 5)
    if kind == 0:
        return rng.integers(0, BIN_MAX + 1, size, dtype=np.int64)
    if kind == 1:
        return np.minimum(2 ** rng.integers(0, 33, size, dtype=np.int64), BIN_MAX)
    if kind == 2:
        counts = rng.integers(0, BIN_MAX + 1, size, dtype=np.int64)
        return np.where(rng.random(size) < 0.7, 0, counts)
    if kind == 3:
        return rng.integers(0, 4, size, dtype=np.int64)
    return np.full(size, BIN_MAX, np.int64)


def bump(rng, visited, centre, scale):
    spread = rng.uniform(1.0, 20.0)
    shape = np.exp(-0.5 * ((np.asarray(visited) - centre) / spread) ** 2)
    return np.floor(shape * scale).astype(np.int64)


def build_cases(seed, count):
    rng = np.random.default_rng(seed)
    cases = []
    full = list(range(-128, 128))

    # Random histograms on visited levels only
    for _ in range(count):
        visited = random_progression(rng)
        index = np.asarray(visited) + 128
        hist_a, hist_b = empty_hist()
        hist_a[index] = random_counts(rng, len(visited))
        hist_b[index] = random_counts(rng, len(visited))
        above = rng.integers(0, BIN_MAX + 1, 2) * rng.integers(0, 2, 2)
        cases.append((int(rng.integers(0, 4)), int(rng.integers(0, 256)), visited,
                      hist_a, hist_b, int(above[0]), int(above[1])))

    # Two adjacent states
    for _ in range(count // 2):
        visited = random_progression(rng)
        index = np.asarray(visited) + 128
        hist_a, hist_b = empty_hist()
        low, high = sorted(rng.integers(-128, 128, 2))
        hist_a[index] = bump(rng, visited, low, rng.uniform(1, BIN_MAX))
        hist_b[index] = bump(rng, visited, high, rng.uniform(1, BIN_MAX))
        cases.append((int(rng.integers(0, 4)), int(rng.integers(0, 64)), visited,
                      hist_a, hist_b, int(rng.integers(0, 1000)), int(rng.integers(0, 1000))))

    # Counts in bins that were not visited
    for _ in range(count // 4):
        visited = random_progression(rng)
        hist_a = random_counts(rng, 256)
        hist_b = random_counts(rng, 256)
        cases.append((int(rng.integers(0, 4)), int(rng.integers(0, 256)), visited,
                      hist_a, hist_b, int(rng.integers(0, BIN_MAX + 1)),
                      int(rng.integers(0, BIN_MAX + 1))))

    # Powers of two and neighbours against each other, one region each
    values = edge_values()
    for value_a in values:
        for value_b in values:
            hist_a, hist_b = empty_hist()
            bin_index = int(rng.integers(0, 256))
            hist_a[bin_index] = value_a
            hist_b[bin_index] = value_b
            cases.append((int(rng.integers(0, 4)), int(rng.integers(0, 256)), full,
                          hist_a, hist_b, value_b, value_a))

    # Largest sums, flat ties, zero everywhere, one level
    saturated = np.full(256, BIN_MAX, np.int64)
    for width in range(4):
        for soft_step in (0, 1, 37, 128, 255):
            cases.append((width, soft_step, full, saturated, saturated, BIN_MAX, BIN_MAX))
            cases.append((width, soft_step, full, saturated, np.zeros(256, np.int64), 0,
                          BIN_MAX))
            cases.append((width, soft_step, full, np.zeros(256, np.int64),
                          np.zeros(256, np.int64), 0, 0))
            flat = np.full(256, 5, np.int64)
            cases.append((width, soft_step, full, flat, flat, 5, 5))
            one = random_counts(rng, 256)
            cases.append((width, soft_step, [int(rng.integers(-128, 128))], one, one[::-1].copy(),
                          0, 1))
            cases.append((width, soft_step, [-128, 127], one, one, 1, 0))
    return cases


# -----------------------------------------------------------------------------
# Comparison
# -----------------------------------------------------------------------------
def case_line(case):
    width, soft_step, visited, hist_a, hist_b, above_a, above_b = case
    fields = [width, soft_step, len(visited), *visited, *hist_a.tolist(), *hist_b.tolist(),
              above_a, above_b]
    return " ".join(str(int(value)) for value in fields)


def compare(number, case, line, expected):
    fields = line.split()
    if len(fields) != 2 + 7 + 16 + 2 + 16:
        return [f"case {number}: {len(fields)} fields in model output"]
    integers = [int(value) for value in fields[:27]]
    exact = np.array([float(value) for value in fields[27:35]])
    values = np.array([int(value) for value in fields[35:43]])

    errors = []
    observed = {
        "valley": integers[0],
        "index": integers[1],
        "soft": integers[2:9],
        "sum_a": integers[9:17],
        "sum_b": integers[17:25],
        "zero_a": integers[25],
        "zero_b": integers[26],
    }
    for key, value in observed.items():
        if value != expected[key]:
            errors.append(f"case {number}: {key} is {value}, NumPy gives {expected[key]}")

    both = expected["both"]
    difference = np.abs(exact - expected["exact"])
    for region in np.nonzero(both & (difference > LLR_TOLERANCE))[0]:
        errors.append(f"case {number}: LLR {region} is {exact[region]!r}, "
                      f"NumPy gives {expected['exact'][region]!r}")
    for region in np.nonzero(~both & (values != expected["limit"]))[0]:
        errors.append(f"case {number}: flagged LLR {region} is {values[region]}, "
                      f"expected {expected['limit'][region]}")
    for region in np.nonzero(both & (np.abs(values / 256.0 - expected["exact"]) > 1 / 16))[0]:
        errors.append(f"case {number}: LLR code {region} is {values[region]}, "
                      f"NumPy ratio {expected['exact'][region]!r}")
    return errors


def main():
    parser = argparse.ArgumentParser(description="Cross-check the LLR model with NumPy")
    parser.add_argument("--cli", required=True, help="model command-line front end")
    parser.add_argument("--seed", type=int, default=20)
    parser.add_argument("--cases", type=int, default=2000)
    arguments = parser.parse_args()

    cases = build_cases(arguments.seed, arguments.cases)
    text = "\n".join(case_line(case) for case in cases) + "\n"
    try:
        run = subprocess.run([arguments.cli], input=text, capture_output=True, text=True,
                             timeout=300, check=False)
    except (OSError, subprocess.TimeoutExpired) as error:
        print(f"check-model: model front end did not run: {error}")
        return 1
    if run.returncode != 0:
        print(f"check-model: model front end exited with {run.returncode}")
        print(run.stderr)
        return 1

    lines = run.stdout.splitlines()
    if len(lines) != len(cases):
        print(f"check-model: {len(lines)} result lines for {len(cases)} cases")
        return 1

    errors = []
    for number, (case, line) in enumerate(zip(cases, lines)):
        try:
            errors.extend(compare(number, case, line, reference(case)))
        except ValueError as error:
            errors.append(f"case {number}: output does not parse: {error}")
    for error in errors[:40]:
        print(error)
    if errors:
        print(f"check-model: {len(errors)} differences in {len(cases)} cases")
        return 1

    print(f"check-model: {len(cases)} cases agree with NumPy")
    return 0


if __name__ == "__main__":
    sys.exit(main())
