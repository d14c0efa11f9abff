#!/usr/bin/env bash
# usage: bug.sh TABLE ID OUT
# Applies the deliberate test bug ID of TABLE to a copy of the sources in
# OUT/tree, runs its proof there and writes "caught" to OUT/verdict only when
# the proof fails with a counterexample.
set -u -o pipefail

table=$1
id=$2
out=$3
here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../.." && pwd)

rm -rf "$out"
mkdir -p "$out/tree/dv"
cp -r "$root/rtl" "$out/tree/"
cp -r "$root/dv/macros" "$root/dv/bind" "$root/dv/formal" "$out/tree/dv/"

row=$(awk -F'\t' -v id="$id" 'NR > 1 && $1 == id' "$table")
proof=$(printf '%s\n' "$row" | cut -f2)

# The old text must occur exactly once in the whole RTL, so a row keeps
# working when its line moves to another file.
if ! python3 - "$out/tree/rtl" "$row" <<'PY'
import pathlib, sys
rtl, row = pathlib.Path(sys.argv[1]), sys.argv[2].split("\t")
old, new = row[3], row[4]
hits = [(path, path.read_text().count(old)) for path in sorted(rtl.glob("*.sv"))]
hits = [(path, count) for path, count in hits if count]
if len(hits) != 1 or hits[0][1] != 1:
    sys.exit(f"the old text occurs {sum(count for _, count in hits)} times")
path = hits[0][0]
path.write_text(path.read_text().replace(old, new))
PY
then
  echo "missed $id (not applied)" > "$out/verdict"
  exit 1
fi

"$here/run.sh" "$proof" "$out/$proof" "$out/tree" > /dev/null
if grep -q '^FAIL .*counterexample .*trace' "$out/$proof/result"; then
  echo "caught $id by $proof ($(cut -d' ' -f3- "$out/$proof/result"))" > "$out/verdict"
else
  echo "missed $id ($(cat "$out/$proof/result"))" > "$out/verdict"
fi
cat "$out/verdict"
