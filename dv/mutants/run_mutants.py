#!/usr/bin/env python3
# =============================================================================
# run_mutants.py
# Runs each mutant on a copy against its test
# =============================================================================

import argparse
import concurrent.futures
import os
import shutil
import signal
import subprocess
import sys
import time

ROOT = os.path.normpath(os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", ".."))
TABLE = os.path.join("dv", "mutants", "mutants.tsv")

# Sources copied for every run, never edited in place
COPIED = ["rtl", "dv", "sw", "Makefile", "tools"]

JOBS_MAX = 4
WAIVERS_MAX = 2

# A time-out of the whole make run is this many times the unmutated run, and at
# least TIMEOUT_MIN seconds, because build time varies on a shared machine.
TIMEOUT_FACTOR = 4
TIMEOUT_MIN = 300

KILLED = "killed"
SURVIVED = "survived"
BUILD_ERROR = "build error"
TIME_OUT = "time-out"
LINE_GONE = "line gone"
NO_BASELINE = "baseline failed"

FAILURE_MARKS = ("watchdog", "Assertion failed", "assert", "$fatal", "%Error", "FAIL",
                 "mismatch", "expected")


# =============================================================================
# Table
# =============================================================================
def read_table(path):
    rows = []
    header = None
    with open(path, encoding="utf-8") as handle:
        for line in handle:
            line = line.rstrip("\n")
            if not line or line.startswith("#"):
                continue
            fields = line.split("\t")
            if header is None:
                header = fields
                continue
            if len(fields) != len(header):
                raise SystemExit("mutants: row has {} fields, header {}: {}".format(
                    len(fields), len(header), line))
            rows.append(dict(zip(header, fields)))
    return rows


def waived(row):
    return row.get("waiver", "-") not in ("", "-")


def check_table(rows):
    ids = [row["id"] for row in rows]
    duplicates = sorted({name for name in ids if ids.count(name) > 1})
    if duplicates:
        raise SystemExit("mutants: duplicate ids " + " ".join(duplicates))
    waivers = [row["id"] for row in rows if waived(row)]
    if len(waivers) > WAIVERS_MAX:
        raise SystemExit("mutants: {} waivers ({}), at most {}".format(
            len(waivers), " ".join(waivers), WAIVERS_MAX))


# =============================================================================
# One run in a copy of the sources
# =============================================================================
def make_copy(source_root, directory):
    if os.path.exists(directory):
        shutil.rmtree(directory)
    os.makedirs(directory)
    for name in COPIED:
        source = os.path.join(source_root, name)
        target = os.path.join(directory, name)
        if os.path.isdir(source):
            shutil.copytree(source, target,
                            ignore=shutil.ignore_patterns("__pycache__", "*.pyc"))
        else:
            shutil.copy2(source, target)
    # Some unit targets expect the build folder to exist
    os.makedirs(os.path.join(directory, "build"))


def find_line(lines, row):
    """Index of the row's line: its own number, or else the nearest line of the same text.

    Edits above a line move it without changing it, so the same text elsewhere in
    the file is the same line. A tie between two such lines counts as gone.
    """
    index = int(row["line"]) - 1
    if index < len(lines) and row["old"] in lines[index]:
        return index
    found = [number for number, text in enumerate(lines)
             if text.strip() == row["old"] or text.strip().startswith(row["old"] + " //")]
    if not found:
        return None
    found.sort(key=lambda number: abs(number - index))
    if len(found) > 1 and abs(found[0] - index) == abs(found[1] - index):
        return None
    return found[0]


def apply_row(directory, row):
    """Applies the row's one-line change to the copy. Returns the line number, or None."""
    path = os.path.join(directory, row["file"])
    if not os.path.exists(path):
        return None
    with open(path, encoding="utf-8") as handle:
        lines = handle.read().split("\n")
    index = find_line(lines, row)
    if index is None:
        return None
    lines[index] = lines[index].replace(row["old"], row["new"], 1)
    with open(path, "w", encoding="utf-8") as handle:
        handle.write("\n".join(lines))
    return index + 1


def clean_environment():
    environment = dict(os.environ)
    for name in ("MAKEFLAGS", "MFLAGS", "MAKELEVEL", "MAKEOVERRIDES", "BUILD"):
        environment.pop(name, None)
    return environment


def run_make(directory, target, timeout, log_path):
    """Runs the test target in the copy. Returns (return code or None on time-out, seconds)."""
    start = time.monotonic()
    with open(log_path, "w", encoding="utf-8") as log:
        process = subprocess.Popen(["make", "-C", directory, target, "BUILD=build"],
                                   stdout=log, stderr=subprocess.STDOUT,
                                   env=clean_environment(), start_new_session=True)
        try:
            code = process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            code = None
    return code, time.monotonic() - start


def has_binary(directory, unit):
    build = os.path.join(directory, "build", "unit-" + unit)
    if not os.path.isdir(build):
        return False
    for name in os.listdir(build):
        path = os.path.join(build, name)
        if "tb_" in name and os.path.isfile(path) and os.access(path, os.X_OK):
            return True
    return False


def failure_detail(log_path):
    with open(log_path, encoding="utf-8", errors="replace") as handle:
        lines = handle.read().split("\n")
    for mark in FAILURE_MARKS:
        for line in lines:
            if mark in line and "%Warning" not in line:
                return " ".join(line.split())[:120]
    return ""


def classify(code, directory, unit):
    if code is None:
        return TIME_OUT
    if code == 0:
        return SURVIVED
    return KILLED if has_binary(directory, unit) else BUILD_ERROR


# =============================================================================
# Baseline and mutant jobs
# =============================================================================
def run_baseline(source, build_dir, unit):
    directory = os.path.join(build_dir, "base-" + unit)
    log_path = os.path.join(build_dir, "logs", "base-{}.log".format(unit))
    make_copy(source, directory)
    code, seconds = run_make(directory, "test-" + unit, 3600, log_path)
    shutil.rmtree(directory, ignore_errors=True)
    return unit, code == 0, seconds


def run_row(source, build_dir, row, timeout, keep):
    directory = os.path.join(build_dir, row["id"])
    log_path = os.path.join(build_dir, "logs", row["id"] + ".log")
    make_copy(source, directory)
    line = apply_row(directory, row)
    if line is None:
        shutil.rmtree(directory, ignore_errors=True)
        return row, LINE_GONE, 0.0, "old text not found at or near line " + row["line"]
    code, seconds = run_make(directory, row["test"], timeout, log_path)
    result = classify(code, directory, row["unit"])
    detail = failure_detail(log_path) if result == KILLED else ""
    if line != int(row["line"]):
        detail = "line now {}; {}".format(line, detail).rstrip("; ")
    if not keep:
        shutil.rmtree(directory, ignore_errors=True)
    return row, result, seconds, detail


# =============================================================================
# Main
# =============================================================================
def main():
    parser = argparse.ArgumentParser(description="Run the mutant table on copies of the sources.")
    parser.add_argument("units", nargs="*", help="units whose rows run (default: all)")
    parser.add_argument("--table", default=os.path.join(ROOT, TABLE))
    parser.add_argument("--ids", nargs="*", default=[], help="run only these rows")
    parser.add_argument("--build-dir", default=os.path.join("build", "mutants"),
                        help="work folder, relative to the repository root")
    parser.add_argument("--jobs", type=int, default=JOBS_MAX, help="runs at once, at most 4")
    parser.add_argument("--timeout", type=int, default=0,
                        help="wall-clock limit of one run in seconds (default: from baseline)")
    parser.add_argument("--keep", action="store_true", help="keep the mutant copies")
    parser.add_argument("--source", default=ROOT,
                        help="tree whose sources are copied (default: this repository)")
    args = parser.parse_args()

    rows = read_table(args.table)
    check_table(rows)
    units = sorted({row["unit"] for row in rows})
    for unit in args.units:
        if unit not in units:
            parser.error("no rows of unit " + unit)
    selected = [row for row in rows
                if (not args.units or row["unit"] in args.units) and
                (not args.ids or row["id"] in args.ids)]
    if not selected:
        parser.error("no rows selected")
    jobs = max(1, min(args.jobs, JOBS_MAX))
    build_dir = os.path.join(ROOT, args.build_dir)
    source = os.path.abspath(args.source)
    os.makedirs(os.path.join(build_dir, "logs"), exist_ok=True)

    # Unmutated run of every selected unit
    selected_units = sorted({row["unit"] for row in selected})
    baseline = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        for unit, passed, seconds in pool.map(lambda unit: run_baseline(source, build_dir, unit),
                                              selected_units):
            baseline[unit] = (passed, seconds)
            print("baseline {:8s} {:6s} {:5.0f} s".format(unit, "pass" if passed else "FAIL",
                                                          seconds), flush=True)

    results = {}
    runnable = []
    for row in selected:
        if baseline[row["unit"]][0]:
            runnable.append(row)
        else:
            results[row["id"]] = (row, NO_BASELINE, 0.0, "unmutated test fails")

    def limit(row):
        if args.timeout:
            return args.timeout
        return max(TIMEOUT_MIN, TIMEOUT_FACTOR * baseline[row["unit"]][1])

    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        futures = [pool.submit(run_row, source, build_dir, row, limit(row), args.keep)
                   for row in runnable]
        for future in concurrent.futures.as_completed(futures):
            row, result, seconds, detail = future.result()
            results[row["id"]] = (row, result, seconds, detail)
            print("{:4s} {:7s} {:12s} {:11s} {:5.0f} s  {}".format(
                row["id"], row["unit"], row["operator"], result, seconds, detail), flush=True)

    # Results table and summary
    failing = []
    removal = []
    with open(os.path.join(build_dir, "results.tsv"), "w", encoding="utf-8") as handle:
        handle.write("\t".join(["id", "unit", "file", "line", "class", "operator", "test",
                                "result", "seconds", "waiver", "detail"]) + "\n")
        for row in selected:
            _, result, seconds, detail = results[row["id"]]
            handle.write("\t".join([row["id"], row["unit"], row["file"], row["line"],
                                    row["class"], row["operator"], row["test"], result,
                                    "{:.0f}".format(seconds), row.get("waiver", "-"),
                                    detail]) + "\n")
            if result == SURVIVED and not waived(row):
                failing.append((row["id"], "survived"))
            elif result in (BUILD_ERROR, LINE_GONE):
                failing.append((row["id"], result))
                removal.append((row["id"], result))
            elif result in (TIME_OUT, NO_BASELINE):
                failing.append((row["id"], result))

    counts = {}
    for _, result, _, _ in results.values():
        counts[result] = counts.get(result, 0) + 1
    print()
    print("mutants: {} rows, {}".format(
        len(selected), ", ".join("{} {}".format(count, name)
                                 for name, count in sorted(counts.items()))))
    for row in selected:
        result = results[row["id"]][1]
        if result == SURVIVED and waived(row):
            print("  {} survived, waived: {}".format(row["id"], row["waiver"]))
        elif result == KILLED and waived(row):
            print("  {} killed, its waiver is no longer needed".format(row["id"]))
    for name, result in removal:
        print("  {} {}: remove the row from the table".format(name, result))
    for name, result in failing:
        if (name, result) not in removal:
            print("  {} {}".format(name, result))
    print("results in " + os.path.relpath(os.path.join(build_dir, "results.tsv"), ROOT))
    return 1 if failing else 0


if __name__ == "__main__":
    sys.exit(main())
