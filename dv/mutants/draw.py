#!/usr/bin/env python3
"""Draw mutant rows from the shipped RTL into the mutant table."""

import argparse
import hashlib
import os
import re
import subprocess
import sys
import tempfile

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
TABLE = os.path.join(ROOT, "dv", "mutants", "mutants.tsv")
FILE_LIST = os.path.join(ROOT, "rtl", "bc_top.f")
COLUMNS = ["id", "unit", "line", "class", "old", "new", "test"]

TOTAL = 30
SEED = "bushchat-mutants-1"
NOT_UNITS = {"bc_pkg", "bc_bank_pkg", "bc_sram_1rw", "bc_clock_gate", "bc_sync", "bc_edge_catch"}

# files compiled by the bank bench
BANK_FILES = {"bc_bitmap_bank", "bc_bank_sram", "bc_bank_issue", "bc_bank_rmw", "bc_bank_window",
              "bc_ecc_enc", "bc_ecc_dec", "bc_word_scan"}

# Other units are caught at the top level. Random traffic reaches every built
# unit, so it is the test of their rows.
DEFAULT_TEST = "random_1"

CONTROL_WORDS = {
    "valid", "ready", "state", "enable", "count", "pop", "push", "take", "taken", "issue", "busy",
    "stall", "done", "grant", "ack", "hit", "match", "full", "empty", "last", "first", "start",
    "gated", "sleep", "wake", "awake", "run", "known", "pending", "outstanding", "accept",
    "acceptn", "deny", "active", "fire", "sel", "select", "need", "free", "go", "stop", "allow", "hs",
    "legal", "retire", "complete", "ok", "ptr", "we", "ce", "hold", "load", "clear", "flush"}
DECLARATION = re.compile(
    r"^(logic|bit|int|integer|localparam|parameter|typedef|import|genvar|input|output|inout"
    r"|wire|reg)\b|^\w+(::\w+)?\s+(\[[^]]*\]\s*)*\w+(\s*\[[^]]*\])*\s*(,|;)$")
SCAFFOLD = re.compile(
    r"^(end\b.*\bbegin|end|endcase|endmodule|endfunction|endgenerate|begin|else|else begin"
    r"|always_ff\b.*|always_comb\b.*|always_latch\b.*|generate|function\b.*|for\b.*"
    r"|default:\s*begin|\)\s*;|\);|\(|\)|end\s*:\s*\w+|\w+\s*#\s*\(|\)\s*\w+\s*\(|\.\w+\s*\(.*)$")
INSTANCE = re.compile(r"^\w+\s*(#\s*\(|\w+\s*\()")
ASSERTION = re.compile(r"^(\w+\s*:\s*)?(assert|assume|cover|restrict)\b|^default\s+(clocking|disable)")


def strip_comment(text, in_block):
    out = ""
    i = 0
    while i < len(text):
        if in_block:
            end = text.find("*/", i)
            if end < 0:
                return out, True
            i = end + 2
            in_block = False
        elif text.startswith("//", i):
            break
        elif text.startswith("/*", i):
            in_block = True
            i += 2
        else:
            out += text[i]
            i += 1
    return out, in_block


