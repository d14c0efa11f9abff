#!/usr/bin/env bash
# usage: run.sh ID             apply one row of the mutant table to a copy of rtl/ and run its test
#        run.sh build TEST...  build the unchanged copy for the listed tests
#        run.sh base TEST...   run the tests on the unchanged copy, which is built first if need be
#        run.sh warm           build one unchanged copy to fill the compiler cache
# The outcome is the first word of build/mutants/<id>/result: killed, survived,
# unbuilt, gone or timeout, and for a row whose test is equivalence, equivalent,
# different or unproved. The build of the unchanged copy leaves built or
# unbuilt in build/mutants/base/built, and every base run adds a line to
# build/mutants/base/result that names its test and then passed or failed.
# Exit status 0 means killed or equivalent, a built copy, or that every base
# test passed.
set -uo pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
table=$root/dv/mutants/mutants.tsv
build=${BUILD:-build}
[[ $build = /* ]] || build=$root/$build
timeout_s=${MUTANT_TIMEOUT:-600}
sim=${SIM:-team}
bank_sim=${BANK_SIM:-team}
jobs=${BUILD_JOBS:-2}
slots=${MUTANT_BUILDS:-4}

id=${1:?usage: run.sh ID | run.sh build TEST... | run.sh base TEST... | run.sh warm}
case $id in
  base | build)
    shift
    [ $# -gt 0 ] || { echo "usage: run.sh $id TEST..."; exit 2; }
    # a proof of equivalence has no test to run on the unchanged copy
    tests=()
    for test in "$@"; do
      [ "$test" = equivalence ] || tests+=("$test")
    done
    mode=$id
    id=base
    ;;
  warm)
    tests=(random_1)
    mode=warm
    ;;
  *)
    row=$(awk -F'\t' -v id="$id" 'NR > 1 && $1 == id' "$table")
    [ -n "$row" ] || { echo "no row $id in $table"; exit 2; }
    IFS=$'\t' read -r _ unit line _ old new test <<< "$row"
    tests=("$test")
    mode=row
    ;;
esac

# The copy also holds the testbench and its makefiles, so that the mutant and
# its test stay as they were when the run started while others edit them. A
# base run uses the unchanged copy that the build left, so that the base tests
# can run side by side.
dir=$build/mutants/$id
result=$dir/result
locks=$build/mutants/locks
mkdir -p "$locks"

fresh_copy() {
  rm -rf "$dir"
  mkdir -p "$dir"
  cp -r "$root/rtl" "$root/dv" "$dir/"
  [ -d "$root/tools" ] && cp -r "$root/tools" "$dir/"
}

if [ "$mode" = base ]; then
  if [ ! -f "$dir/built" ]; then
    "$0" build "${tests[@]}" || true
  fi
elif [ "$mode" != build ] || [ ! -f "$dir/built" ]; then
  fresh_copy
fi

# A full-size build takes about 400 MB, so it is deleted after its run unless
# MUTANT_KEEP is set. The unchanged copy is kept for its base runs.
tidy() {
  [ -n "${MUTANT_KEEP:-}" ] || [ "$id" = base ] || rm -rf "$dir/build"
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
if [ "$mode" = row ]; then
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
# The unit, with the packages that it imports and the wrappers that it
# instantiates, is mapped at its default parameters onto the cells of the slow
# corner and compared with its unchanged copy at its ports.
if [ "$mode" = row ] && [ "$test" = equivalence ]; then
  module=$(basename "$unit" .sv)
  packages=()
  for package in $(sed -n 's/.*\<import \([a-z_0-9]*\)::.*/\1/p' "$target" | sort -u); do
    packages+=("$dir/rtl/$package.sv")
  done
  # wrappers that the unit instantiates, such as its synchronizers
  for name in $(grep -oE '^ *bc_[a-z_0-9]+ +(#|[a-z_0-9]+ *\()' "$target" | grep -oE 'bc_[a-z_0-9]+' | sort -u); do
    [ "$name" != "$module" ] && [ -f "$dir/rtl/$name.sv" ] && packages+=("$dir/rtl/$name.sv")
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
# expands the quoted $(SIM_VERILATE_REPORTED) from the tool settings, which
# keeps the simulator's build report in the build log.
verilate_for() {
  if [ "$1" = team ]; then echo '$(SIM_VERILATE_REPORTED) -Wno-fatal'; else echo 'verilator -Wno-fatal'; fi
}
# A mutant often leaves a signal unused, and the bank bench's lint must not stop it.
bank=(BUILD="$dir/build/bank" SIM="$bank_sim" VERILATE="$(verilate_for "$bank_sim")")
top=(BUILD_DIR="$dir/build" SIM="$sim" JOBS="$jobs")
if command -v ccache > /dev/null; then
  # The testbench's C++ is the same in every copy, so the compiler cache gives
  # each build after the first its objects. Paths below the mutant folders are
  # hashed relative to each build folder, so that every copy hits.
  export CCACHE_DIR=$build/ccache CCACHE_BASEDIR=$build/mutants
  top+=(OBJCACHE=ccache)
  if [ "$sim" = team ]; then
    top+=(VERILATE_EXTRA='-MAKEFLAGS "OBJCACHE=ccache"')
  else
    # Verilator otherwise joins its generated files into one per compiler job,
    # and any change misses the cache for a whole group.
    top+=(VERILATE_EXTRA='--output-groups 100000 -MAKEFLAGS "OBJCACHE=ccache"')
  fi
fi

harness_of() {
  if [ "$1" = unit_bank ]; then
    echo "$dir/build/bank/small/Vbank_tb $dir/build/bank/full/Vbank_tb"
  else
    echo "$dir/build/full/$([ "$sim" = team ] && echo team || echo verilator)/harness"
  fi
}

make_for() {
  if [ "$1" = unit_bank ]; then
    make -C "$dir/dv/unit/bank" build "${bank[@]}"
  else
    make -C "$dir/dv" build "${top[@]}"
  fi
}

# own build check
# Every source of the project that the simulator read must be a file of this
# copy, with the inode that it has now, and the mutated unit must be among them. Every name
# of a harness file must lie in its own build folder. Together they show that
# the harness was built from this copy and shares no result with another.
own_build() {
  local binary folder links names files from=$dir
  [ "$1" = unit_bank ] && from=$dir/dv/unit/bank
  for binary in $(harness_of "$1"); do
    [ -x "$binary" ] || { echo "no harness $binary"; return 1; }
    folder=$(dirname "$binary")
    links=$(stat -c %h "$binary")
    names=$(find "$folder" -samefile "$binary" | wc -l)
    [ "$links" -eq "$names" ] || { echo "$binary has $links names, $names of them in its folder"; return 1; }
    files=$(find "$folder" -name '*__verFiles.dat' | head -1)
    [ -n "$files" ] || { echo "no list of the files read beside $binary"; return 1; }
    if ! awk -v here="$(cd "$dir" && pwd -P)" -v from="$(cd "$from" && pwd -P)" -v tree="$(cd "$root" && pwd -P)" \
      -v copies="$(cd "$build/mutants" && pwd -P)" -v unit="${unit:-}" '
      $1 == "S" {
        path = $NF; gsub(/"/, "", path)
        if (path !~ /^\//) path = from "/" path
        if (index(path, here "/") != 1) {
          if (index(path, tree "/") == 1 || index(path, copies "/") == 1) { print "read " path ", outside the copy"; bad = 1 }
          next
        }
        command = "stat -c %i \"" path "\""; command | getline inode; close(command)
        if (inode != $3) { print "read " path " with inode " $3 ", which is now " inode; bad = 1 }
        if (unit != "" && path == here "/" unit) seen = 1
      }
      END {
        if (unit != "" && !seen) { print "the mutated " unit " was not read"; bad = 1 }
        exit bad
      }' "$files"; then
      return 1
    fi
  done
}

# build slots
# Builds beside each other take more CPU time each, and the simulator gives up
# its fast form once that build step passes a limit of CPU time (see Tools,
# section Simulator forms). So at most MUTANT_BUILDS builds run at once, and a
# build that still ends in a slow form is made again alone.
in_slot() {
  local gate slot k status
  exec {gate}> "$locks/gate"
  flock -s "$gate"
  while :; do
    for ((k = 1; k <= slots; k++)); do
      exec {slot}> "$locks/slot$k"
      if flock -n "$slot"; then
        "$@"
        status=$?
        exec {slot}>&- {gate}>&-
        return $status
      fi
      exec {slot}>&-
    done
    sleep 1
  done
}

spent() {
  [ -n "${MUTANT_DEADLINE:-}" ] && [ "$(date +%s)" -ge "$MUTANT_DEADLINE" ]
}

alone() {
  local gate status
  exec {gate}> "$locks/gate"
  flock -x "$gate"
  if spent; then
    exec {gate}>&-
    return 3
  fi
  "$@"
  status=$?
  exec {gate}>&-
  return $status
}

form_of() {
  if [ "$2" = unit_bank ]; then
    [ "$bank_sim" = team ] || return 0
    "$dir/tools/sim_form.sh" --strict "$1"
  else
    [ "$sim" = team ] || return 0
    "$dir/tools/sim_form.sh" --strict "$dir/build/full/team/build.log"
  fi
}

# Builds the harness of one test into the log given, and says why it is unusable.
# After a build beside others that ended in a slow form, later builds of that
# harness are made alone.
build_for() {
  local log=$1 test=$2 start=$SECONDS runner=in_slot kind=top
  [ "$test" = unit_bank ] && kind=bank
  # builds made alone can take hours, so none starts once the step's time is spent
  spent && { echo "not built, the step's time was spent"; return 1; }
  [ -f "$locks/crowded_$kind" ] && runner=alone
  [ $runner = alone ] && touch "$log.alone"
  $runner make_for "$test" > "$log" 2>&1
  case $? in
    0) ;;
    3) echo "not built, the step's time was spent"; return 1 ;;
    *) echo "the build failed"; return 1 ;;
  esac
  if ! form_of "$log" "$test" > "$log.form"; then
    [ $runner = alone ] && { echo "slow form, built alone"; return 1; }
    touch "$locks/crowded_$kind" "$log.alone"
    rm -rf "$dir/build/full" "$dir/build/bank"
    mv "$log" "$log.first"
    alone make_for "$test" > "$log" 2>&1
    case $? in
      0) ;;
      3) echo "not built again, the step's time was spent"; return 1 ;;
      *) echo "the build failed"; return 1 ;;
    esac
    form_of "$log" "$test" > "$log.form" || { echo "slow form, alone as well"; return 1; }
  fi
  own_build "$test" > "$log.own" || { echo "not built from this copy ($(head -1 "$log.own"))"; return 1; }
  echo "$((SECONDS - start))" > "$log.seconds"
}

