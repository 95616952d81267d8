#!/usr/bin/env python3
# =============================================================================
# coverage.py
# Exclusions, RTL figures and cover point check
# =============================================================================

import argparse
import collections
import os
import re
import sys

# One point a line of the merged data, its keys split by \x01 and \x02
POINT = re.compile(r"C '\x01(.*)' (\d+)")
PLAN_COVER = re.compile(r"``(c_[a-z0-9_]+)``")
SELECTOR = re.compile(r"(?:(\d+)(?:-(\d+))?:)?/(.+)/(?:@(\w+))?")
KINDS = ("line", "branch")


# -----------------------------------------------------------------------------
# Inputs
# -----------------------------------------------------------------------------
def read_points(path):
    points = []
    with open(path, encoding="utf-8") as handle:
        for number, text in enumerate(handle, 1):
            if text.startswith("#"):
                continue
            match = POINT.fullmatch(text.rstrip("\n"))
            if not match:
                raise ValueError(f"{path}:{number}: unparsed line")
            keys = dict(pair.split("\x02", 1) for pair in match.group(1).split("\x01"))
            points.append((keys, int(match.group(2))))
    return points


def read_sources(path):
    with open(path, encoding="utf-8") as handle:
        return handle.read().splitlines()


def read_list(path):
    with open(path, encoding="utf-8") as handle:
        return [os.path.normpath(line.strip()) for line in handle
                if line.strip() and not line.lstrip().startswith(("#", "//"))]


def read_exclusions(path):
    exclusions = []
    with open(path, encoding="utf-8") as handle:
        for number, text in enumerate(handle, 1):
            if not text.strip() or text.lstrip().startswith("#"):
                continue
            fields = text.split(None, 2)
            match = SELECTOR.fullmatch(fields[1]) if len(fields) == 3 else None
            if not match:
                raise ValueError(f"{path}:{number}: expected FILE SELECTOR REASON")
            first, last, pattern, kind = match.groups()
            exclusions.append({
                "where": f"{path}:{number}", "file": fields[0], "kind": kind,
                "first": int(first) if first else None,
                "last": int(last or first) if first else None,
                "pattern": re.compile(pattern),
                "reason": fields[2].strip(), "matched": 0})
    return exclusions


# -----------------------------------------------------------------------------
# Exclusions
# -----------------------------------------------------------------------------
def stale(exclusion, sources):
    """A line selector whose lines no longer hold its pattern."""
    if exclusion["first"] is None:
        return False
    text = sources.get(exclusion["file"], [])
    return not all(line <= len(text) and exclusion["pattern"].search(text[line - 1])
                   for line in range(exclusion["first"], exclusion["last"] + 1))


def excludes(exclusion, path, line, comment, sources):
    if path != exclusion["file"] or exclusion["kind"] not in (None, comment):
        return False
    if exclusion["first"] is not None:
        return exclusion["first"] <= line <= exclusion["last"]
    text = sources.get(path, [])
    return line <= len(text) and bool(exclusion["pattern"].search(text[line - 1]))


