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
COLUMNS = ["id", "unit", "line", "class", "old", "new", "test", "size"]

TOTAL = 30
SEED = "bushchat-mutants-1"
NOT_UNITS = {"bc_pkg", "bc_bank_pkg", "bc_sram_1rw", "bc_clock_gate", "bc_sync", "bc_edge_catch"}
BANK_FILES = {"bc_bitmap_bank", "bc_bank_sram", "bc_bank_issue", "bc_bank_rmw", "bc_bank_window",
              "bc_ecc_enc", "bc_ecc_dec", "bc_word_scan"}

CONTROL_WORDS = {
    "valid", "ready", "state", "enable", "count", "pop", "push", "take", "taken", "issue", "busy",
    "stall", "done", "grant", "ack", "hit", "match", "full", "empty", "last", "first", "start",
    "gated", "sleep", "wake", "awake", "run", "known", "pending", "outstanding", "accept",
    "acceptn", "deny", "active", "fire", "sel", "select", "need", "free", "go", "stop", "allow", "hs",
    "legal", "retire", "complete", "ok", "ptr", "we", "ce", "hold", "load", "clear", "flush"}

COMMENT = re.compile(r"//[^\n]*|/\*.*?\*/", re.S)
DECLARATION = re.compile(
    r"^(logic|bit|int|integer|localparam|parameter|typedef|import|genvar|input|output|inout"
    r"|wire|reg)\b|^\w+(::\w+)?\s+(\[[^]]*\]\s*)*\w+(\s*\[[^]]*\])*\s*(,|;)$")
SCAFFOLD = re.compile(
    r"^(end\b.*\bbegin|end|endcase|endclocking|endmodule|endfunction|endgenerate|begin|else|else begin"
    r"|always_ff\b.*|always_comb\b.*|always_latch\b.*|generate|function\b.*|for\b.*"
    r"|default:\s*begin|\)\s*;|\);|\(|\)|end\s*:\s*\w+|\w+\s*#\s*\(|\)\s*\w+\s*\(|\.\w+\s*\(.*)$")
INSTANCE = re.compile(r"^(?!(assign|if|else|case|for|begin|end)\b)\w+\s*(#\s*\(|\w+\s*\()")
ASSERTION = re.compile(r"^(\w+\s*:\s*)?(assert|assume|cover|restrict)\b|^default\s+(clocking|disable)")

# Statements that span lines and hold no logic. Each is skipped from the line
# that opens it to the first line that matches its end, the opening one included.
SPANS = [
    (re.compile(r"^module\b"), re.compile(r"\)\s*;\s*$")),
    (re.compile(r"^default\s+clocking\b"), re.compile(r"endclocking")),
    (INSTANCE, re.compile(r"\)\s*;$")),
    (re.compile(r"^\w+\s*:$"), re.compile(r"")),
    (ASSERTION, re.compile(r";$")),
]


def logic_lines(path):
    """Yield line number, text and the first line of its statement for each line of logic."""
    with open(path) as handle:
        source = handle.read()
    code = COMMENT.sub(lambda m: "\n" * m.group().count("\n"), source).split("\n")
    until, braces, head, checks = None, 0, None, 0
    for number, (raw, text) in enumerate(zip(source.split("\n"), code), 1):
        text = text.strip()
        if not text:
            continue
        # the assertion section and what it nests are checker code, not logic
        if checks or re.match(r"^`ifndef\s+SYNTHESIS\b", text):
            checks += bool(re.match(r"^`if(n?def)\b", text)) - bool(re.match(r"^`endif\b", text))
            continue
        if until:
            until = None if until.search(text) else until
            continue
        span = next((end for start, end in SPANS if start.match(text)), None)
        if span:
            until = None if span.search(text) else span
            continue
        if braces or re.match(r"^typedef\s+(struct|enum|union)", text):
            braces += text.count("{") - text.count("}")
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
        last = re.sub(r"_(r|nxt|q|d)$", "", target.group(2).split(".")[-1]).split("_")[-1]
        if last in CONTROL_WORDS or last.endswith(("valid", "ready")):
            return "control"
    return "data"


def mutable_start(text):
    """Index where the part of a line that operators may change begins."""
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
        depth += (char in "([{") - (char in ")]}")
        if depth == 0 and char == "=" and text[i - 1] not in "=!<>" and text[i + 1:i + 2] != "=":
            return i + 1
    return offset