# The run stops at the first failing check, which already fails the test.
first_failure='^(scoreboard: [^:]+: |FAIL )|%Error|error at cycle'

run_test() {
  local log=$1 test=$2 pid command
  if [ "$test" = unit_bank ]; then
    command=(make -C "$dir/dv/unit/bank" run "${bank[@]}")
  else
    command=(make -C "$dir/dv" run T="$test" "${top[@]}")
  fi
  # the shell's time keyword leaves the CPU time of the run beside its log
  (
    TIMEFORMAT='%U %S'
    time timeout "$timeout_s" "${command[@]}" > "$log" 2>&1
  ) 2> "$log.cpu" &
  pid=$!
  while kill -0 "$pid" 2> /dev/null; do
    if grep -qsE "$first_failure" "$log"; then
      kill $(ps -o pid= --ppid "$pid") 2> /dev/null
      wait "$pid"
      return 1
    fi
    sleep 1
  done
  wait "$pid"
}

cpu_of() {
  awk 'NF == 2 { printf "%.1f", $1 + $2; found = 1 } END { if (!found) printf "?" }' "$1.cpu" 2> /dev/null
}

evidence() {
  grep -m1 -E "$first_failure" "$1" | cut -c1-200
}

# warm build
if [ "$mode" = warm ]; then
  make_for random_1 > "$dir/build.log" 2>&1 && echo "warm built" || echo "warm unbuilt: see $dir/build.log"
  tidy
  exit 0
