#!/usr/bin/env python3
# =============================================================================
# draw_mutants.py
# Draws mutant lines and picks their faults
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
TABLE = os.path.join("dv", "mutants", "mutants.tsv")

# -----------------------------------------------------------------------------
# Units, sources and draw sizes
# -----------------------------------------------------------------------------
UNITS = ["regs", "seq", "sweep", "delta", "hist", "fetch", "llr", "writer"]

# Generated constant tables are not hand-written logic
EXCLUDED_FILES = {"rtl/llr/ryg_log2_rom.sv", "rtl/llr/ryg_log2_corr_rom.sv"}

DEFAULT_SEED = "rayong-rls-mutants-1"
DEFAULT_COUNT = {"control": 15, "data": 15}

COLUMNS = ["id", "unit", "file", "line", "class", "operator", "old", "new", "test", "draw",
           "waiver"]

TABLE_HEADER = (
    "# Deliberate test bugs. Each row is a one-line fault that is applied only to a\n"
    "# copy of the sources under the build folder, never to the product RTL.\n"
    "# Rows are added by draw_mutants.py and removed only when they do not build or\n"
    "# their line is gone. A waiver holds its reason, and at most two rows have one.\n"
)

# -----------------------------------------------------------------------------
# Fault operators, in their fixed order
# -----------------------------------------------------------------------------
OPERATORS = [
    "eq_to_ne",        # == to !=
    "ne_to_eq",        # != to ==
    "and_to_or",       # && to ||
    "or_to_and",       # || to &&
    "lt_to_le",        # < to <=
    "gt_to_ge",        # > to >=
    "le_to_lt",        # <= to <, comparisons only
    "ge_to_gt",        # >= to >
    "add_to_sub",      # binary + to -
    "sub_to_add",      # binary - to +
    "one_to_zero",     # 1'b1 to 1'b0
    "zero_to_one",     # 1'b0 to 1'b1
    "fill_zero_one",   # '0 to '1
    "fill_one_zero",   # '1 to '0
    "drop_not",        # drop a logical !
    "drop_invert",     # drop a bitwise ~
    "bitand_to_or",    # binary & to |
    "bitor_to_and",    # binary | to &
    "swap_ternary",    # swap the two arms of a ?:
]

SIMPLE_REPLACE = {
    "eq_to_ne": ("==", "!="),
    "ne_to_eq": ("!=", "=="),
    "and_to_or": ("&&", "||"),
    "or_to_and": ("||", "&&"),
    "lt_to_le": ("<", "<="),
    "gt_to_ge": (">", ">="),
    "le_to_lt": ("<=", "<"),
    "ge_to_gt": (">=", ">"),
    "add_to_sub": ("+", "-"),
    "sub_to_add": ("-", "+"),
    "one_to_zero": ("1'b1", "1'b0"),
    "zero_to_one": ("1'b0", "1'b1"),
    "fill_zero_one": ("'0", "'1"),
    "fill_one_zero": ("'1", "'0"),
    "drop_not": ("!", ""),
    "drop_invert": ("~", ""),
    "bitand_to_or": ("&", "|"),
    "bitor_to_and": ("|", "&"),
}

# -----------------------------------------------------------------------------
# Control and data words of assignment targets
# -----------------------------------------------------------------------------
# Handshakes, conditions and state win over data words, and data words win over
# the counter words, so bin_count is data and beat_count is control.
STRONG_CONTROL_WORDS = {
    "state", "st", "valid", "ready", "busy", "done", "start", "stop", "en", "enable", "idle",
    "grant", "req", "request", "ack", "full", "empty", "abort", "halt", "halted", "take",
    "fire", "flush", "pend", "pending", "credit", "phase", "step", "push", "pop", "load",
    "clear", "kick", "go", "wait", "timer", "timeout", "watchdog", "live", "active", "hold",
    "drain", "acquire", "owned", "last", "first", "commit", "issue", "issued", "release",
    "launch", "accept", "run", "end", "finish", "stall", "lock", "locked", "error", "err",
    "irq", "status", "stopped", "flight", "armed", "cut", "known", "fresh", "stray",
    "overflow", "hit", "match", "do", "ok", "room", "hazard", "advance", "stale", "marker",
    "settled", "offer", "resume", "posted", "free", "allowed", "more", "any", "good", "drop",
    "pick", "final", "used", "present", "restore", "change", "retire", "refused", "decide",
    "decided", "reached", "drained", "ran", "aborting", "received", "released", "selected",
    "reading", "loading", "failed", "fail", "cleared", "found", "discard", "store", "wanted",
    "pslverr", "slverr", "open", "outstanding", "owner", "requester", "move", "recent",
}
STRONG_CONTROL_SUFFIXES = ("valid", "ready", "last", "busy", "done")