def logic_lines(path):
    """Yield line number, text and the first line of its statement for each line of logic."""
    in_block = False
    in_header = False
    in_assert = False
    in_clocking = False
    in_struct = 0
    in_instance = False
    head = None
    with open(path) as handle:
        lines = handle.read().split("\n")
    for number, raw in enumerate(lines, 1):
        code, in_block = strip_comment(raw, in_block)
        text = code.strip()
        if not text:
            continue
        if re.match(r"^module\b", text):
            in_header = True
        if in_header:
            if re.search(r"\)\s*;\s*$", text):
                in_header = False
            continue
        if in_clocking:
            in_clocking = not text.startswith("endclocking")
            continue
        if re.match(r"^default\s+clocking\b", text) and "endclocking" not in text:
            in_clocking = True
            continue
        if in_instance:
            in_instance = not re.search(r"\)\s*;$", text)
            continue
        if INSTANCE.match(text) and not re.match(r"^(assign|if|else|case|for|begin|end)\b", text):
            in_instance = not re.search(r"\)\s*;$", text)
            continue
        if re.match(r"^\w+\s*:$", text):
            continue
        if in_assert:
            in_assert = not text.endswith(";")
            continue
        if ASSERTION.match(text):
            in_assert = not text.endswith(";")
            continue
        if re.match(r"^typedef\s+(struct|enum|union)", text) or in_struct:
            in_struct += text.count("{") - text.count("}")
            continue
        if DECLARATION.match(text) or SCAFFOLD.match(text):
            continue
        if head is None or head.rstrip().endswith((";", "begin", "end", ":")):
            head = text
        yield number, raw, head
        if text.endswith((";", "begin", "end")) or re.match(r"^(if|else|end|case)\b", text):
            head = None


def classify(text):
    body = text.strip()
    if re.match(r"^(end\s+else\s+)?(else\s+)?(if|unique\s+if|priority\s+if)\s*\(", body):
        return "control"
    if re.match(r"^(unique\s+|priority\s+)?case[zx]?\s*\(", body) or "?" in body:
        return "control"
    if re.match(r"^[\w']+(\s*,\s*[\w']+)*\s*:", body) and "::" not in body.split(":")[0]:
        return "control"
    target = re.match(r"^(assign\s+)?([\w\.]+)(\[[^]]*\])*\s*(<=|=)[^=]", body)
    if target:
        name = re.sub(r"_(r|nxt|q|d)$", "", target.group(2).split(".")[-1])
        last = name.split("_")[-1]
        if last in CONTROL_WORDS or last.endswith(("valid", "ready")):
            return "control"
    return "data"


def assignment_split(text):
    """Return the index where the mutable part of a line starts."""
    body = text.lstrip()
    offset = len(text) - len(body)
    condition = re.match(r"^((end\s+)?else\s+)?(unique\s+|priority\s+)?(if|case[zx]?)\s*\(", body)
    if condition:
        return offset + condition.start(4)
    nonblocking = re.match(r"^\s*[\w\.]+(\[[^]]*\])*\s*<=", text)
    if nonblocking:
        return nonblocking.end()
    depth = 0
    for i, char in enumerate(text):
        if char in "([{":
            depth += 1
        elif char in ")]}":
            depth -= 1
        elif depth == 0 and char == "=" and text[i - 1] not in "=!<>" and text[i + 1:i + 2] != "=":
            return i + 1
    return offset


def matching_paren(text, start):
    depth = 0
    for i in range(start, len(text)):
        if text[i] == "(":
            depth += 1
        elif text[i] == ")":
            depth -= 1
            if depth == 0:
                return i
    return -1


def first_sub(pattern, replacement, text, start):
    head, tail = text[:start], text[start:]
    new_tail, count = re.subn(pattern, replacement, tail, count=1)
    return head + new_tail if count else None


# Operators, tried in a fixed cyclic order. Row k starts at operator k mod the
# list's length and takes the first that changes its line. A drawn line that no
# operator changes is skipped, and the draw moves on to the next line.
def op_invert_condition(text, start):
    found = re.search(r"\b(if|case[zx]?)\s*\(", text[start:])
    if not found or found.group(1) != "if":
        return None
    open_at = start + found.end() - 1
    close_at = matching_paren(text, open_at)
    if close_at < 0:
        return None
    return text[:open_at + 1] + "!(" + text[open_at + 1:close_at] + ")" + text[close_at:]


def op_equality(text, start):
    return first_sub(r"(?<![=!<>])(==|!=)(?!=)", lambda m: "!=" if m.group(1) == "==" else "==",
                     text, start)


def op_logical(text, start):
    return first_sub(r"(&&|\|\|)", lambda m: "||" if m.group(1) == "&&" else "&&", text, start)


def nonblocking_at(text, position):
    return re.search(r"(^|\)|\belse)\s*[\w\.]+(\[[^]]*\])*\s*$", text[:position]) is not None


