#!/usr/bin/env python3
# =============================================================================
# run_top_tests.py
# Runs the top-level test list against known issues
# =============================================================================

import argparse
import concurrent.futures
import os
import re
import subprocess
import sys
import time

RESULT = re.compile(r"^RESULT (\S+) seed (\d+) (PASS|FAIL)(.*)$")
FIGURE = re.compile(r"^figure (\S+) (\d+)")


def read_lines(path):
    with open(path, encoding="utf-8") as handle:
        for number, line in enumerate(handle, 1):
            text = line.split("#", 1)[0].strip()
            if text:
                yield number, text


def parse_tests(path):
    tests = []
    for number, text in read_lines(path):
        fields = text.split()
        if len(fields) < 2 or not fields[1].isdigit() or \
                not all(arg.startswith("+") for arg in fields[2:]):
            raise ValueError(f"{path}:{number}: expected NAME SEED [+plusargs]")
        tests.append((fields[0], int(fields[1]), fields[2:]))
    return tests


def parse_known(path):
    known = {}
    for number, text in read_lines(path):
        fields = text.split(None, 1)
        if len(fields) < 2:
            raise ValueError(f"{path}:{number}: expected NAME REASON")
        known[fields[0]] = fields[1]
    return known


def run_one(binary, log_dir, timeout, test):
    name, seed, plusargs = test
    log_path = os.path.join(log_dir, f"{name}_{seed}.log")
    command = [binary, "--test", name, "--seed", str(seed)] + plusargs
    started = time.monotonic()
    try:
        with open(log_path, "w", encoding="utf-8") as log:
            code = subprocess.run(command, stdout=log, stderr=subprocess.STDOUT,
                                  timeout=timeout, check=False).returncode
        note = None
    except subprocess.TimeoutExpired:
        code, note = -1, f"timed out after {timeout} s"
    except OSError as error:
        code, note = -1, str(error)
    seconds = time.monotonic() - started

    result, detail, figures = None, "", {}
    if os.path.exists(log_path):
        with open(log_path, encoding="utf-8", errors="replace") as log:
            for line in log:
                match = RESULT.match(line.strip())
                if match and match.group(1) == name:
                    result, detail = match.group(3), match.group(4).strip()
                figure = FIGURE.match(line.strip())
                if figure:
                    figures[figure.group(1)] = int(figure.group(2))
    passed = result == "PASS" and code == 0
    if not passed and not detail:
        detail = note or f"exit code {code}, no result line"
    return name, seed, passed, detail, seconds, figures, log_path


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("binary")
    parser.add_argument("tests")
    parser.add_argument("known")
    parser.add_argument("log_dir")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--timeout", type=int, default=1800)
    args = parser.parse_args()

    try:
        tests = parse_tests(args.tests)
        known = parse_known(args.known)
    except (OSError, ValueError) as error:
        print(f"FAIL test list: {error}")
        return 1
    if not tests:
        print("FAIL test list is empty")
        return 1
    os.makedirs(args.log_dir, exist_ok=True)

    # A known issue names a test, or one run of it as NAME:SEED
    def reason_for(name, seed):
        return known.get(f"{name}:{seed}", known.get(name))

    outcomes = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(run_one, args.binary, args.log_dir, args.timeout, test)
                   for test in tests]
        for future in futures:
            name, seed, passed, detail, seconds, figures, log_path = future.result()
            reason = reason_for(name, seed)
            listed = reason is not None
            outcomes.append((listed, passed, figures))
            if passed and listed:
                print(f"PASS {name} seed {seed} ({seconds:.0f} s), listed as a known issue: fixed")
            elif passed:
                print(f"PASS {name} seed {seed} ({seconds:.0f} s)")
            elif listed:
                print(f"KNOWN {name} seed {seed}: {detail} [{reason}]")
            else:
                print(f"FAIL {name} seed {seed}: {detail} (log {log_path})")
            sys.stdout.flush()

    failed = sum(1 for listed, passed, _ in outcomes if not passed and not listed)
    known_failed = sum(1 for listed, passed, _ in outcomes if not passed and listed)
    fixed = sum(1 for listed, passed, _ in outcomes if passed and listed)
    passed = sum(1 for _, ok, _ in outcomes if ok)
    reported = {name for _, _, f in outcomes for name in f}

    def largest(name):
        return max((f.get(name, 0) for _, _, f in outcomes), default=0)

    def total(name):
        return sum(f.get(name, 0) for _, _, f in outcomes)

    print(f"top tests: {len(outcomes)} run, {passed} passed, {failed} failed, "
          f"{known_failed} known issues, {fixed} fixed")
    print(f"largest stall count {largest('stall_cycles')} (target 0)")
    if "last_beat_to_next_level" in reported:
        print(f"largest last-beat-to-next-level gap {largest('last_beat_to_next_level')} cycles "
              f"over {total('level_changes')} level changes in every order (target 16)")
    if "bisect_last_beat_to_next_level" in reported:
        print(f"largest gap of a bisecting job {largest('bisect_last_beat_to_next_level')} cycles "
              f"(target 16)")
    if "channel_gap" in reported:
        print(f"largest channel gap {largest('channel_gap')} cycles over "
              f"{total('gaps_measured')} measured gaps (target 16)")
    if "verdict_to_retry" in reported:
        print(f"largest failing verdict to retry {largest('verdict_to_retry')} cycles over "
              f"{total('retries_measured')} measured retries (target 16)")
    if "ready_low" in reported:
        print(f"cycles with phy_data_ready low outside reset {total('ready_low')} (target 0)")

    # Worst figures over every run, abort-to-idle from every abort figure
    aborts = [value for _, _, f in outcomes for name, value in f.items()
              if name.startswith("abort_")]
    if aborts:
        print(f"worst abort to idle {max(aborts)} cycles over {len(aborts)} abort figures "
              f"(target 32)")
    else:
        print("worst abort to idle: no run reported it")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