# operators
def substitution(pattern, swap=None):
    def apply(text, start):
        tail, count = re.subn(pattern, lambda m: swap[m.group(1)] if swap else "", text[start:],
                              count=1)
        return text[:start] + tail if count else None
    return apply


def invert_condition(text, start):
    found = re.search(r"\b(if|case[zx]?)\s*\(", text[start:])
    if not found or found.group(1) != "if":
        return None
    open_at = start + found.end() - 1
    depth = 0
    for close_at in range(open_at, len(text)):
        depth += (text[close_at] == "(") - (text[close_at] == ")")
        if depth == 0:
            return text[:open_at + 1] + "!(" + text[open_at + 1:close_at] + ")" + text[close_at:]
    return None


def relational(text, start):
    swap = {"<": "<=", "<=": "<", ">": ">=", ">=": ">"}
    for found in re.finditer(r"(?<=\s)(<=|>=|<|>)(?=\s)", text[start:]):
        at = start + found.start()
        # a <= that follows a plain target is a nonblocking assignment
        if found.group(1) == "<=" and re.search(r"(^|\)|\belse)\s*[\w\.]+(\[[^]]*\])*\s*$", text[:at]):
            continue
        return text[:at] + swap[found.group(1)] + text[at + len(found.group(1)):]
    return None


def hold_register(text, start):
    found = re.match(r"^(\s*)([\w\.]+_r(\[[^]]*\])*)\s*<=\s*(.+);\s*$", text)
    if not found or found.group(4).strip() == found.group(2):
        return None
    return f"{found.group(1)}{found.group(2)} <= {found.group(2)};"


OPERATORS = [
    invert_condition,
    substitution(r"(?<![=!<>])(==|!=)(?!=)", {"==": "!=", "!=": "=="}),
    substitution(r"(&&|\|\|)", {"&&": "||", "||": "&&"}),
    relational,
    substitution(r"(?<=\s)([+-])(?=\s)", {"+": "-", "-": "+"}),
    substitution(r"(?<![\w'])(1'b0|1'b1|'0|'1)(?!\w)",
                 {"1'b0": "1'b1", "1'b1": "1'b0", "'0": "'1", "'1": "'0"}),
    substitution(r"\s\|\|?\s+!?[\w\.]+(\[[^]]*\])*(?=[\s;)])"),
    substitution(r"(?<=\s)([&|^])(?=\s)", {"&": "|", "|": "&", "^": "&"}),
    substitution(r"(?<![\w)\]])[!~](?!=)"),
    hold_register,
]


def mutate(text, k):
    """Row k starts at operator k and takes the first that changes its line."""
    start = mutable_start(text)
    for step in range(len(OPERATORS)):
        new = OPERATORS[(k + step) % len(OPERATORS)](text, start)
        if new is not None and new.strip() != text.strip():
            return new
    return None


def quotas(counts, total):
    """Shares by largest remainder, each split evenly with odd rows to control and data in turn."""
    whole = sum(counts.values())
    exact = {u: total * n / whole for u, n in counts.items()}
    share = {u: int(exact[u]) for u in counts}
    order = sorted(counts, key=lambda u: (share[u] - exact[u], list(counts).index(u)))
    for u in order[:total - sum(share.values())]:
        share[u] += 1
    result, odd_to_control = {}, True
    for unit, rows in share.items():
        control = rows // 2 + (rows % 2 if odd_to_control else 0)
        odd_to_control ^= rows % 2 == 1
        result[unit] = {"control": control, "data": rows - control}
    return result


