#!/usr/bin/env python3
# =============================================================================
# draw_mutants.py
# Draws mutant lines with shuf and picks their faults
# =============================================================================

import argparse
import hashlib
import os
import random
import re
import subprocess
import sys
import tempfile

ROOT = os.path.normpath(os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", ".."))
TABLE = os.path.join(ROOT, "dv", "mutants", "mutants.tsv")
LEFT_LINE = "# Rows that left the table:"

UNITS = {
    "rls": ["regs", "seq", "sweep", "delta", "hist", "fetch", "llr", "writer"],
    "rrs": ["rrs-regs", "rrs-intake", "rrs-sched", "rrs-levels", "rrs-cmd", "rrs-data",
            "rrs-soft"],
}

# Fault operators in their fixed order, each with the pattern of its site
OPERATORS = [
    ("eq_to_ne", r"(?<![=!<>])==(?!=)", "!="),
    ("ne_to_eq", r"!=(?!=)", "=="),
    ("and_to_or", r"&&", "||"),
    ("or_to_and", r"\|\|", "&&"),
    ("lt_to_le", r"(?<![<])<(?![<=])", "<="),
    ("gt_to_ge", r"(?<![>-])>(?![>=])", ">="),
    ("le_to_lt", r"<=", "<"),
    ("ge_to_gt", r"(?<![>])>=", ">"),
    ("add_to_sub", r"(?<=[\w)\]}] )\+(?= )|(?<=[\w)\]}])\+(?=[\w(])", "-"),
    ("sub_to_add", r"(?<=[\w)\]}] )-(?= )|(?<=[\w)\]}])-(?=[\w(])", "+"),
    ("one_to_zero", r"1'b1", "1'b0"),
    ("zero_to_one", r"1'b0", "1'b1"),
    ("fill_zero_one", r"(?<![\w'])'0\b", "'1"),
    ("fill_one_zero", r"(?<![\w'])'1\b", "'0"),
    ("drop_not", r"!(?!=)", ""),
    ("drop_invert", r"~(?![&|^])", ""),
    ("bitand_to_or", r"(?<=[\w)\]}] )&(?= )", "|"),
    ("bitor_to_and", r"(?<=[\w)\]}] )\|(?= )", "&"),
    ("swap_ternary", r"\?", None),
]

# Left alone inside a part select or index, where a fault only moves a field
ARITHMETIC = {"add_to_sub", "sub_to_add", "lt_to_le", "gt_to_ge", "le_to_lt", "ge_to_gt"}

# Words of an assigned name that make its line control logic
CONTROL_WORDS = set("""
    state valid ready busy done start stop idle grant req ack full empty abort fire flush pending
    credit push pop load clear wait timer active hold drain last first issue release accept run
    ran stall error irq flight hit ok room decide reached count counter index ptr left remaining
    beat beats posted take found mapped hazard loading""".split())

DECLARATION = re.compile(r"^\s*(logic|wire|reg|bit|int|integer|genvar|localparam|parameter|"
                         r"typedef|import|input|output|inout)\b")
SKIPPED = re.compile(r"^\s*(module|endmodule|function|task|endfunction|endtask|always_ff|"
                     r"always_comb|endcase|for|`\w+|\)|\.\w+\s*\()|^\s*if \(!rst_n\) begin$")
BRACKETED = re.compile(r"\([^()]*\)|\[[^\[\]]*\]")
CONDITION = re.compile(r"\b(if|case)\s*\(")
TARGET = re.compile(r"^\s*(?:end\s+)?(?:else\s+)?(?:assign\s+)?([\w.\[\]:' +-]+?)\s*(?:<=|=)[^=]")


def code_lines(text):
    """Source lines with // comments cut off and /* */ comments blanked."""
    text = re.sub(r"/\*.*?\*/", lambda match: "\n" * match.group(0).count("\n"), text, flags=re.S)
    return [line.split("//")[0].rstrip() for line in text.split("\n")]


def ternary_swap(code, question):
    """The line with the two arms of the ?: at offset question swapped, or None."""
    depth, colon, end = 0, None, len(code)
    for index in range(question + 1, len(code)):
        char = code[index]
        depth += (char in "([{") - (char in ")]}")
        if depth < 0 or (depth == 0 and char in ";," and colon is not None):
            end = index
            break
        if depth == 0 and char in "?:" and colon is None:
            if char == "?":
                return None
            colon = index
    if colon is None or not code[question + 1:colon].strip() or not code[colon + 1:end].strip():
        return None
    return "{}? {} : {}{}".format(code[:question], code[colon + 1:end].strip(),
                                  code[question + 1:colon].strip(), code[end:])


def fault_sites(code):
    """Map of operator name to the faulty versions of one code line."""
    sites = {}
    for name, pattern, new in OPERATORS:
        for match in re.finditer(pattern, code):
            start, end = match.span()
            # The first <= outside brackets with no = before it assigns
            outside = code[:start]
            while BRACKETED.search(outside):
                outside = BRACKETED.sub("", outside)
            if (name == "le_to_lt" and "=" not in outside and "(" not in outside) or \
                    (name in ARITHMETIC and code[:start].count("[") != code[:start].count("]")):
                continue
            changed = ternary_swap(code, start) if new is None else \
                code[:start] + new + code[end:]
            if changed is not None:
                sites.setdefault(name, []).append(changed)
    return sites


def git(*arguments):
    return subprocess.run(["git", "-C", ROOT] + list(arguments), check=True, capture_output=True,
                          text=True).stdout


def unit_folder(unit):
    """RTL folder of a unit; the sequencer's units sit under rtl/rrs."""
    return "rtl/rrs/{}/".format(unit[4:]) if unit.startswith("rrs-") else "rtl/{}/".format(unit)


def candidates(revision, units):
    """Every line with a fault site in the hand-written modules of the units."""
    pool = []
    for unit in units:
        for path in sorted(git("ls-tree", "--name-only", revision, unit_folder(unit)).split()):
            text = git("show", "{}:{}".format(revision, path)) if path.endswith(".sv") else ""
            if not text or re.search(r"^(\s*package\b|// Generated by)", text, re.M):
                continue
            target, skipping = None, False
            for number, code in enumerate(code_lines(text), start=1):
                if skipping or DECLARATION.match(code):
                    skipping = not code.endswith(";")
                    continue
                if SKIPPED.match(code):
                    continue
                found = TARGET.match(code)
                target = found.group(1).lower() if found else target
                words = set(re.split(r"[^a-z0-9]+", re.sub(r"\[.*?\]", "", target or "")))
                control = CONDITION.search(code) or CONTROL_WORDS.intersection(words)
                pool.append({"unit": unit, "file": path, "line": number, "code": code.strip(),
                             "class": "control" if control else "data",
                             "sites": fault_sites(code)})
    return [entry for entry in pool if entry["sites"]]


def shuf_pick(entries, count, seed, label):
    """count entries drawn by shuf, whose random bytes come from the seed."""
    with tempfile.NamedTemporaryFile() as source:
        source.write(b"".join(hashlib.sha256("{}/{}/{}".format(seed, label, block).encode())
                              .digest() for block in range(4096)))
        source.flush()
        listing = "".join("{}\n".format(index) for index in range(len(entries)))
        picked = subprocess.run(["shuf", "-n", str(count), "--random-source=" + source.name],
                                input=listing, check=True, capture_output=True,
                                text=True).stdout.split()
    return [entries[int(index)] for index in picked]


def main():
    parser = argparse.ArgumentParser(description="Draw one-line RTL mutants with shuf.")
    parser.add_argument("--seed", required=True, help="name of the draw, new for every draw")
    parser.add_argument("--control", type=int, default=15, help="control rows to draw")
    parser.add_argument("--data", type=int, default=15, help="data rows to draw")
    parser.add_argument("--revision", default="HEAD", help="commit whose sources are drawn")
    parser.add_argument("--block", choices=sorted(UNITS), default="rls",
                        help="block whose units are drawn")
    parser.add_argument("--dry-run", action="store_true", help="print the rows only")
    args = parser.parse_args()

    with open(TABLE, encoding="utf-8") as handle:
        text = handle.read().splitlines()
    table = [line.split("\t") for line in text if not line.startswith("#")]
    rows = [dict(zip(table[0], fields)) for fields in table[1:]]
    left = [name for line in text if line.startswith(LEFT_LINE)
            for name in line[len(LEFT_LINE):].split()]
    if any(row["draw"] == args.seed for row in rows):
        sys.exit("draw: seed {} was drawn before".format(args.seed))

    # Lines of earlier rows stay out of the pool, wherever they have moved
    taken = {(row["file"], row["old"]) for row in rows}
    pool = [entry for entry in candidates(args.revision, UNITS[args.block])
            if (entry["file"], entry["code"]) not in taken]
    drawn = []
    for name in ("control", "data"):
        entries = [entry for entry in pool if entry["class"] == name]
        drawn += shuf_pick(entries, getattr(args, name), args.seed, name)

    # One operator of the fixed list, then one of its sites on the line
    # Numbers of rows that left the table are not given again
    next_id = 1 + max([int(name[1:]) for name in [row["id"] for row in rows] + left] or [0])
    lines = []
    for offset, entry in enumerate(drawn):
        rng = random.Random("{}/{}/{}".format(args.seed, entry["file"], entry["line"]))
        operator = rng.choice([name for name, _, _ in OPERATORS if name in entry["sites"]])
        fields = ["M{:02d}".format(next_id + offset), entry["unit"], entry["file"],
                  str(entry["line"]), entry["class"], operator, entry["code"],
                  rng.choice(entry["sites"][operator]).strip(), "test-" + entry["unit"],
                  args.seed, "-"]
        lines.append("\t".join(fields) + "\n")
    with open(os.devnull if args.dry_run else TABLE, "a", encoding="utf-8") as handle:
        handle.writelines(lines)
    sys.stdout.writelines(lines)
    return 0


if __name__ == "__main__":
    sys.exit(main())
