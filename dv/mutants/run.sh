#!/usr/bin/env bash
# usage: run.sh ID             apply one row of the mutant table to a copy of rtl/ and run its test
#        run.sh base TEST...   run the tests on one unchanged copy
#        run.sh warm           build one unchanged copy to fill the compiler cache
# The outcome is the first word of build/mutants/<id>/result: killed, survived,
# unbuilt, gone or timeout, and for a row whose test is equivalence, equivalent,
# different or unproved. For the base run every line of the result names a test
# and then passed or failed. Exit status 0 means killed or equivalent, or every
# base test passed.
set -uo pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
table=$root/dv/mutants/mutants.tsv
build=${BUILD:-build}
[[ $build = /* ]] || build=$root/$build
timeout_s=${MUTANT_TIMEOUT:-600}
sim=${SIM:-team}
bank_sim=${BANK_SIM:-team}
jobs=${BUILD_JOBS:-2}

id=${1:?usage: run.sh ID | run.sh base TEST... | run.sh warm}
if [ "$id" = base ]; then
  shift
  [ $# -gt 0 ] || { echo "usage: run.sh base TEST..."; exit 2; }
  # a proof of equivalence has no test to run on the unchanged copy
  tests=()
  for test in "$@"; do
    [ "$test" = equivalence ] || tests+=("$test")
  done
elif [ "$id" = warm ]; then
  tests=(random_1)
else
  row=$(awk -F'\t' -v id="$id" 'NR > 1 && $1 == id' "$table")
  [ -n "$row" ] || { echo "no row $id in $table"; exit 2; }
  IFS=$'\t' read -r _ unit line _ old new test <<< "$row"
  tests=("$test")
fi

# The copy also holds the testbench and its makefiles, so that the mutant and
# its test stay as they were when the run started while others edit them.
dir=$build/mutants/$id
result=$dir/result
rm -rf "$dir"
mkdir -p "$dir"
cp -r "$root/rtl" "$root/dv" "$dir/"
[ -d "$root/tools" ] && cp -r "$root/tools" "$dir/"

# A full-size build takes about 400 MB, so it is deleted after its run unless
# MUTANT_KEEP is set.
tidy() {
  [ -n "${MUTANT_KEEP:-}" ] || rm -rf "$dir/build"
}

finish() {
  echo "$1" > "$result"
  echo "$id $1"
  tidy
  case ${1%%:*} in
    killed | equivalent) exit 0 ;;
    *) exit 1 ;;
  esac
}

# apply the row
# The row's text is looked for at its line first and then anywhere in the file,
# because edits above it move it. Text found nowhere, or more than once away
# from its line, counts as a line that is gone.
if [ "$id" != base ] && [ "$id" != warm ]; then
  target=$dir/$unit
  [ -f "$target" ] || finish "gone: $unit is not in rtl/"
  at=$(line=$line old=$old awk '
    { text = $0; sub(/^[ \t]+/, "", text); sub(/[ \t]+$/, "", text) }
    text == ENVIRON["old"] { if (NR == ENVIRON["line"] + 0) exact = NR; hits++; last = NR }
    END { if (exact) print exact; else if (hits == 1) print last }' "$target")
  [ -n "$at" ] || finish "gone: '$old' not found in $unit"
  mkdir -p "$dir/unchanged"
  cp "$target" "$dir/unchanged/"
  at=$at new=$new awk '
    NR == ENVIRON["at"] + 0 { match($0, /^[ \t]*/); $0 = substr($0, 1, RLENGTH) ENVIRON["new"] }
    { print }' "$target" > "$target.new" && mv "$target.new" "$target"
  echo "$unit:$at: $new" > "$dir/applied"
fi