DATA_WORDS = {
    "bin", "bins", "hist", "popcount", "sum", "total", "llr", "log", "log2", "mant",
    "mantissa", "frac", "fraction", "data", "word", "wdata", "rdata", "addr", "address",
    "value", "corr", "conducting", "cell", "cells", "conduct", "result", "masks", "mask",
    "flip", "kind", "raw", "lane", "byte", "bytes", "offset", "code", "payload", "diff",
    "ratio", "exp", "exponent", "seg", "segment", "record", "class", "bits", "level",
    "window", "row", "column", "magnitude", "sign", "field", "weight", "base",
}

COUNTER_WORDS = {
    "count", "cnt", "counter", "index", "idx", "ptr", "pointer", "tag", "pair", "taken",
    "beats", "remaining", "left", "next", "age", "repeat", "walk", "slot", "slots",
    "reserve", "write", "read", "head", "tail", "sel", "select", "turn", "cycle", "cycles",
    "beat", "sent", "reads", "page", "pages",
}

KEYWORDS = {"if", "else", "begin", "end", "case", "assign", "return", "for", "default"}

CONDITION_RE = re.compile(r"\b(if|case|casez|casex|while)\b")
DECLARATION_RE = re.compile(
    r"^\s*(logic|wire|reg|bit|int|integer|byte|shortint|longint|genvar|localparam|parameter|"
    r"typedef|import|input|output|inout|var|enum|struct|union)\b")
TYPED_DECLARATION_RE = re.compile(r"^\s*[A-Za-z_]\w*_[te](\s*\[[^\]]*\])*\s+[A-Za-z_]\w*\b")
SKIP_LINE_RE = re.compile(
    r"^\s*(function|task|endfunction|endtask|always_ff|always_latch|endmodule|endcase|"
    r"endgenerate|generate|`\w+)\b")
FOR_RE = re.compile(r"^\s*for\s*\(")
RESET_RE = re.compile(r"^\s*if\s*\(\s*!\s*rst_n\s*\)\s*begin$")

TOKEN_RE = re.compile(
    r"\s+|"
    r"\"(?:\\.|[^\"])*\"|"
    r"\d*'[sS]?[bBoOdDhH]\s*[0-9a-fA-FxXzZ_?]+|"
    r"'[01xXzZ]\b|"
    r"[0-9][0-9_]*(?:\.[0-9]+)?|"
    r"\$?[A-Za-z_][\w$]*|"
    r"<<<|>>>|===|!==|==|!=|<=|>=|&&|\|\||<<|>>|->|\+:|-:|::|\+\+|--|\+=|-=|~&|~\||~\^|\^~|"
    r".")


# =============================================================================
# Tokens and fault sites of one code line
# =============================================================================
def tokenize(code):
    tokens = []
    for match in TOKEN_RE.finditer(code):
        text = match.group(0)
        if not text.isspace():
            tokens.append((text, match.start(), match.end()))
    return tokens


def is_operand_end(token):
    text = token[0]
    return bool(re.match(r"^[\w$']", text)) or text in (")", "]", "}")


def bracket_ranges(tokens):
    """Per token: True inside a part select or a constant index, where faults only move bits."""
    inside = [False] * len(tokens)
    stack = []
    for index, (text, _, _) in enumerate(tokens):
        if text == "[":
            stack.append(index)
        elif text == "]" and stack:
            start = stack.pop()
            depth = 0
            ranged = False
            for inner in range(start + 1, index):
                inner_text = tokens[inner][0]
                if inner_text in ("[", "(", "{"):
                    depth += 1
                elif inner_text in ("]", ")", "}"):
                    depth -= 1
                elif depth == 0 and inner_text in (":", "+:", "-:"):
                    ranged = True
            constant = all(re.match(r"^[A-Z$]", tokens[inner][0])
                           for inner in range(start + 1, index)
                           if re.match(r"^[A-Za-z_$]", tokens[inner][0]))
            if ranged or constant:
                for inner in range(start + 1, index):
                    inside[inner] = True
    return inside


