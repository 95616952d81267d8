#!/usr/bin/env python3
# =============================================================================
# coverage.py
# Coverage run list, merge, exclusions and report
# =============================================================================

import argparse
import collections
import os
import re
import shutil
import subprocess
import sys

# Verilator stores each point as 'key value' pairs split by these two bytes
PAIR_SPLIT = "\x01"
KEY_SPLIT = "\x02"
POINT = re.compile(r"^C '(.*)' (\d+)\s*$")
COVER_NAME = re.compile(r"``(c_[a-z0-9_]+)``")


# -----------------------------------------------------------------------------
# Test list
# -----------------------------------------------------------------------------
def read_tests(path):
    tests = []
    with open(path, encoding="utf-8") as handle:
        for number, line in enumerate(handle, 1):
            text = line.split("#", 1)[0].strip()
            if not text:
                continue
            fields = text.split()
            if len(fields) < 2 or not fields[1].isdigit():
                raise ValueError(f"{path}:{number}: expected NAME SEED [+plusargs]")
            tests.append((fields[0], int(fields[1]), fields[2:]))
    return tests


def top_dat_name(name, seed):
    return f"top-{name}-{seed}.dat"


def command_toplist(args):
    tests = read_tests(args.tests)
    if not tests:
        print(f"FAIL coverage: {args.tests} lists no test")
        return 1
    with open(args.out, "w", encoding="utf-8") as handle:
        handle.write("# Top-level runs of the coverage build, each writing its own database\n")
        for name, seed, plusargs in tests:
            dat = os.path.join(args.dat_dir, top_dat_name(name, seed))
            fields = [name, str(seed)] + plusargs + [f"+verilator+coverage+file+{dat}"]
            handle.write(" ".join(fields) + "\n")
    return 0


# -----------------------------------------------------------------------------
# Coverage databases
# -----------------------------------------------------------------------------
def parse_dat(path):
    points = []
    with open(path, encoding="utf-8", errors="replace") as handle:
        for line in handle:
            match = POINT.match(line)
            if not match:
                continue
            keys = {}
            for pair in match.group(1).split(PAIR_SPLIT):
                if KEY_SPLIT in pair:
                    key, value = pair.split(KEY_SPLIT, 1)
                    keys[key] = value
            points.append((keys, int(match.group(2))))
    return points


def relative(path, root):
    if os.path.isabs(path):
        path = os.path.relpath(path, root)
    return os.path.normpath(path)


def unit_of(path):
    parts = path.split("/")
    return parts[1] if len(parts) > 2 else "top"


def is_rtl(path):
    return path.startswith("rtl/") and not path.startswith("rtl/chk/") and path.endswith(".sv")


# -----------------------------------------------------------------------------
# Exclusions
# -----------------------------------------------------------------------------
class Exclusion:
    def __init__(self, path, selector, reason, where):
        self.path = path
        self.selector = selector
        self.reason = reason
        self.where = where
        self.matched = 0
        self.pattern = None
        self.first = self.last = None
        self.comment = None
        if "@" in selector:
            selector, self.comment = selector.rsplit("@", 1)
        match = re.fullmatch(r"(\d+)(?:-(\d+))?(?::/(.+)/)?|/(.+)/", selector)
        if not match:
            raise ValueError(f"{where}: selector '{selector}' is not LINE, FIRST-LAST, "
                             "LINE:/PATTERN/ or /PATTERN/, with an optional @POINT")
        if match.group(4):
            self.pattern = re.compile(match.group(4))
        else:
            self.first = int(match.group(1))
            self.last = int(match.group(2) or match.group(1))
            if match.group(3):
                self.pattern = re.compile(match.group(3))

    def stale(self, source):
        # A line selector with a pattern must still name the line it was written for
        if self.first is None or self.pattern is None:
            return False
        return not all(self.pattern.search(source(self.path, line))
                       for line in range(self.first, self.last + 1))

    def covers(self, path, line, comment, source):
        if path != self.path or (self.comment is not None and comment != self.comment):
            return False
        if self.first is not None:
            return self.first <= line <= self.last
        return bool(self.pattern.search(source(path, line)))


def read_exclusions(path):
    exclusions = []
    with open(path, encoding="utf-8") as handle:
        for number, line in enumerate(handle, 1):
            text = line.split("#", 1)[0].strip() if not line.lstrip().startswith("#") else ""
            if not text:
                continue
            fields = text.split(None, 2)
            where = f"{path}:{number}"
            if len(fields) < 3:
                raise ValueError(f"{where}: expected FILE LINES|/PATTERN/ REASON")
            exclusions.append(Exclusion(fields[0], fields[1], fields[2], where))
    return exclusions


class Sources:
    def __init__(self, root):
        self.root = root
        self.cache = {}

    def lines(self, path):
        if path not in self.cache:
            try:
                with open(os.path.join(self.root, path), encoding="utf-8") as handle:
                    self.cache[path] = handle.read().splitlines()
            except OSError:
                self.cache[path] = []
        return self.cache[path]

    def __call__(self, path, line):
        text = self.lines(path)
        return text[line - 1] if 0 < line <= len(text) else ""


