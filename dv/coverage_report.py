#!/usr/bin/env python3
"""usage: coverage_report.py MERGED WAIVERS OUT_DAT OUT_TABLE"""

import collections
import glob
import sys


def parse(line):
    keys, count = line[3:].rsplit("' ", 1)
    fields = dict(item.split("\x02", 1) for item in keys.split("\x01")[1:])
    return fields, int(count)


# A line that opens an `ifdef or `ifndef section takes the section up to its
# `endif with it.
def waived_lines(path, text):
    with open(path) as source:
        lines = source.read().splitlines()
    waived = set()
    for start, line in enumerate(lines, 1):
        if text not in line:
            continue
        end = start
        if line.lstrip().startswith(("`ifdef", "`ifndef")):
            depth = 0
            for end in range(start, len(lines) + 1):
                word = lines[end - 1].lstrip()
                depth += word.startswith(("`ifdef", "`ifndef")) - word.startswith("`endif")
                if depth == 0:
                    break
        waived.update(range(start, end + 1))
    return waived


def main(merged, waiver_file, out_dat, out_table):
    with open(merged) as data:
        records = [line.rstrip("\n") for line in data if line.startswith("C '")]
    waivers = []
    with open(waiver_file) as table:
        for row in table.read().splitlines()[1:]:
            if row.strip():
                pattern, text, reason = row.split("\t")
                waivers.append((pattern, text, reason))

    # lines waived per file
    whole = set()
    lines = collections.defaultdict(set)
    failed = False
    for pattern, text, reason in waivers:
        paths = glob.glob(pattern)
        if not paths or not reason.strip():
            print(f"waiver {pattern} {text!r} matches no file or has no reason", file=sys.stderr)
            failed = True
        matched = False
        for path in paths:
            found = set() if text == "*" else waived_lines(path, text)
            if text == "*":
                whole.add(path)
            matched |= text == "*" or bool(found)
            lines[path] |= found
        if paths and not matched:
            print(f"waiver text {text!r} is not in {pattern}", file=sys.stderr)
            failed = True

    # kept points and per-file counts
    counts = collections.defaultdict(lambda: [0, 0, 0, 0])
    covers = []
    dropped = 0
    with open(out_dat, "w") as out:
        out.write("# SystemC::Coverage-3\n")
        for record in records:
            fields, hits = parse(record)
            path, kind = fields["f"], fields.get("t")
            if kind == "user":
                covers.append(f"{path}:{fields['l']} {hits}")
            if kind not in ("line", "branch"):
                continue
            if path in whole or int(fields["l"]) in lines[path]:
                dropped += 1
                continue
            out.write(record + "\n")
            column = 0 if kind == "line" else 2
            counts[path][column] += hits > 0
            counts[path][column + 1] += 1

    with open(out_table, "w") as out:
        out.write(f"{'file':32} {'lines':>16} {'branches':>16}\n")
        counts["total"] = [sum(column) for column in zip(*counts.values())]
        for path in sorted(counts, key=lambda name: (name == "total", name)):
            cells = []
            for hit, total in (counts[path][0:2], counts[path][2:4]):
                share = f"{100 * hit / total:5.1f}%" if total else "  -   "
                cells.append(f"{hit:>4}/{total:<4} {share}")
            out.write(f"{path:32} {cells[0]:>16} {cells[1]:>16}\n")
        out.write(f"{dropped} points waived\n")
        for cover in covers:
            out.write(f"cover property {cover}\n")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main(*sys.argv[1:]))