def is_lvalue(tokens, code, first, last):
    """True when the code between offsets first and last is an assignment target."""
    inner = [token for token in tokens if token[1] >= first and token[2] <= last]
    if not inner or not re.match(r"^[A-Za-z_{]", inner[0][0]) or inner[0][0] in KEYWORDS:
        return False
    depth = 0
    for text, _, _ in inner:
        if text in ("[", "{", "("):
            depth += 1
        elif text in ("]", "}", ")"):
            depth -= 1
        elif depth == 0 and text != "." and not re.match(r"^[A-Za-z_]\w*$", text):
            return False
        elif depth == 0 and text in KEYWORDS:
            return False
    return depth == 0


def nonblocking_index(tokens, code):
    """Index of the token that is a nonblocking assignment operator, or None."""
    depth = 0
    prefix_start = 0
    for index, (text, start, end) in enumerate(tokens):
        if text in ("(", "[", "{"):
            depth += 1
        elif text in (")", "]", "}"):
            depth -= 1
            # A target follows the condition of an if on the same line
            if depth == 0 and text == ")":
                prefix_start = end
        elif depth == 0 and text in ("else", "begin", ":"):
            # Also a case label ends before its target
            prefix_start = end
        elif depth == 0 and text == "<=":
            return index if is_lvalue(tokens, code, prefix_start, start) else None
        elif depth == 0 and text in ("=", ";"):
            return None
    return None


def ternary_site(tokens, code, question):
    """Spans of the two arms of the ?: at token index question, or None."""
    depth = 0
    colon = None
    for index in range(question + 1, len(tokens)):
        text = tokens[index][0]
        if text in ("(", "[", "{"):
            depth += 1
        elif text in (")", "]", "}"):
            if depth == 0:
                return None
            depth -= 1
        elif text == "?" and depth == 0:
            return None
        elif text == ":" and depth == 0:
            colon = index
            break
    if colon is None or colon == question + 1:
        return None
    depth = 0
    end = None
    for index in range(colon + 1, len(tokens)):
        text = tokens[index][0]
        if text in ("(", "[", "{"):
            depth += 1
        elif text in (")", "]", "}"):
            if depth == 0:
                end = index
                break
            depth -= 1
        elif depth == 0 and text in (";", ","):
            end = index
            break
    if end is None or end == colon + 1:
        return None
    first = (tokens[question + 1][1], tokens[colon - 1][2])
    second = (tokens[colon + 1][1], tokens[end - 1][2])
    return first, second


def fault_sites(code):
    """Map of operator name to the list of (start, end, replacement) sites of a line."""
    tokens = tokenize(code)
    ranged = bracket_ranges(tokens)
    assignment = nonblocking_index(tokens, code)
    sites = {name: [] for name in OPERATORS}
    for index, (text, start, end) in enumerate(tokens):
        previous = tokens[index - 1] if index > 0 else None
        binary = previous is not None and is_operand_end(previous)
        if text == "<=" and index == assignment:
            continue
        if text in ("+", "-", "&", "|") and (not binary or ranged[index]):
            continue
        if text in ("<", ">") and ranged[index]:
            continue
        if text == "!" or text == "~":
            if binary:
                continue
        for name, (old, new) in SIMPLE_REPLACE.items():
            if text == old:
                sites[name].append((start, end, new))
        if text == "?":
            arms = ternary_site(tokens, code, index)
            if arms is not None:
                (first_start, first_end), (second_start, second_end) = arms
                replacement = (code[second_start:second_end] + code[first_end:second_start] +
                               code[first_start:first_end])
                sites["swap_ternary"].append((first_start, second_end, replacement))
    return {name: found for name, found in sites.items() if found}


def apply_site(code, site):
    start, end, new = site
    return code[:start] + new + code[end:]


# =============================================================================
# Candidate lines of one file
# =============================================================================
def strip_comments(lines):
    """Code part of every line, with // and /* */ comments removed."""
    stripped = []
    in_block = False
    for line in lines:
        code = ""
        index = 0
        while index < len(line):
            if in_block:
                close = line.find("*/", index)
                if close < 0:
                    index = len(line)
                else:
                    in_block = False
                    index = close + 2
                continue
            if line.startswith("//", index):
                break
            if line.startswith("/*", index):
                in_block = True
                index += 2
                continue
            if line[index] == '"':
                close = index + 1
                while close < len(line) and line[close] != '"':
                    close += 2 if line[close] == "\\" else 1
                code += line[index:close + 1]
                index = close + 1
                continue
            code += line[index]
            index += 1
        stripped.append(code.rstrip())
    return stripped