# -----------------------------------------------------------------------------
# Report
# -----------------------------------------------------------------------------
def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def write_dat(path, points):
    with open(path, "w", encoding="utf-8") as handle:
        handle.write("# SystemC::Coverage-3\n")
        for keys, count in points:
            body = PAIR_SPLIT + PAIR_SPLIT.join(f"{key}{KEY_SPLIT}{value}"
                                                for key, value in keys.items())
            handle.write(f"C '{body}' {count}\n")


def read_file_list(path):
    with open(path, encoding="utf-8") as handle:
        return [os.path.normpath(line.strip()) for line in handle
                if line.strip() and not line.lstrip().startswith(("#", "//"))]


def plan_cover_points(path):
    with open(path, encoding="utf-8") as handle:
        names = COVER_NAME.findall(handle.read())
    return list(dict.fromkeys(names))


class Report:
    """Prints the report and keeps a copy for report.txt."""

    def __init__(self):
        self.lines = []

    def __call__(self, text=""):
        print(text)
        self.lines.append(text)

    def save(self, path):
        with open(path, "w", encoding="utf-8") as handle:
            handle.write("\n".join(self.lines) + "\n")


def command_report(args):
    out = Report()
    try:
        return report(args, out)
    finally:
        if os.path.isdir(args.out):
            out.save(os.path.join(args.out, "report.txt"))