fi

# build of the unchanged copy
# The top-level harness and the bank bench are built once, for all base tests.
if [ "$mode" = build ]; then
  [ -f "$dir/built" ] && exit 0
  : > "$result"
  status=0
  needs=()
  for test in "${tests[@]}"; do
    if [ "$test" = unit_bank ]; then needs+=(unit_bank); else needs+=(top); fi
  done
  for need in $(printf '%s\n' "${needs[@]}" | sort -u); do
    [ "$need" = top ] && test=random_1 || test=unit_bank
    if ! why=$(build_for "$dir/build_$need.log" "$test"); then
      echo "base unbuilt $need: $why, see $dir/build_$need.log"
      echo "unbuilt $need: $why, see $dir/build_$need.log" >> "$dir/built.new"
      status=1
    else
      echo "base built $need in $(cat "$dir/build_$need.log.seconds") s"
      echo "built $need" >> "$dir/built.new"
    fi
  done
  mv "$dir/built.new" "$dir/built"
  exit $status
fi

# base runs
# Each base test runs on its own, and its line is added to the result when it ends.
if [ "$mode" = base ]; then
  status=0
  for test in "${tests[@]}"; do
    if [ "$test" = unit_bank ]; then need=unit_bank; else need=top; fi
    log=$dir/$test.log
    start=$SECONDS
    if ! grep -qx "built $need" "$dir/built" 2> /dev/null || ! ls $(harness_of "$test") > /dev/null 2>&1; then
      line="$test failed: unbuilt, see $dir/built"
    elif run_test "$log" "$test"; then
      line="$test passed"
    else
      line="$test failed: $(evidence "$log")"
    fi
    [[ $line = *passed ]] || status=1
    echo "$line" >> "$result"
    echo "base $line ($((SECONDS - start)) s, $(cpu_of "$log") s of CPU)"
  done
  exit $status
fi

# mutant run
why=$(build_for "$dir/build.log" "$test") || finish "unbuilt: $why, see $dir/build.log"
start=$SECONDS
run_test "$dir/run.log" "$test"
status=$?
echo "$((SECONDS - start))" > "$dir/run.seconds"
[ $status -eq 124 ] && finish "timeout: $test ran past $timeout_s s"
[ $status -ne 0 ] && finish "killed: $test $(evidence "$dir/run.log" || echo "exit $status")"
finish "survived: $test"