def words_of(name):
    return [word for word in re.split(r"[^A-Za-z0-9]+", name.lower()) if word]


def name_class(name):
    leaf = re.sub(r"\[[^\]]*\]", "", name).split(".")[-1]
    for words in (words_of(leaf), words_of(re.sub(r"\[[^\]]*\]", "", name))):
        if any(word in STRONG_CONTROL_WORDS or word.endswith(STRONG_CONTROL_SUFFIXES)
               for word in words):
            return "control"
        if any(word in DATA_WORDS for word in words):
            return "data"
        if any(word in COUNTER_WORDS for word in words):
            return "control"
    return "data"


def statement_target(code):
    """Assignment target or port name that a statement line starts with, or None."""
    text = code.strip()
    text = re.sub(r"^(end\s+)?else\b\s*", "", text)
    text = re.sub(r"^begin\b\s*", "", text)
    port = re.match(r"^\.([A-Za-z_]\w*)\s*\(", text)
    if port:
        return port.group(1)
    assign = re.match(r"^assign\s+(.*?)\s*=(?!=)", text)
    if assign:
        return assign.group(1)
    label = re.match(r"^[A-Za-z_][\w']*(?:\s*,\s*[A-Za-z_][\w']*)*\s*:(?!:)\s*(.*)$", text)
    if label and "?" not in text.split(":")[0]:
        text = label.group(1)
    target = re.match(
        r"^((?:\{[^{}]*\}|[A-Za-z_]\w*(?:\s*\[[^\]]*\])*(?:\.[A-Za-z_]\w*(?:\s*\[[^\]]*\])*)*))"
        r"\s*(<=|=(?!=))", text)
    if target:
        return target.group(1)
    return None


def candidates_of(path, unit):
    with open(os.path.join(ROOT, path), encoding="utf-8") as handle:
        lines = handle.read().split("\n")
    codes = strip_comments(lines)
    found = []

    in_module = False
    in_header = False
    header_depth = 0
    header_paren = False
    in_declaration = False
    in_parameters = False
    in_condition = False
    condition_depth = 0
    statement_open = False
    statement_class = None

    for number, code in enumerate(codes, start=1):
        text = code.strip()
        if not text:
            continue

        # Module header and body
        if re.match(r"^(module|macromodule)\b", text):
            in_module = True
            in_header = True
            header_depth = 0
            header_paren = False
        if not in_module:
            continue
        if in_header:
            header_depth += text.count("(") - text.count(")")
            header_paren = header_paren or "(" in text
            if header_depth <= 0 and text.endswith(";") and (header_paren or
                                                             text.startswith("module")):
                in_header = False
            continue
        if re.match(r"^endmodule\b", text):
            in_module = False
            continue

        # Declarations and instance parameters
        if in_declaration:
            if text.endswith(";"):
                in_declaration = False
            continue
        if (DECLARATION_RE.match(text) or TYPED_DECLARATION_RE.match(text)) and not statement_open:
            if not text.endswith(";"):
                in_declaration = True
            continue
        if re.match(r"^[A-Za-z_]\w*\s*#\s*\($", text):
            in_parameters = True
            continue
        if in_parameters:
            if text.startswith(")"):
                in_parameters = False
            continue
        if SKIP_LINE_RE.match(text) or FOR_RE.match(text) or RESET_RE.match(text):
            statement_open = False
            continue

        # Statement tracking across continuation lines
        starts_statement = not statement_open
        target = statement_target(text) if starts_statement else None
        conditional = bool(CONDITION_RE.search(text)) or in_condition
        if CONDITION_RE.search(text):
            match = CONDITION_RE.search(text)
            tail = text[match.end():]
            condition_depth = tail.count("(") - tail.count(")")
            in_condition = condition_depth > 0
        elif in_condition:
            condition_depth += text.count("(") - text.count(")")
            in_condition = condition_depth > 0

        if starts_statement:
            if target is not None:
                statement_class = name_class(target)
            else:
                statement_class = "data"
        line_class = "control" if conditional else statement_class

        ends = (text.endswith(";") or text.endswith("begin") or text.endswith("end") or
                text.endswith(",") or text.endswith("),") or text.endswith(");") or
                re.search(r"\bbegin\s*:\s*\w+$", text) is not None or
                re.match(r"^[\w']+(\s*,\s*[\w']+)*\s*:$", text) is not None or
                text == "default:" or
                re.match(r"^(unique\s+|priority\s+)?case[zx]?\s*\(.*\)$", text) is not None)
        if in_condition:
            statement_open = True
        else:
            statement_open = not ends

        sites = fault_sites(code)
        if not sites:
            continue
        found.append({
            "unit": unit,
            "file": path,
            "line": number,
            "class": line_class,
            "code": code,
            "sites": sites,
        })
    return found


