#!/usr/bin/env python3
# =============================================================================
# gen_vectors.py
# NumPy vectors for the log2 converter and the LLR unit
# =============================================================================
"""Write log2_vectors.txt and llr_cases.txt into dv/tests/cases.

Expected values follow the LLR and valley rules of the interface
specification, computed in double precision with NumPy.
"""

import pathlib

import numpy as np

SEED = 20261220
SUM_MAX = (1 << 40) - 1
BIN_MAX = (1 << 32) - 1
SOFT_COUNT = 7
REGIONS = 8


def log2_values(rng):
    values = set()
    for k in range(40):
        for delta in (-1, 0, 1):
            value = (1 << k) + delta
            if 0 < value <= SUM_MAX:
                values.add(value)
    values.add(SUM_MAX)
    values.add(BIN_MAX)
    values.update(int(v) for v in rng.integers(1, BIN_MAX, size=400, endpoint=True))
    values.update(int(v) for v in rng.integers(1, SUM_MAX, size=100, endpoint=True))
    values.update(range(1, 65))
    return sorted(values)


def visited_levels(start, step, count, descending):
    levels = [start - i * step if descending else start + i * step for i in range(count)]
    return sorted(levels)


def expected(case):
    levels = case["levels"]
    bins_a = np.array(case["a"], dtype=np.float64)
    bins_b = np.array(case["b"], dtype=np.float64)
    count = len(levels)
    half = case["width"]

    if count == 1:
        valley_index = 0
    else:
        peak_a = int(np.argmax(bins_a))
        peak_b = int(np.argmax(bins_b))
        low = max(min(peak_a, peak_b), 1)
        high = max(max(peak_a, peak_b), 1)
        pair = np.array(case["a"], dtype=object) + np.array(case["b"], dtype=object)
        moving = []
        for j in range(count):
            total = 0
            for k in range(j - half, j + half + 1):
                if 0 <= k < count:
                    total += pair[k]
            moving.append(total)
        candidates = list(range(low, high + 1))
        valley_index = min(candidates, key=lambda j: (moving[j], j))
    valley = levels[valley_index]

    soft = [min(127, max(-128, valley + (k - 3) * case["soft_step"])) for k in range(SOFT_COUNT)]
    sum_a = [0] * REGIONS
    sum_b = [0] * REGIONS
    for level, a, b in zip(levels, case["a"], case["b"]):
        region = sum(1 for s in soft if s < level)
        sum_a[region] += a
        sum_b[region] += b
    sum_a[REGIONS - 1] += case["above_a"]
    sum_b[REGIONS - 1] += case["above_b"]

    llr = []
    for sa, sb in zip(sum_a, sum_b):
        if sa and sb:
            llr.append(float(np.log2(np.float64(sa)) - np.log2(np.float64(sb))))
        else:
            llr.append(0.0)
    return valley, soft, sum_a, sum_b, llr


def make_case(rng, kind):
    descending = bool(rng.integers(0, 2))
    width = int(rng.integers(0, 4))
    soft_step = int(rng.integers(0, 9))
    if kind == "tail":
        start, step, count, descending = -128, 1, 256, False
        width, soft_step = 1, 4
        levels = visited_levels(start, step, count, descending)
        a = [0] * count
        b = [0] * count
        for i, level in enumerate(levels):
            if -70 <= level <= -40:
                a[i] = 1000 + 100 * (15 - abs(level + 55))
            if 40 <= level <= 70:
                b[i] = 1000 + 100 * (15 - abs(level - 55))
        return dict(start=start, step=step, count=count, descending=descending, width=width,
                    soft_step=soft_step, levels=levels, a=a, b=b, above_a=0, above_b=0)
    if kind == "single":
        start = int(rng.integers(-128, 128))
        levels = [start]
        return dict(start=start, step=1, count=1, descending=descending, width=width,
                    soft_step=soft_step, levels=levels, a=[int(rng.integers(0, 1000))],
                    b=[int(rng.integers(0, 1000))], above_a=5, above_b=0)
    step = int(rng.integers(1, 6))
    count = int(rng.integers(2, min(256, 255 // step + 1) + 1))
    span = (count - 1) * step
    if descending:
        start = int(rng.integers(-128 + span, 128))
    else:
        start = int(rng.integers(-128, 128 - span))
    levels = visited_levels(start, step, count, descending)
    if kind == "big":
        a = [int(v) for v in rng.integers(0, BIN_MAX, size=count, endpoint=True)]
        b = [int(v) for v in rng.integers(0, BIN_MAX, size=count, endpoint=True)]
        above_a = int(rng.integers(0, BIN_MAX, endpoint=True))
        above_b = BIN_MAX
    elif kind == "sparse":
        a = [0] * count
        b = [0] * count
        for _ in range(3):
            a[int(rng.integers(0, count))] = int(rng.integers(1, BIN_MAX, endpoint=True))
            b[int(rng.integers(0, count))] = int(rng.integers(1, BIN_MAX, endpoint=True))
        above_a = 0
        above_b = 0
    else:
        centre_a = int(rng.integers(0, count))
        centre_b = int(rng.integers(0, count))
        spread = max(1.0, count / 8)
        idx = np.arange(count)
        a = [int(v) for v in 5000 * np.exp(-0.5 * ((idx - centre_a) / spread) ** 2)]
        b = [int(v) for v in 5000 * np.exp(-0.5 * ((idx - centre_b) / spread) ** 2)]
        above_a = int(rng.integers(0, 3))
        above_b = int(rng.integers(0, 50))
    return dict(start=start, step=step, count=count, descending=descending, width=width,
                soft_step=soft_step, levels=levels, a=a, b=b, above_a=above_a, above_b=above_b)


def main():
    here = pathlib.Path(__file__).resolve().parent
    cases_dir = here.parent.parent / "tests" / "cases"
    cases_dir.mkdir(parents=True, exist_ok=True)
    rng = np.random.default_rng(SEED)

    values = log2_values(rng)
    with open(cases_dir / "log2_vectors.txt", "w") as out:
        out.write(f"{len(values)}\n")
        for value in values:
            out.write(f"{value:x} {float(np.log2(np.float64(value))):.17g}\n")

    kinds = ["tail", "single", "single"] + ["big"] * 12 + ["sparse"] * 12 + ["peaks"] * 24
    with open(cases_dir / "llr_cases.txt", "w") as out:
        out.write(f"{len(kinds)}\n")
        for kind in kinds:
            case = make_case(rng, kind)
            valley, soft, sum_a, sum_b, llr = expected(case)
            out.write(f"{case['start']} {case['step']} {case['count']} {int(case['descending'])} "
                      f"{case['width']} {case['soft_step']}\n")
            # bins in sweep order: the unit reads them by offset, the stub serves by bin
            for level, a, b in zip(case["levels"], case["a"], case["b"]):
                out.write(f"{level} {a:x} {b:x}\n")
            out.write(f"{case['above_a']:x} {case['above_b']:x}\n")
            out.write(f"{valley} " + " ".join(str(s) for s in soft) + "\n")
            for r in range(REGIONS):
                out.write(f"{sum_a[r]:x} {sum_b[r]:x} {llr[r]:.17g}\n")


if __name__ == "__main__":
    main()