def report(args, out):
    root = os.getcwd()
    sources = Sources(root)
    failures = []

    # Databases of every run
    expected = [os.path.join(args.dat_dir, top_dat_name(name, seed))
                for name, seed, _ in read_tests(args.tests)]
    expected += [os.path.join(args.dat_dir, f"unit-{unit}.dat") for unit in args.units]
    missing = [path for path in expected if not os.path.exists(path)]
    for path in missing:
        failures.append(f"no coverage database {path}, its run did not finish")
    present = [path for path in expected if os.path.exists(path)]
    if not present:
        out("FAIL coverage: no coverage database was written")
        return 1

    # Merge with the tool, then collapse instances onto source points
    merged_path = os.path.join(args.out, "merged.dat")
    if os.path.exists(merged_path):
        os.remove(merged_path)
    merge = subprocess.run([args.verilator_coverage, "--write", merged_path] + present,
                           capture_output=True, text=True, check=False)
    if merge.returncode != 0 or not os.path.exists(merged_path):
        out(f"FAIL coverage: verilator_coverage could not merge\n{merge.stdout}{merge.stderr}")
        return 1

    cover_files = read_file_list(args.cover_list)
    rtl = collections.OrderedDict()
    covers = collections.OrderedDict()
    for keys, count in parse_dat(merged_path):
        path = relative(keys.get("f", ""), root)
        kind = keys.get("t", "")
        if kind == "user" and path in cover_files:
            name = keys.get("o", "")
            covers[name] = covers.get(name, 0) + count
            continue
        if kind not in ("line", "branch") or not is_rtl(path):
            continue
        line = int(keys.get("l", "0"))
        key = (path, line, keys.get("n", ""), kind, keys.get("o", ""))
        if key not in rtl:
            rtl[key] = {"count": 0, "keys": keys}
        rtl[key]["count"] += count

    # Exclusions
    try:
        exclusions = read_exclusions(args.exclusions)
    except (OSError, ValueError) as error:
        out(f"FAIL coverage: exclusions: {error}")
        return 1
    excluded = {}
    for key in rtl:
        path, line, comment = key[0], key[1], key[4]
        for exclusion in exclusions:
            if not exclusion.stale(sources) and exclusion.covers(path, line, comment, sources):
                exclusion.matched += 1
                excluded[key] = exclusion
                break
    for exclusion in exclusions:
        if exclusion.stale(sources):
            failures.append(f"exclusion {exclusion.where} no longer matches its source line")
        elif not exclusion.matched:
            failures.append(f"exclusion {exclusion.where} matches no coverage point")

    # Per-unit figures
    table = collections.OrderedDict()
    uncovered = collections.OrderedDict()
    for key, point in rtl.items():
        path, line, _, kind, _ = key
        unit = unit_of(path)
        row = table.setdefault(unit, {"line": [0, 0], "branch": [0, 0], "excluded": 0})
        if key in excluded:
            row["excluded"] += 1
            continue
        hit = point["count"] > 0
        row[kind][1] += 1
        row[kind][0] += hit
        if not hit:
            uncovered.setdefault(unit, []).append(key)
    order = sorted(table, key=lambda unit: (unit == "top", unit))
    total = {"line": [0, 0], "branch": [0, 0], "excluded": 0}
    for unit in order:
        for group in ("line", "branch"):
            total[group][0] += table[unit][group][0]
            total[group][1] += table[unit][group][1]
        total["excluded"] += table[unit]["excluded"]

    # Filtered database, one point per source point, and its annotation
    filtered = []
    for key, point in rtl.items():
        if key in excluded:
            continue
        keys = dict(point["keys"])
        keys["h"] = keys.get("page", "").split("/", 1)[-1]
        keys["f"] = key[0]
        filtered.append((keys, point["count"]))
    filtered_path = os.path.join(args.out, "rtl.dat")
    write_dat(filtered_path, filtered)
    annotate_dir = os.path.join(args.out, "annotate")
    shutil.rmtree(annotate_dir, ignore_errors=True)
    annotate = subprocess.run([args.verilator_coverage, "--annotate", annotate_dir,
                               "--annotate-all", "--annotate-min", "1", filtered_path],
                              capture_output=True, text=True, check=False)
    with open(os.path.join(args.out, "annotate.log"), "w", encoding="utf-8") as handle:
        handle.write(annotate.stdout + annotate.stderr)
    if annotate.returncode != 0:
        failures.append("verilator_coverage could not annotate the sources")

    # Uncovered points, for the stimulus that is still missing
    with open(os.path.join(args.out, "uncovered.txt"), "w", encoding="utf-8") as handle:
        for unit in order:
            for path, line, column, kind, comment in uncovered.get(unit, []):
                text = sources(path, line).strip()
                handle.write(f"{unit:8} {path}:{line}:{column} {kind}/{comment}  {text}\n")

    # Table
    out("RTL coverage (rtl/ without checkers, instances merged onto source points)")
    out(f"{'unit':8} {'lines':>17} {'branches':>17} {'excluded':>9}")
    for unit in order + ["total"]:
        row = total if unit == "total" else table[unit]
        cells = []
        for group in ("line", "branch"):
            hit, count = row[group]
            cells.append(f"{percent(hit, count):6.1f}% {hit:4}/{count:<4}")
        out(f"{unit:8} {cells[0]:>17} {cells[1]:>17} {row['excluded']:>9}")
    out(f"uncovered points: {os.path.join(args.out, 'uncovered.txt')}, annotated sources: "
          f"{annotate_dir}")
    for unit in order:
        points = uncovered.get(unit, [])
        if points:
            shown = ", ".join(f"{line}" for _, line, _, _, _ in points[:args.show])
            more = f" and {len(points) - args.show} more" if len(points) > args.show else ""
            out(f"  {unit}: {len(points)} uncovered, lines {shown}{more}")

    line_pct = percent(*total["line"])
    branch_pct = percent(*total["branch"])
    if line_pct < args.minimum:
        failures.append(f"line coverage {line_pct:.1f}% is below {args.minimum:.0f}%")
    if branch_pct < args.minimum:
        failures.append(f"branch coverage {branch_pct:.1f}% is below {args.minimum:.0f}%")

    # Cover points of the test plan
    try:
        planned = plan_cover_points(args.plan)
    except OSError as error:
        planned = []
        failures.append(f"test plan: {error}")
    if not planned:
        failures.append(f"the test plan {args.plan} names no cover point")
    out("Cover points")
    for name in planned:
        hits = covers.get(name)
        state = "missing" if hits is None else ("HIT" if hits else "NOT HIT")
        out(f"  {name:40} {hits if hits is not None else '-':>10} {state}")
        if hits is None:
            failures.append(f"cover point {name} of the test plan is in no checker of "
                            f"{args.cover_list}")
        elif hits == 0:
            failures.append(f"cover point {name} was not hit")
    for name in covers:
        if name not in planned:
            failures.append(f"cover point {name} of the checkers is not in the test plan")
    hit_count = sum(1 for name in planned if covers.get(name))
    out(f"cover points: {hit_count} of {len(planned)} hit")

    for failure in failures:
        out(f"FAIL coverage: {failure}")
    if failures:
        return 1
    out(f"PASS coverage: lines {line_pct:.1f}%, branches {branch_pct:.1f}%, "
          f"{hit_count} cover points hit")
    return 0


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)

    toplist = sub.add_parser("toplist")
    toplist.add_argument("tests")
    toplist.add_argument("out")
    toplist.add_argument("dat_dir")

    report = sub.add_parser("report")
    report.add_argument("--tests", required=True)
    report.add_argument("--units", nargs="+", required=True)
    report.add_argument("--dat-dir", required=True)
    report.add_argument("--out", required=True)
    report.add_argument("--exclusions", required=True)
    report.add_argument("--plan", required=True)
    report.add_argument("--cover-list", required=True)
    report.add_argument("--verilator-coverage", default="verilator_coverage")
    report.add_argument("--minimum", type=float, default=90.0)
    report.add_argument("--show", type=int, default=12)

    args = parser.parse_args()
    try:
        if args.command == "toplist":
            return command_toplist(args)
        return command_report(args)
    except (OSError, ValueError) as error:
        print(f"FAIL coverage: {error}")
        return 1


if __name__ == "__main__":
    sys.exit(main())