def op_relational(text, start):
    swap = {"<": "<=", "<=": "<", ">": ">=", ">=": ">"}
    for found in re.finditer(r"(?<=\s)(<=|>=|<|>)(?=\s)", text[start:]):
        at = start + found.start()
        if found.group(1) == "<=" and nonblocking_at(text, at):
            continue
        return text[:at] + swap[found.group(1)] + text[at + len(found.group(1)):]
    return None


def op_arithmetic(text, start):
    return first_sub(r"(?<=\s)([+-])(?=\s)", lambda m: "-" if m.group(1) == "+" else "+", text,
                     start)


def op_constant(text, start):
    swap = {"1'b0": "1'b1", "1'b1": "1'b0", "'0": "'1", "'1": "'0"}
    return first_sub(r"(?<![\w'])(1'b0|1'b1|'0|'1)(?!\w)", lambda m: swap[m.group(1)], text,
                     start)


def op_drop_or_term(text, start):
    return first_sub(r"\s\|\|?\s+!?[\w\.]+(\[[^]]*\])*(?=[\s;)])", "", text, start)


def op_bitwise(text, start):
    return first_sub(r"(?<=\s)([&|^])(?=\s)", lambda m: "|" if m.group(1) == "&" else "&", text,
                     start)


def op_drop_negation(text, start):
    return first_sub(r"(?<![\w)\]])[!~](?!=)", "", text, start)


def op_hold_register(text, start):
    found = re.match(r"^(\s*)([\w\.]+_r(\[[^]]*\])*)\s*<=\s*(.+);\s*$", text)
    if not found or found.group(4).strip() == found.group(2):
        return None
    return f"{found.group(1)}{found.group(2)} <= {found.group(2)};"


OPERATORS = [
    op_invert_condition,
    op_equality,
    op_logical,
    op_relational,
    op_arithmetic,
    op_constant,
    op_drop_or_term,
    op_bitwise,
    op_drop_negation,
    op_hold_register,
]


def mutate(text, k):
    start = assignment_split(text)
    for step in range(len(OPERATORS)):
        new = OPERATORS[(k + step) % len(OPERATORS)](text, start)
        if new is not None and new.strip() != text.strip():
            return new
    return None


def random_source(path, seed, size=1 << 20):
    with open(path, "wb") as handle:
        block = 0
        while block * 32 < size:
            handle.write(hashlib.sha256(f"{seed}:{block}".encode()).digest())
            block += 1


def shares(counts, total):
    whole = sum(counts.values())
    exact = {u: total * n / whole for u, n in counts.items()}
    result = {u: int(exact[u]) for u in counts}
    order = sorted(counts, key=lambda u: (-(exact[u] - result[u]), list(counts).index(u)))
    for u in order[:total - sum(result.values())]:
        result[u] += 1
    return result


def class_quotas(unit_shares):
    quotas = {}
    odd_to_control = True
    for unit, share in unit_shares.items():
        control = share // 2
        if share % 2:
            control += 1 if odd_to_control else 0
            odd_to_control = not odd_to_control
        quotas[unit] = {"control": control, "data": share - control}
    return quotas


def read_table():
    if not os.path.exists(TABLE):
        return []
    with open(TABLE) as handle:
        rows = [line.rstrip("\n").split("\t") for line in handle if line.strip()]
    return [dict(zip(COLUMNS, row)) for row in rows[1:]]


