#!/usr/bin/env python3
"""usage: coverage_report.py MERGED WAIVERS OUT_DAT OUT_TABLE
       coverage_report.py --covers MERGED RUNS EXCLUSIONS OUT_TABLE SOURCE..."""

import collections
import glob
import os
import re
import sys

COVER_LABEL = re.compile(r"\b(cp_\w+)\s*:\s*cover\s+property\b")


# Checker files are built by absolute path, the RTL by its path from the top.
def parse(line):
    keys, count = line[3:].rsplit("' ", 1)
    fields = dict(item.split("\x02", 1) for item in keys.split("\x01")[1:])
    if os.path.isabs(fields["f"]):
        fields["f"] = os.path.relpath(fields["f"])
    return fields, int(count)


def read_records(merged):
    with open(merged) as data:
        return [line.rstrip("\n") for line in data if line.startswith("C '")]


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
    records = read_records(merged)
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
    dropped = 0
    with open(out_dat, "w") as out:
        out.write("# SystemC::Coverage-3\n")
        for record in records:
            fields, hits = parse(record)
            path, kind = fields["f"], fields.get("t")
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
    return 1 if failed else 0


# Every labeled cover property of the sources is a point, whether or not the
# build recorded it. Comments are blanked first, keeping their line breaks.
def source_points(sources):
    points = {}
    for path in sources:
        with open(path) as source:
            text = source.read()
        text = re.sub(r"/\*.*?\*/", lambda m: re.sub(r"[^\n]", " ", m.group()), text, flags=re.S)
        text = re.sub(r"//[^\n]*", "", text)
        for match in COVER_LABEL.finditer(text):
            line = text.count("\n", 0, match.start()) + 1
            points.setdefault(match.group(1), (os.path.relpath(path), line))
    return points


def user_points(data_file, points):
    named = collections.defaultdict(int)
    unnamed = []
    for record in read_records(data_file):
        fields, count = parse(record)
        if fields.get("t") != "user" or not fields.get("page", "").startswith("v_user/"):
            continue
        label = fields.get("o", "")
        if label in points and os.path.basename(fields["f"]) == os.path.basename(points[label][0]):
            named[label] += count
        else:
            unnamed.append((fields["f"], int(fields["l"]), count))
    return named, unnamed


# Hits are summed over the instances that the build kept apart. The tests
# column names the runs, each a folder of RUNS, that hit the point.
def covers(merged, runs, exclusion_file, out_table, *sources):
    failed = False
    points = source_points(sources)
    hits, unnamed = user_points(merged, points)
    found = set(hits)
    tests = collections.defaultdict(list)
    for data_file in sorted(glob.glob(os.path.join(runs, "*", "coverage_*.dat"))):
        run_hits, _ = user_points(data_file, points)
        for label, count in run_hits.items():
            if count:
                tests[label].append(os.path.basename(os.path.dirname(data_file)))

    exclusions = {}
    with open(exclusion_file) as table:
        for number, row in enumerate(table.read().splitlines()[1:], 2):
            if not row.strip():
                continue
            cells = row.split("\t")
            if len(cells) != 2 or not cells[1].strip():
                print(f"{exclusion_file}:{number}: a row needs a label and a reason", file=sys.stderr)
                failed = True
            elif cells[0] not in points:
                print(f"{exclusion_file}:{number}: {cells[0]} is no cover point of the sources",
                      file=sys.stderr)
                failed = True
            else:
                exclusions[cells[0]] = cells[1]

    missed = 0
    with open(out_table, "w") as out:
        out.write(f"{'cover point':32} {'file':36} {'hits':>9}  {'status':11}  tests\n")
        for label in sorted(points, key=lambda name: (points[name][0], points[name][1])):
            path, line = points[label]
            if label not in found:
                count, status = "-", "not in data"
            else:
                count, status = str(hits[label]), "hit" if hits[label] else "not hit"
            if status != "hit" and label in exclusions:
                status = "excluded"
            elif status != "hit":
                missed += 1
                status = status.upper()
            names = tests[label][:3] + (["..."] if len(tests[label]) > 3 else [])
            out.write(f"{label:32} {f'{path}:{line}':36} {count:>9}  {status:11}  "
                      f"{len(tests[label])} {' '.join(names)}\n")
        for path, line, count in sorted(unnamed):
            out.write(f"{'(unnamed)':32} {f'{path}:{line}':36} {count:>9}  not checked\n")
        hit = sum(1 for label in points if hits[label])
        out.write(f"{len(points)} cover points, {hit} hit, {len(points) - hit - missed} excluded, "
                  f"{missed} missed\n")
    return 1 if failed or missed or not points else 0


if __name__ == "__main__":
    if sys.argv[1:2] == ["--covers"]:
        sys.exit(covers(*sys.argv[2:]))
    sys.exit(main(*sys.argv[1:]))