def changed_lines(path, since):
    """Line numbers of a file added or changed after a commit, or None for a file it lacks."""
    relative = os.path.relpath(path, ROOT)
    if subprocess.run(["git", "-C", ROOT, "cat-file", "-e", f"{since}:{relative}"],
                      capture_output=True).returncode:
        return None
    diff = subprocess.run(["git", "-C", ROOT, "diff", "-U0", since, "--", path],
                          capture_output=True, text=True, check=True).stdout
    numbers = set()
    for found in re.finditer(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", diff, re.M):
        numbers.update(range(int(found.group(1)), int(found.group(1)) + int(found.group(2) or 1)))
    return numbers


def shuffled(entries):
    """The entries in the order of shuf, fed by SHA-256 of the seed in counter mode."""
    with tempfile.TemporaryDirectory() as scratch:
        source = os.path.join(scratch, "random")
        with open(source, "wb") as handle:
            handle.write(b"".join(hashlib.sha256(f"{SEED}:{block}".encode()).digest()
                                  for block in range((1 << 20) // 32)))
        return subprocess.run(["shuf", f"--random-source={source}"], input="\n".join(entries),
                              capture_output=True, text=True, check=True).stdout.split()


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--dry-run", action="store_true", help="print new rows only")
    parser.add_argument("--since", metavar="COMMIT",
                        help="draw only on lines added or changed after this commit")
    parser.add_argument("--rows", type=int, help="rows this draw adds, with --since")
    parser.add_argument("--test", action="append", default=[], metavar="UNIT=TEST",
                        help="test named by the new rows of a unit")
    parser.add_argument("--size", default="mid", help="size of the new top-level rows")
    parser.add_argument("files", nargs="*", help="units to draw from, with --since")
    args = parser.parse_args()
    if bool(args.since) != bool(args.rows) or (args.files and not args.since):
        parser.error("--since, --rows and the units go together")
    tests = dict(item.split("=", 1) for item in args.test)

    with open(FILE_LIST) as handle:
        files = [line.strip() for line in handle if line.strip()]
    if args.since:
        named = {os.path.relpath(os.path.abspath(name), ROOT) for name in args.files}
        files = [name for name in files if os.path.normpath(name) in named]
    units = {}
    for name in files:
        unit = os.path.splitext(os.path.basename(name))[0]
        if unit in NOT_UNITS:
            continue
        units[unit] = list(logic_lines(os.path.join(ROOT, name)))
        numbers = changed_lines(os.path.join(ROOT, name), args.since) if args.since else None
        if numbers is not None:
            units[unit] = [line for line in units[unit] if line[0] in numbers]
    need = quotas({u: len(lines) for u, lines in units.items()}, args.rows or TOTAL)

    # Rows in the table keep their lines, and without --since they also count
    # against the shares of the first draw.
    existing = []
    if os.path.exists(TABLE):
        with open(TABLE) as handle:
            existing = [dict(zip(COLUMNS, line.rstrip("\n").split("\t")))
                        for line in list(handle)[1:] if line.strip()]
    taken = set()
    for row in existing:
        unit = os.path.splitext(os.path.basename(row["unit"]))[0]
        taken.add((unit, row["old"].strip()))
        if unit in need and need[unit][row["class"]] > 0 and not args.since:
            need[unit][row["class"]] -= 1

    text_of = {u: {n: (t, h) for n, t, h in lines} for u, lines in units.items()}
    next_id = max([int(row["id"][1:]) for row in existing] + [0]) + 1
    added = []
    for entry in shuffled([f"{u}:{n}" for u, lines in units.items() for n, _, _ in lines]):
        unit, number = entry.split(":")
        text, head = text_of[unit][int(number)]
        kind = classify(head)
        if need[unit][kind] == 0 or (unit, text.strip()) in taken:
            continue
        new = mutate(text, next_id - 1)
        if new is None:
            continue
        need[unit][kind] -= 1
        taken.add((unit, text.strip()))
        test = tests.get(unit, "unit_bank" if unit in BANK_FILES else "random_1")
        added.append([f"M{next_id:02d}", f"rtl/{unit}.sv", number, kind, text.strip(), new.strip(),
                      test, "small" if test == "unit_bank" else args.size])
        next_id += 1

    short = {u: q for u, q in need.items() if q["control"] or q["data"]}
    if short:
        print(f"shares left unfilled: {short}", file=sys.stderr)
    if args.dry_run:
        print("\n".join("\t".join(row) for row in added))
        return 1 if short else 0
    header = not os.path.exists(TABLE)
    with open(TABLE, "a") as handle:
        if header:
            handle.write("\t".join(COLUMNS) + "\n")
        handle.writelines("\t".join(row) + "\n" for row in added)
    print(f"{len(added)} rows added to {os.path.relpath(TABLE, ROOT)}")
    return 1 if short else 0


if __name__ == "__main__":
    sys.exit(main())
