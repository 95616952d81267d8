#!/usr/bin/env python3
# =============================================================================
# check_die_draws.py
# Die-model threshold draws against SciPy's normal law
# =============================================================================

import argparse
import math
import subprocess
import sys

try:
    import numpy as np
    from scipy import stats
except ImportError as missing:
    print(f"FAIL die draws: {missing}")
    sys.exit(1)

# Mode, state pairs: both SLC states, an MLC and a TLC middle state, the
# QLC top state
CASES = [(0, 0), (0, 1), (1, 2), (2, 4), (3, 15)]
CELLS = 20000
P_FLOOR = 0.001


def draws(binary, seed, mode, state):
    result = subprocess.run(
        [binary, "--seed", str(seed), "--mode", str(mode), "--state", str(state),
         "--cells", str(CELLS)],
        capture_output=True, text=True, timeout=120, check=True)
    mean = sigma = fraction = None
    seen = None
    values = []
    for line in result.stdout.splitlines():
        if line.startswith("# mean"):
            fields = line.split()
            mean, sigma, fraction = float(fields[2]), float(fields[4]), float(fields[6])
        elif line.startswith("# seen"):
            seen = int(line.split()[2])
        else:
            values.append(float(line))
    if mean is None or seen is None or len(values) != CELLS:
        raise ValueError(f"unparsed dump for mode {mode} state {state}")
    return mean, sigma, fraction, seen, np.array(values)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("binary")
    parser.add_argument("--seed", type=int, default=11)
    args = parser.parse_args()

    failed = 0
    for mode, state in CASES:
        try:
            mean, sigma, fraction, seen, values = draws(args.binary, args.seed, mode, state)
        except (subprocess.SubprocessError, ValueError, OSError) as error:
            print(f"FAIL mode {mode} state {state}: {error}")
            failed += 1
            continue

        # Shape, centre, spread and the state's share of the mixture
        ks = stats.kstest(values, "norm", args=(mean, sigma))
        mean_tolerance = 4.0 * sigma / math.sqrt(len(values))
        sigma_tolerance = 4.0 * sigma / math.sqrt(2.0 * (len(values) - 1))
        share = len(values) / seen
        share_tolerance = 5.0 * math.sqrt(fraction * (1.0 - fraction) / seen)
        checks = {
            "ks": ks.pvalue >= P_FLOOR,
            "mean": abs(values.mean() - mean) <= mean_tolerance,
            "sigma": abs(values.std(ddof=1) - sigma) <= sigma_tolerance,
            "share": abs(share - fraction) <= share_tolerance,
        }
        verdict = "PASS" if all(checks.values()) else "FAIL"
        failed += verdict == "FAIL"
        print(f"{verdict} mode {mode} state {state}: mean {values.mean():.2f} ({mean:.2f}), "
              f"sigma {values.std(ddof=1):.2f} ({sigma:.2f}), KS p {ks.pvalue:.4f}, "
              f"share {share:.5f} ({fraction:.5f})"
              + "".join(f" [{name} off]" for name, ok in checks.items() if not ok))

    print(f"die draws {'FAIL' if failed else 'PASS'}, {failed} of {len(CASES)} cases failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
