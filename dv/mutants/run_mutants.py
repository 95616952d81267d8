#!/usr/bin/env python3
# =============================================================================
# run_mutants.py
# Runs each mutant on a copy against its test
# =============================================================================

import argparse
import concurrent.futures
import difflib
import os
import re
import shutil
import signal
import subprocess
import sys
import time

ROOT = os.path.normpath(os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", ".."))
TABLE = os.path.join("dv", "mutants", "mutants.tsv")
PROOFS = os.path.join("dv", "mutants", "equivalence.sby")

# Sources copied for every run, never edited in place
COPIED = ["rtl", "dv", "sw", "Makefile", "tools"]

JOBS_MAX = 4
WAIVERS_MAX = 2
TIMEOUT = 900

# Unit tests of a mutant are built without C++ optimization, because the build
# takes far longer than the run
CXX_OPT = "UNIT_CXX_OPT=OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"

KILLED = "killed"
EQUIVALENT = "equivalent"
SURVIVED = "survived"
NOT_PROVED = "not proved"
BUILD_ERROR = "build error"
TIME_OUT = "time-out"
LINE_GONE = "line gone"
NO_BASELINE = "baseline failed"
PASSING = (KILLED, EQUIVALENT)

FAILURE_MARKS = ("watchdog", "Assertion failed", "assert", "$fatal", "%Error", "FAIL",
                 "mismatch", "expected")


# =============================================================================
# Table and proofs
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


def proof_tasks(source):
    """Rows with an equivalence proof, by the task names of the proof file."""
    tasks = set()
    with open(os.path.join(source, PROOFS), encoding="utf-8") as handle:
        section = None
        for line in handle:
            found = re.match(r"^\[(\w+)\]", line)
            if found:
                section = found.group(1)
            elif section == "tasks" and line.split():
                tasks.add(line.split()[0].upper())
    return tasks


# =============================================================================
# The row's line in the copy
# =============================================================================
def holds(text, old):
    return text.split("//")[0].strip() == old


def git(*arguments):
    result = subprocess.run(["git", "-C", ROOT] + list(arguments), capture_output=True,
                            text=True)
    return result.stdout if result.returncode == 0 else None


def drawn_lines(row):
    """The row's file as it stood when the row was drawn, from git, or None.

    That is the newest version of the file, up to the commit that added the row,
    whose numbered line holds the old text.
    """
    key = "\t".join([row["id"], row["unit"], row["file"], row["line"]]) + "\t"
    added = (git("log", "--reverse", "--format=%H", "-S", key, "--", TABLE) or "").split()
    index = int(row["line"]) - 1
    history = git("log", "--format=%H", added[0] if added else "HEAD", "--", row["file"])
    for commit in (history or "").split()[:50]:
        lines = (git("show", "{}:{}".format(commit, row["file"])) or "").split("\n")
        if index < len(lines) and holds(lines[index], row["old"]):
            return lines
    return None


def find_line(lines, row, drawn):
    """Index of the row's line in lines, or None when the line is gone.

    The line is followed through a diff against the file as drawn, so edits
    above it move it and a second line of the same text is never taken. Without
    that file, only the numbered line or a line whose text is unique is taken.
    """
    index = int(row["line"]) - 1
    if drawn is None:
        if index < len(lines) and holds(lines[index], row["old"]):
            return index
        found = [number for number, text in enumerate(lines) if holds(text, row["old"])]
        return found[0] if len(found) == 1 else None
    matcher = difflib.SequenceMatcher(None, drawn, lines, autojunk=False)
    for tag, old_start, old_end, new_start, new_end in matcher.get_opcodes():
        if old_start <= index < old_end:
            if tag == "equal":
                return new_start + index - old_start
            found = [number for number in range(new_start, new_end)
                     if holds(lines[number], row["old"])]
            return found[0] if len(found) == 1 else None
    return None


def apply_row(directory, row, drawn):
    """Applies the row's one-line change to the copy. Returns the line number, or None."""
    path = os.path.join(directory, row["file"])
    if not os.path.exists(path):
        return None
    with open(path, encoding="utf-8") as handle:
        lines = handle.read().split("\n")
    index = find_line(lines, row, drawn)
    if index is None:
        return None
    lines[index] = lines[index].replace(row["old"], row["new"], 1)
    with open(path, "w", encoding="utf-8") as handle:
        handle.write("\n".join(lines))
    return index + 1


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


def clean_environment():
    environment = dict(os.environ)
    for name in ("MAKEFLAGS", "MFLAGS", "MAKELEVEL", "MAKEOVERRIDES", "BUILD"):
        environment.pop(name, None)
    return environment


def run_command(command, directory, timeout, log_path):
    """Runs a command in the copy. Returns (return code or None on time-out, seconds)."""
    start = time.monotonic()
    with open(log_path, "w", encoding="utf-8") as log:
        try:
            process = subprocess.Popen(command, cwd=directory, stdout=log,
                                       stderr=subprocess.STDOUT, env=clean_environment(),
                                       start_new_session=True)
        except OSError as error:
            log.write("{}: {}\n".format(command[0], error))
            return 127, time.monotonic() - start
        try:
            code = process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            code = None
    return code, time.monotonic() - start


def run_test(directory, target, timeout, log_path):
    return run_command(["make", target, "BUILD=build", CXX_OPT], directory, timeout, log_path)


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
            # The build's own command line carries --assert
            if mark in line and "%Warning" not in line and "--assert" not in line:
                return " ".join(line.split())[:120]
    return ""


def proof_detail(log_path):
    with open(log_path, encoding="utf-8", errors="replace") as handle:
        lines = [line for line in handle.read().split("\n") if "DONE" in line or "rror" in line]
    return " ".join(lines[-1].split())[-120:] if lines else "no proof result"


def run_baseline(source, build_dir, unit, timeout):
    directory = os.path.join(build_dir, "base-" + unit)
    log_path = os.path.join(build_dir, "logs", "base-{}.log".format(unit))
    make_copy(source, directory)
    code, seconds = run_test(directory, "test-" + unit, timeout, log_path)
    shutil.rmtree(directory, ignore_errors=True)
    return unit, code == 0, seconds


def run_row(source, build_dir, row, proved, timeout, keep):
    directory = os.path.join(build_dir, row["id"])
    log_path = os.path.join(build_dir, "logs", row["id"] + ".log")
    make_copy(source, directory)
    line = apply_row(directory, row, drawn_lines(row))
    if line is None:
        shutil.rmtree(directory, ignore_errors=True)
        return row, LINE_GONE, 0.0, "old text not found where the row's line went"
    moved = "line now {}".format(line) if line != int(row["line"]) else ""

    # A row with a proof is judged by it alone, against an unmutated copy
    if proved:
        shutil.copytree(os.path.join(source, "rtl"), os.path.join(directory, "original", "rtl"))
        command = ["sby", "-f", "--prefix", os.path.join(directory, "proof"),
                   os.path.basename(PROOFS), row["id"].lower()]
        code, seconds = run_command(command, os.path.join(directory, os.path.dirname(PROOFS)),
                                    timeout, log_path)
        result = EQUIVALENT if code == 0 else TIME_OUT if code is None else NOT_PROVED
        detail = "" if code == 0 else proof_detail(log_path)
    else:
        code, seconds = run_test(directory, row["test"], timeout, log_path)
        if code is None:
            result = TIME_OUT
        elif code == 0:
            result = SURVIVED
        else:
            result = KILLED if has_binary(directory, row["unit"]) else BUILD_ERROR
        detail = failure_detail(log_path) if result == KILLED else ""
    if not keep:
        shutil.rmtree(directory, ignore_errors=True)
    return row, result, seconds, "; ".join(text for text in (moved, detail) if text)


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
    parser.add_argument("--timeout", type=int, default=TIMEOUT,
                        help="wall-clock limit of one run in seconds")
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
    proofs = proof_tasks(source)
    os.makedirs(os.path.join(build_dir, "logs"), exist_ok=True)

    # Unmutated runs go first in the same pool, and a row counts only if its
    # unit passes unmutated
    tested_units = sorted({row["unit"] for row in selected if row["id"] not in proofs})
    baseline = {}
    results = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        base_futures = [pool.submit(run_baseline, source, build_dir, unit, args.timeout)
                        for unit in tested_units]
        row_futures = [pool.submit(run_row, source, build_dir, row, row["id"] in proofs,
                                   args.timeout, args.keep) for row in selected]
        for future in concurrent.futures.as_completed(base_futures):
            unit, passed, seconds = future.result()
            baseline[unit] = passed
            print("base {:7s} {:12s} {:11s} {:5.0f} s".format(
                unit, "-", "pass" if passed else "FAIL", seconds), flush=True)
        for future in concurrent.futures.as_completed(row_futures):
            row, result, seconds, detail = future.result()
            if row["id"] not in proofs and not baseline[row["unit"]]:
                result, detail = NO_BASELINE, "unmutated test fails"
            results[row["id"]] = (result, seconds, detail)
            print("{:4s} {:7s} {:12s} {:11s} {:5.0f} s  {}".format(
                row["id"], row["unit"], row["operator"], result, seconds, detail), flush=True)

    # Results table and summary
    failing = []
    with open(os.path.join(build_dir, "results.tsv"), "w", encoding="utf-8") as handle:
        handle.write("\t".join(["id", "unit", "file", "line", "class", "operator", "test",
                                "result", "seconds", "waiver", "detail"]) + "\n")
        for row in selected:
            result, seconds, detail = results[row["id"]]
            handle.write("\t".join([row["id"], row["unit"], row["file"], row["line"],
                                    row["class"], row["operator"], row["test"], result,
                                    "{:.0f}".format(seconds), row.get("waiver", "-"),
                                    detail]) + "\n")
            if result not in PASSING and not (result == SURVIVED and waived(row)):
                failing.append((row["id"], result))

    counts = {}
    for result, _, _ in results.values():
        counts[result] = counts.get(result, 0) + 1
    print()
    print("mutants: {} rows, {}".format(
        len(selected), ", ".join("{} {}".format(count, name)
                                 for name, count in sorted(counts.items()))))
    for row in selected:
        result = results[row["id"]][0]
        if result == SURVIVED and waived(row):
            print("  {} survived, waived: {}".format(row["id"], row["waiver"]))
        elif result == KILLED and waived(row):
            print("  {} killed, its waiver is no longer needed".format(row["id"]))
    for name, result in failing:
        advice = ": the row leaves the table" if result in (BUILD_ERROR, LINE_GONE) else ""
        print("  {} {}{}".format(name, result, advice))
    print("results in " + os.path.relpath(os.path.join(build_dir, "results.tsv"), ROOT))
    return 1 if failing else 0


if __name__ == "__main__":
    sys.exit(main())
