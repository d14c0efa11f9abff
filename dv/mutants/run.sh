#!/usr/bin/env bash
# usage: run.sh ID        apply one row of the mutant table to a copy of rtl/ and run its test
#        run.sh base TEST run TEST on an unchanged copy
# The outcome is the first word of build/mutants/<id>/result: killed, survived,
# passed, failed, unbuilt, gone or timeout. A killed mutant exits 0.
set -uo pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
table=$root/dv/mutants/mutants.tsv
build=${BUILD:-build}
[[ $build = /* ]] || build=$root/$build
timeout_s=${MUTANT_TIMEOUT:-600}

id=${1:?usage: run.sh ID | run.sh base TEST}
if [ "$id" = base ]; then
  test=${2:?usage: run.sh base TEST}
  id=base_$test
else
  row=$(awk -F'\t' -v id="$id" 'NR > 1 && $1 == id' "$table")
  [ -n "$row" ] || { echo "no row $id in $table"; exit 2; }
  IFS=$'\t' read -r _ unit line _ old new test <<< "$row"
fi

# The copy also holds the testbench and its makefiles, so that the mutant and
# its test stay as they were when the run started while others edit them.
dir=$build/mutants/$id
result=$dir/result
rm -rf "$dir"
mkdir -p "$dir"
cp -r "$root/rtl" "$root/dv" "$dir/"
[ -d "$root/tools" ] && cp -r "$root/tools" "$dir/"

finish() {
  echo "$1" > "$result"
  echo "$id $1"
  [ "${1%% *}" = killed ] || [ "${1%% *}" = passed ]
  exit $?
}

# apply the row
# The row's text is looked for at its line first and then anywhere in the file,
# because edits above it move it. Text found nowhere, or more than once away
# from its line, counts as a line that is gone.
if [ "$id" != "base_$test" ]; then
  target=$dir/$unit
  [ -f "$target" ] || finish "gone: $unit is not in rtl/"
  at=$(line=$line old=$old awk '
    { text = $0; sub(/^[ \t]+/, "", text); sub(/[ \t]+$/, "", text) }
    text == ENVIRON["old"] { if (NR == ENVIRON["line"] + 0) exact = NR; hits++; last = NR }
    END { if (exact) print exact; else if (hits == 1) print last }' "$target")
  [ -n "$at" ] || finish "gone: '$old' not found in $unit"
  at=$at new=$new awk '
    NR == ENVIRON["at"] + 0 { match($0, /^[ \t]*/); $0 = substr($0, 1, RLENGTH) ENVIRON["new"] }
    { print }' "$target" > "$target.new" && mv "$target.new" "$target"
  echo "$unit:$at: $new" > "$dir/applied"
fi

# build and run
if [ "$test" = unit_bank ]; then
  # A mutant often leaves a signal unused, and the bench's lint must not stop it.
  bank=(BUILD="$dir/build" VERILATE="verilator -Wno-fatal")
  build_cmd=(make -C "$dir/dv/unit/bank" build "${bank[@]}")
  run_cmd=(make -C "$dir/dv/unit/bank" run "${bank[@]}")
else
  # The model's C++ is compiled without optimization, which makes the build
  # several times faster, and a mutant's test is short.
  top=(BUILD_DIR="$dir/build" VERILATE_EXTRA='-MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"')
  build_cmd=(make -C "$dir/dv" build "${top[@]}")
  run_cmd=(make -C "$dir/dv" run T="$test" "${top[@]}")
fi

if ! "${build_cmd[@]}" > "$dir/build.log" 2>&1; then
  finish "unbuilt: see $dir/build.log"
fi

timeout "$timeout_s" "${run_cmd[@]}" > "$dir/run.log" 2>&1
status=$?
[ $status -eq 124 ] && finish "timeout: $test ran past $timeout_s s"

evidence=$(grep -m1 -E 'error at cycle|scoreboard: |FAIL |%Error|watchdog' "$dir/run.log" \
  | cut -c1-200)
if [ "$id" = "base_$test" ]; then
  [ $status -eq 0 ] && finish "passed: $test" || finish "failed: $test ${evidence:-exit $status}"
fi
if [ $status -ne 0 ]; then
  finish "killed: $test ${evidence:-exit $status}"
fi
finish "survived: $test"