def unit_files(unit):
    directory = os.path.join(ROOT, "rtl", unit)
    files = []
    for name in sorted(os.listdir(directory)):
        path = "rtl/{}/{}".format(unit, name)
        if not name.endswith(".sv") or path in EXCLUDED_FILES:
            continue
        with open(os.path.join(ROOT, path), encoding="utf-8") as handle:
            if re.search(r"^\s*package\b", handle.read(), re.MULTILINE):
                continue
        files.append(path)
    return files


def candidates(units):
    pools = {}
    for unit in units:
        pool = []
        for path in unit_files(unit):
            pool.extend(candidates_of(path, unit))
        pools[unit] = pool
    return pools


# =============================================================================
# Draw
# =============================================================================
def random_source(seed, label, directory):
    """A byte stream file for shuf --random-source, fixed by the seed and pool."""
    path = os.path.join(directory, "random-" + re.sub(r"\W", "_", label))
    with open(path, "wb") as handle:
        for counter in range(4096):
            handle.write(hashlib.sha256("{}/{}/{}".format(seed, label, counter).encode()).digest())
    return path


def apportion(total, weights, floor, caps):
    """Largest-remainder share of total by weight, each at least floor and at most its cap.

    Ties go to the unit listed first.
    """
    shares = {key: min(floor, caps[key]) for key in weights}
    while True:
        left = total - sum(shares.values())
        open_keys = [key for key in weights if shares[key] < caps[key] and weights[key] > 0]
        if left <= 0 or not open_keys:
            break
        weight = sum(weights[key] for key in open_keys)
        exact = {key: left * weights[key] / weight for key in open_keys}
        grown = False
        for key in open_keys:
            step = min(int(exact[key]), caps[key] - shares[key])
            shares[key] += step
            grown = grown or step > 0
        left = total - sum(shares.values())
        ranked = sorted(open_keys, key=lambda key: -(exact[key] - int(exact[key])))
        for key in ranked:
            if left == 0:
                break
            if shares[key] < caps[key]:
                shares[key] += 1
                left -= 1
                grown = True
        if not grown:
            break
    if sum(shares.values()) != total:
        raise SystemExit("draw: cannot spread {} rows over the pools".format(total))
    return shares


def shuf_pick(entries, count, seed, label, directory):
    if count == 0:
        return []
    listing = os.path.join(directory, "pool-" + re.sub(r"\W", "_", label))
    with open(listing, "w", encoding="utf-8") as handle:
        for entry in entries:
            handle.write("{}:{}\n".format(entry["file"], entry["line"]))
    source = random_source(seed, label, directory)
    output = subprocess.run(["shuf", "-n", str(count), "--random-source=" + source, listing],
                            check=True, capture_output=True, text=True).stdout.split()
    keyed = {"{}:{}".format(entry["file"], entry["line"]): entry for entry in entries}
    return [keyed[key] for key in output]


def pick_fault(entry, seed):
    rng = random.Random("{}/{}/{}".format(seed, entry["file"], entry["line"]))
    names = [name for name in OPERATORS if name in entry["sites"]]
    name = rng.choice(names)
    site = rng.choice(entry["sites"][name])
    return name, site


def read_table(path):
    rows = []
    if not os.path.exists(path):
        return rows
    with open(path, encoding="utf-8") as handle:
        header = None
        for line in handle:
            line = line.rstrip("\n")
            if not line or line.startswith("#"):
                continue
            fields = line.split("\t")
            if header is None:
                header = fields
                continue
            rows.append(dict(zip(header, fields)))
    return rows


def write_table(path, rows):
    with open(path, "w", encoding="utf-8") as handle:
        handle.write(TABLE_HEADER)
        handle.write("\t".join(COLUMNS) + "\n")
        for row in rows:
            handle.write("\t".join(str(row.get(column, "")) for column in COLUMNS) + "\n")