def changed_lines(path, since):
    """Line numbers of a file that were added or changed after the commit since."""
    known = subprocess.run(["git", "-C", ROOT, "cat-file", "-e", f"{since}:{os.path.relpath(path, ROOT)}"],
                           capture_output=True).returncode == 0
    if not known:
        return None
    diff = subprocess.run(["git", "-C", ROOT, "diff", "-U0", since, "--", path],
                          capture_output=True, text=True, check=True).stdout
    numbers = set()
    for found in re.finditer(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", diff, re.M):
        start, count = int(found.group(1)), int(found.group(2) or 1)
        numbers.update(range(start, start + count))
    return numbers


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--dry-run", action="store_true", help="print new rows only")
    parser.add_argument("--since", metavar="COMMIT",
                        help="draw only on lines added or changed after this commit")
    parser.add_argument("--rows", type=int, help="rows this draw adds, with --since")
    parser.add_argument("--test", action="append", default=[], metavar="UNIT=TEST",
                        help="test named by the new rows of a unit")
    parser.add_argument("files", nargs="*", help="units to draw from, with --since")
    args = parser.parse_args()
    if bool(args.since) != bool(args.rows) or (args.files and not args.since):
        parser.error("--since, --rows and the units go together")
    tests = dict(item.split("=", 1) for item in args.test)

    with open(FILE_LIST) as handle:
        files = [line.strip() for line in handle if line.strip()]
    if args.since:
        files = [name for name in files if os.path.normpath(name) in
                 {os.path.normpath(os.path.relpath(os.path.abspath(f), ROOT)) for f in args.files}]
    units = {}
    for name in files:
        unit = os.path.splitext(os.path.basename(name))[0]
        if unit in NOT_UNITS:
            continue
        lines = list(logic_lines(os.path.join(ROOT, name)))
        if args.since:
            numbers = changed_lines(os.path.join(ROOT, name), args.since)
            if numbers is not None:
                lines = [line for line in lines if line[0] in numbers]
        units[unit] = lines

    counts = {u: len(lines) for u, lines in units.items()}
    quotas = class_quotas(shares(counts, args.rows or TOTAL))

    # Rows already in the table are kept and count against their unit's share, so
    # a later draw only adds rows, and never on a line the table already holds.
    # A draw on changed lines has shares of its own.
    existing = read_table()
    taken = set()
    for row in existing:
        unit = os.path.splitext(os.path.basename(row["unit"]))[0]
        taken.add((unit, row["old"].strip()))
        quota = quotas.get(unit)
        if quota and quota[row["class"]] > 0 and not args.since:
            quota[row["class"]] -= 1

    candidates = [f"{u}:{n}" for u, lines in units.items() for n, _, _ in lines]
    with tempfile.TemporaryDirectory() as scratch:
        source = os.path.join(scratch, "random")
        random_source(source, SEED)
        shuffled = subprocess.run(["shuf", f"--random-source={source}"], input="\n".join(candidates),
                                  capture_output=True, text=True, check=True).stdout.split()

    text_of = {u: {n: (t, h) for n, t, h in lines} for u, lines in units.items()}
    next_id = max([int(row["id"][1:]) for row in existing] + [0]) + 1
    added = []
    for entry in shuffled:
        unit, number = entry.split(":")
        text, head = text_of[unit][int(number)]
        kind = classify(head)
        if quotas[unit][kind] == 0 or (unit, text.strip()) in taken:
            continue
        new = mutate(text, next_id - 1)
        if new is None:
            continue
        quotas[unit][kind] -= 1
        taken.add((unit, text.strip()))
        test = tests.get(unit, "unit_bank" if unit in BANK_FILES else DEFAULT_TEST)
        added.append([f"M{next_id:02d}", f"rtl/{unit}.sv", number, kind, text.strip(), new.strip(),
                      test])
        next_id += 1

    short = {u: q for u, q in quotas.items() if q["control"] or q["data"]}
    if short:
        print(f"shares left unfilled: {short}", file=sys.stderr)

    if args.dry_run:
        for row in added:
            print("\t".join(row))
        return 0 if not short else 1
    write_header = not os.path.exists(TABLE)
    with open(TABLE, "a") as handle:
        if write_header:
            handle.write("\t".join(COLUMNS) + "\n")
        for row in added:
            handle.write("\t".join(row) + "\n")
    print(f"{len(added)} rows added to {os.path.relpath(TABLE, ROOT)}")
    return 0 if not short else 1


if __name__ == "__main__":
    sys.exit(main())