# proof of equivalence
# The unit alone, with the packages that it imports and at its default
# parameters, is mapped onto the cells of the slow corner and compared with its
# unchanged copy at its ports.
if [ "$id" != base ] && [ "$id" != warm ] && [ "$test" = equivalence ]; then
  module=$(basename "$unit" .sv)
  packages=()
  for package in $(sed -n 's/.*\<import \([a-z_0-9]*\)::.*/\1/p' "$target" | sort -u); do
    packages+=("$dir/rtl/$package.sv")
  done
  platform=${PLATFORM_DIR:-${FLOW_HOME:-}/platforms/asap7}
  libs=${EQUIV_LIBS:-$(echo "$platform"/lib/NLDM/asap7sc7p5t_{AO,INVBUF,OA,SIMPLE,SEQ}_RVT_SS_nldm_2*.lib*)}
  start=$SECONDS
  EQUIV_LIBS=$libs "$dir/tools/equiv_unit.sh" "$dir/equiv" "$module" \
    "$dir/unchanged/$(basename "$unit")" "$target" "${packages[@]}" > "$dir/equiv.log" 2>&1
  status=$?
  took="$((SECONDS - start)) s, see $dir/equiv.log"
  case $status in
    0) finish "equivalent: $module equals its unchanged copy from reset ($took)" ;;
    1) finish "different: $module differs from its unchanged copy ($took)" ;;
    *) finish "unproved: no answer for $module ($took)" ;;
  esac
fi

# build commands
# Each run has its own build folder, so that several can build at once. Make
# expands the quoted $(SIM_VERILATE) from the tool settings.
verilate_for() {
  if [ "$1" = team ]; then echo '$(SIM_VERILATE) -Wno-fatal'; else echo 'verilator -Wno-fatal'; fi
}
# A mutant often leaves a signal unused, and the bank bench's lint must not stop it.
bank=(BUILD="$dir/build/bank" SIM="$bank_sim" VERILATE="$(verilate_for "$bank_sim")")
top=(BUILD_DIR="$dir/build" SIM="$sim" JOBS="$jobs")
if [ "$sim" != team ] && command -v ccache > /dev/null; then
  # A mutant changes few of the generated C++ files, and the compiler cache
  # takes the others from the warm build. The files are compiled one by one,
  # because Verilator otherwise joins them into one per compiler job and any
  # change misses the cache for a whole group. Paths below the mutant folders
  # are hashed relative to each build folder, so that every copy hits.
  top+=(VERILATE_EXTRA='--output-groups 100000 -MAKEFLAGS "OBJCACHE=ccache"')
  export CCACHE_DIR=$build/ccache CCACHE_BASEDIR=$build/mutants
fi

build_for() {
  if [ "$1" = unit_bank ]; then
    make -C "$dir/dv/unit/bank" build "${bank[@]}"
  else
    make -C "$dir/dv" build "${top[@]}"
  fi
}

# The run stops at the first failing check, which already fails the test.
first_failure='^(scoreboard: [^:]+: |FAIL )|%Error|error at cycle'

run_test() {
  local log=$1 test=$2 pid
  if [ "$test" = unit_bank ]; then
    timeout "$timeout_s" make -C "$dir/dv/unit/bank" run "${bank[@]}" > "$log" 2>&1 &
  else
    timeout "$timeout_s" make -C "$dir/dv" run T="$test" "${top[@]}" > "$log" 2>&1 &
  fi
  pid=$!
  while kill -0 "$pid" 2> /dev/null; do
    if grep -qsE "$first_failure" "$log"; then
      kill "$pid"
      wait "$pid"
      return 1
    fi
    sleep 1
  done
  wait "$pid"
}

evidence() {
  grep -m1 -E "$first_failure" "$1" | cut -c1-200
}

# warm build
if [ "$id" = warm ]; then
  build_for random_1 > "$dir/build.log" 2>&1 && echo "warm built" || echo "warm unbuilt: see $dir/build.log"
  tidy
  exit 0
fi

# base run
if [ "$id" = base ]; then
  status=0
  : > "$result"
  for test in "${tests[@]}"; do
    log=$dir/$test.log
    if ! build_for "$test" > "$dir/build_$test.log" 2>&1; then
      echo "$test failed: unbuilt, see $dir/build_$test.log" >> "$result"
      status=1
    elif run_test "$log" "$test"; then
      echo "$test passed" >> "$result"
    else
      echo "$test failed: $(evidence "$log")" >> "$result"
      status=1
    fi
  done
  sed "s/^/base /" "$result"
  tidy
  exit $status
fi

# mutant run
build_for "$test" > "$dir/build.log" 2>&1 || finish "unbuilt: see $dir/build.log"
run_test "$dir/run.log" "$test"
status=$?
[ $status -eq 124 ] && finish "timeout: $test ran past $timeout_s s"
[ $status -ne 0 ] && finish "killed: $test $(evidence "$dir/run.log" || echo "exit $status")"
finish "survived: $test"