# -----------------------------------------------------------------------------
# Report
# -----------------------------------------------------------------------------
def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def report(args):
    failures = []
    cover_files = set(read_list(args.cover_list))
    exclusions = read_exclusions(args.exclusions)

    # Points of every instance summed onto their source point
    rtl = collections.Counter()
    covers = collections.Counter()
    for keys, count in read_points(args.merged):
        path = os.path.normpath(os.path.relpath(keys.get("f", ""), args.root))
        kind = keys.get("t")
        if kind == "user" and path in cover_files:
            covers[keys.get("o", "")] += count
        elif kind in KINDS and path.startswith("rtl/") and not path.startswith("rtl/chk/"):
            rtl[(path, int(keys["l"]), keys.get("n", ""), kind, keys.get("o", ""))] += count

    sources = {path: read_sources(os.path.join(args.root, path))
               for path in {key[0] for key in rtl} | {exc["file"] for exc in exclusions}
               if os.path.exists(os.path.join(args.root, path))}

    # Exclusions, each matching at least one point
    excluded = set()
    for key, count in rtl.items():
        for exclusion in exclusions:
            if excludes(exclusion, key[0], key[1], key[4], sources):
                exclusion["matched"] += 1
                excluded.add(key)
                if count:
                    failures.append(f"exclusion {exclusion['where']} covers a point that was "
                                    f"hit, {key[0]}:{key[1]}")
                break
    for exclusion in exclusions:
        if exclusion["file"] not in sources:
            failures.append(f"exclusion {exclusion['where']} names a missing file")
        elif stale(exclusion, sources):
            failures.append(f"exclusion {exclusion['where']} no longer matches its line")
        elif not exclusion["matched"]:
            failures.append(f"exclusion {exclusion['where']} matches no point")

    # Figures of each unit
    table = collections.defaultdict(lambda: {"line": [0, 0], "branch": [0, 0], "excluded": 0})
    uncovered = []
    for key, count in sorted(rtl.items()):
        unit = key[0].split("/")[1] if key[0].count("/") > 1 else "top"
        row = table[unit]
        if key in excluded:
            row["excluded"] += 1
            continue
        row[key[3]][0] += count > 0
        row[key[3]][1] += 1
        if not count:
            uncovered.append(key)
    total = {"line": [0, 0], "branch": [0, 0], "excluded": 0}
    for row in table.values():
        for kind in KINDS:
            total[kind] = [total[kind][0] + row[kind][0], total[kind][1] + row[kind][1]]
        total["excluded"] += row["excluded"]

    print(f"{'Unit':8} {'Lines':>22} {'Branches':>22} {'Excluded':>9}")
    for unit, row in sorted(table.items()) + [("total", total)]:
        cells = [f"{percent(*row[kind]):5.1f}% ({row[kind][0]}/{row[kind][1]})" for kind in KINDS]
        print(f"{unit:8} {cells[0]:>22} {cells[1]:>22} {row['excluded']:>9}")
    for path, line, column, kind, comment in uncovered:
        print(f"uncovered {path}:{line}:{column} {kind} {comment}")
    for kind in KINDS:
        if percent(*total[kind]) < args.minimum:
            failures.append(f"{kind} coverage {percent(*total[kind]):.1f}% is below "
                            f"{args.minimum:.0f}%")

    # Cover points of the test plan
    with open(args.plan, encoding="utf-8") as handle:
        planned = list(dict.fromkeys(PLAN_COVER.findall(handle.read())))
    if not planned:
        failures.append(f"{args.plan} names no cover point")
    for name in planned:
        state = "missing" if name not in covers else ("hit" if covers[name] else "NOT HIT")
        print(f"cover {name:36} {covers.get(name, 0):>10} {state}")
        if name not in covers:
            failures.append(f"cover point {name} of the test plan is not in the data")
        elif not covers[name]:
            failures.append(f"cover point {name} was not hit")
    for name in covers:
        if name not in planned:
            failures.append(f"cover point {name} of the checkers is not in the test plan")

    for failure in failures:
        print(f"FAIL coverage: {failure}")
    if failures:
        return 1
    print(f"PASS coverage: lines {percent(*total['line']):.1f}%, branches "
          f"{percent(*total['branch']):.1f}%, {len(planned)} cover points hit")
    return 0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("merged", help="data merged by verilator_coverage --write")
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--plan", required=True)
    parser.add_argument("--cover-list", required=True)
    parser.add_argument("--root", default=".")
    parser.add_argument("--minimum", type=float, default=90.0)
    args = parser.parse_args()
    try:
        return report(args)
    except (OSError, ValueError, KeyError) as error:
        print(f"FAIL coverage: {error}")
        return 1


if __name__ == "__main__":
    sys.exit(main())