def draw(pools, seed, counts, taken):
    """Rows of one draw: units share the rows by their candidate lines, then the data rows."""
    free = {unit: [entry for entry in pool if (entry["file"], entry["line"]) not in taken]
            for unit, pool in pools.items()}
    by_class = {line_class: {unit: [entry for entry in free[unit]
                                    if entry["class"] == line_class] for unit in free}
                for line_class in ("control", "data")}
    total = counts["control"] + counts["data"]
    sizes = {unit: len(free[unit]) for unit in free}
    shares = apportion(total, sizes, 1 if total >= len(free) else 0, sizes)
    data_caps = {unit: min(shares[unit], len(by_class["data"][unit])) for unit in free}
    data_shares = apportion(counts["data"], shares, 0, data_caps)
    quota = {
        "data": data_shares,
        "control": {unit: shares[unit] - data_shares[unit] for unit in free},
    }

    rows = []
    with tempfile.TemporaryDirectory() as directory:
        for line_class in ("control", "data"):
            for unit in free:
                entries = by_class[line_class][unit]
                if quota[line_class][unit] > len(entries):
                    raise SystemExit("draw: {} has {} {} lines, {} wanted".format(
                        unit, len(entries), line_class, quota[line_class][unit]))
                label = "{}-{}".format(unit, line_class)
                for entry in shuf_pick(entries, quota[line_class][unit], seed, label, directory):
                    name, site = pick_fault(entry, seed)
                    rows.append({
                        "unit": unit,
                        "file": entry["file"],
                        "line": entry["line"],
                        "class": line_class,
                        "operator": name,
                        "old": entry["code"].strip(),
                        "new": apply_site(entry["code"], site).strip(),
                        "test": "test-" + unit,
                        "draw": seed,
                        "waiver": "-",
                    })
    order = {unit: index for index, unit in enumerate(UNITS)}
    rows.sort(key=lambda row: (order[row["unit"]], row["file"], row["line"]))
    return rows


# =============================================================================
# Main
# =============================================================================
def main():
    parser = argparse.ArgumentParser(description="Draw one-line RTL mutants with shuf.")
    parser.add_argument("--seed", default=DEFAULT_SEED, help="named seed of the draw")
    parser.add_argument("--control", type=int, default=DEFAULT_COUNT["control"])
    parser.add_argument("--data", type=int, default=DEFAULT_COUNT["data"])
    parser.add_argument("--units", nargs="*", default=UNITS, help="units to draw from")
    parser.add_argument("--table", default=os.path.join(ROOT, TABLE))
    parser.add_argument("--add", action="store_true",
                        help="append a later draw to an existing table")
    parser.add_argument("--dry-run", action="store_true", help="print the draw only")
    parser.add_argument("--pools", action="store_true", help="print the candidate lines")
    args = parser.parse_args()

    for unit in args.units:
        if unit not in UNITS:
            parser.error("unknown unit " + unit)
    pools = candidates(args.units)

    if args.pools:
        for unit in args.units:
            for entry in pools[unit]:
                print("{}\t{}:{}\t{}\t{}\t{}".format(unit, entry["file"], entry["line"],
                                                     entry["class"], ",".join(entry["sites"]),
                                                     entry["code"].strip()))
        for unit in args.units:
            control = sum(1 for entry in pools[unit] if entry["class"] == "control")
            print("# {:8s} control {:4d} data {:4d}".format(unit, control,
                                                              len(pools[unit]) - control))
        return 0

    existing = read_table(args.table)
    if existing and not args.add and not args.dry_run:
        print("draw: {} exists, and a later draw only adds rows (use --add with a new seed)"
              .format(args.table), file=sys.stderr)
        return 1
    if args.add and any(row["draw"] == args.seed for row in existing):
        print("draw: seed {} has already been drawn".format(args.seed), file=sys.stderr)
        return 1

    taken = {(row["file"], int(row["line"])) for row in existing}
    rows = draw(pools, args.seed, {"control": args.control, "data": args.data}, taken)
    next_id = 1 + max([int(row["id"][1:]) for row in existing] or [0])
    for offset, row in enumerate(rows):
        row["id"] = "M{:02d}".format(next_id + offset)

    if args.dry_run:
        for row in rows:
            print("\t".join(str(row[column]) for column in COLUMNS))
        return 0
    write_table(args.table, existing + rows)
    print("draw: {} rows added with seed {}".format(len(rows), args.seed))
    return 0


if __name__ == "__main__":
    sys.exit(main())
