#!/usr/bin/env bash
# usage: run.sh ID               apply one row of the mutant table to a copy and run its test
#        run.sh base SIZE TEST   run the test on the unchanged copy at that size
# The outcome is the first word of build/mutants/<id>/result (killed, survived,
# unbuilt, gone, timeout, equivalent, different or unproved), and of
# build/mutants/base/<size>/<test>.result (passed or failed).
set -uo pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
build=${BUILD:-build}
[[ $build = /* ]] || build=$root/$build
timeout_s=${MUTANT_TIMEOUT:-600}
jobs=${BUILD_JOBS:-2}
mkdir -p "$build/mutants"
lock=${MUTANT_LOCK:-$build/mutants/build.lock}

if [ "${1:-}" = base ]; then
  size=${2:?usage: run.sh base SIZE TEST}
  test=${3:?usage: run.sh base SIZE TEST}
else
  id=${1:?usage: run.sh ID | run.sh base SIZE TEST}
  row=$(awk -F'\t' -v id="$id" 'NR > 1 && $1 == id' "$root/dv/mutants/mutants.tsv")
  [ -n "$row" ] || { echo "no row $id in the mutant table"; exit 2; }
  IFS=$'\t' read -r _ unit line _ old new test size <<< "$row"
fi
[ "$test" = unit_bank ] && key=bank-$size || key=$size
if [ -n "${id:-}" ]; then
  dir=$build/mutants/$id
  result=$dir/result
else
  dir=$build/mutants/base/$key
  result=$dir/$test.result
fi

# The copy holds the testbench too, so the mutant and its test stay as they
# were when the run started while the sources are edited.
copy() {
  rm -rf "$dir" && mkdir -p "$dir"
  cp -r "$root/rtl" "$root/dv" "$root/sw" "$root/tools" "$dir/"
}

finish() {
  echo "$1" > "$result"
  echo "${id:-base $size $test} $1"
  [ -n "${MUTANT_KEEP:-}" ] || [ -z "${id:-}" ] || rm -rf "$dir/build"
  [[ $1 = killed* || $1 = equivalent* || $1 = passed* ]]
  exit
}

# apply the row
# The text is looked for at its line, then once anywhere in the file, because
# edits above it move it.
apply() {
  local target=$dir/$unit at
  [ -f "$target" ] || finish "gone: $unit is not in rtl/"
  at=$(awk -v line="$line" -v old="$old" '
    { text = $0; sub(/^[ \t]+/, "", text); sub(/[ \t]+$/, "", text) }
    text == old { if (NR == line + 0) exact = NR; hits++; last = NR }
    END { if (exact) print exact; else if (hits == 1) print last }' "$target")
  [ -n "$at" ] || finish "gone: '$old' not found in $unit"
  mkdir -p "$dir/unchanged"
  cp "$target" "$dir/unchanged/"
  awk -v at="$at" -v new="$new" '
    NR == at + 0 { match($0, /^[ \t]*/); $0 = substr($0, 1, RLENGTH) new } { print }' \
    "$target" > "$target.new" && mv "$target.new" "$target"
  echo "$unit:$at: $new" > "$dir/applied"
}

# proof of equivalence
# The unit, with the packages that it imports and the wrappers that it
# instantiates, is mapped at its default parameters onto the cells of the slow
# corner and compared with its unchanged copy at its ports.
prove() {
  local target=$dir/$unit module sources=() name status took start=$SECONDS top scanned claim
  module=$(basename "$unit" .sv)
  top=$module scanned=("$target")
  local context=$dir/dv/mutants/contexts/$id.sv
  if [ -f "$context" ]; then
    top=$(sed -n 's/^module \([a-z_0-9]*\).*/\1/p' "$context" | head -1)
    scanned+=("$context")
  fi
  for name in $(sed -n 's/.*\<import \([a-z_0-9]*\)::.*/\1/p' "${scanned[@]}" | sort -u) \
    $(grep -hoE '^ *bc_[a-z_0-9]+ +(#|[a-z_0-9]+ *\()' "${scanned[@]}" | grep -oE 'bc_[a-z_0-9]+' | sort -u); do
    [ "$name" != "$module" ] && [ -f "$dir/rtl/$name.sv" ] && sources+=("$dir/rtl/$name.sv")
  done
  if [ "$top" = "$module" ]; then
    prove_unit
    claim="from reset"
  else
    prove_context
    claim="register for register"
  fi
  took="$((SECONDS - start)) s, see $dir/equiv.log"
  case $status in
    0) finish "equivalent: $top equals its unchanged copy $claim ($took)" ;;
    1) finish "different: $top differs from its unchanged copy ($took)" ;;
    *) finish "unproved: no answer for $top ($took)" ;;
  esac
}

prove_unit() {
  local platform=${PLATFORM_DIR:-${FLOW_HOME:+$FLOW_HOME/platforms/asap7}}
  [ -n "${EQUIV_LIBS:-$platform}" ] || finish "unproved: FLOW_HOME is not set"
  EQUIV_LIBS=${EQUIV_LIBS:-$(echo "$platform"/lib/NLDM/asap7sc7p5t_{AO,INVBUF,OA,SIMPLE,SEQ}_RVT_SS_nldm_2*.lib*)} \
    "$dir/tools/equiv_unit.sh" "$dir/equiv" "$top" "$dir/unchanged/$(basename "$unit")" \
    "$target" "${sources[@]}" > "$dir/equiv.log" 2>&1
  status=$?
}

# A context instantiates the unit as its parent does, so outputs that the
# parent leaves open drop out of the claim. The unit's unreset data registers
# reach its outputs, and the netlist checker then finds differences even
# between two unchanged copies, so eqy compares the flattened designs with
# their registers matched by name. Yosys's own induction tries each partition
# first, because starting the formal flow for each of the rate limiter's
# hundreds of partitions took most of the budget.
prove_context() {
  local side file
  mkdir -p "$dir/equiv"
  {
    for side in gold gate; do
      [ $side = gold ] && file=$dir/unchanged/$(basename "$unit") || file=$target
      printf '[%s]\nread_slang %s %s %s --top %s\nprep -flatten -top %s\nopt_clean -purge\n\n' \
        $side "${sources[*]}" "$file" "$context" "$top" "$top"
    done
    printf '[strategy sat]\nuse sat\ndepth 4\n\n'
    printf '[strategy sby]\nuse sby\ndepth 4\nengine smtbmc bitwuzla\n'
  } > "$dir/equiv/proof.eqy"
  (cd "$dir/equiv" && timeout "${EQY_TIMEOUT:-600}" eqy -f proof.eqy > "$dir/equiv.log" 2>&1)
  status=$?
  if [ $status -eq 0 ]; then
    return
  elif grep -q 'partitions not equivalent' "$dir/equiv.log"; then
    status=1
  else
    status=2
  fi
}

# The bank bench runs one of its own configurations, and the top-level harness
# one size of the design. A mutant often leaves a signal unused, and the bank
# bench's lint must not stop it.
if [ "$test" = unit_bank ]; then
  target=(-C "$dir/dv/unit/bank" BUILD="$dir/build/bank" CONFIGS="$size" SIM=team
    VERILATE='$(SIM_VERILATE_REPORTED) -Wno-fatal')
else
  target=(-C "$dir/dv" BUILD_DIR="$dir/build" SIZE="$size" JOBS="$jobs")
fi

# The testbench's C++ is the same in every copy of a size. Paths below the
# mutant folders are hashed relative to each build folder, so every copy hits.
if command -v ccache > /dev/null; then
  export CCACHE_DIR=$build/ccache CCACHE_BASEDIR=$build/mutants
  target+=(OBJCACHE=ccache VERILATE_EXTRA='-MAKEFLAGS "OBJCACHE=ccache"')
fi

# Full-size builds run alone, because the simulator's fast form has a limit of
# CPU time that the full-size harness passes when other builds run beside it.
# Every other build holds the same lock shared.
built() {
  local mode=-s log=$dir/build.log
  [ "$test" != unit_bank ] && [ "$size" = full ] && mode=-x
  for attempt in 1 2; do
    if [ -n "${MUTANT_DEADLINE:-}" ] && [ "$(date +%s)" -ge "$MUTANT_DEADLINE" ]; then
      echo "not built, the step's time was spent"
      return 1
    fi
    flock "$mode" "$lock" make "${target[@]}" build > "$log" 2>&1 || { echo "the build failed"; return 1; }
    [ "$test" = unit_bank ] || log=$(dirname "$(find "$dir/build" -name harness -type f | head -1)")/build.log
    "$dir/tools/sim_form.sh" --strict "$log" > "$dir/form.log" 2>&1 && { own_build; return; }
    # a build in a slow form is made once more with no other build beside it
    echo "attempt $attempt: $(head -1 "$dir/form.log")" >> "$dir/again.log"
    rm -rf "$dir/build"
    mode=-x
    log=$dir/build.log
  done
  echo "slow form, alone as well"
  return 1
}

# own build check
# Every source of the project that the simulator read must be a file of this
# copy with the inode that it has now, the mutated unit among them, and every
# name of a harness must lie in its own folder.
own_build() {
  local binary files from=$dir
  [ "$test" = unit_bank ] && from=$dir/dv/unit/bank
  for binary in $(find "$dir/build" -type f \( -name harness -o -name Vbank_tb \)); do
    [ "$(stat -c %h "$binary")" -eq "$(find "$(dirname "$binary")" -samefile "$binary" | wc -l)" ] ||
      { echo "$binary has names outside its folder"; return 1; }
    files=$(find "$(dirname "$binary")" -name '*__verFiles.dat' | head -1)
    [ -n "$files" ] || { echo "no list of the files read beside $binary"; return 1; }
    awk -v here="$(cd "$dir" && pwd -P)" -v from="$(cd "$from" && pwd -P)" -v tree="$(cd "$root" && pwd -P)" \
      -v copies="$(cd "$build/mutants" && pwd -P)" -v unit="${unit:-}" '
      $1 == "S" {
        path = $NF; gsub(/"/, "", path)
        if (path !~ /^\//) path = from "/" path
        if (index(path, here "/") != 1) {
          if (index(path, tree "/") == 1 || index(path, copies "/") == 1) { print "read " path; bad = 1 }
          next
        }
        command = "stat -c %i \"" path "\""; command | getline inode; close(command)
        if (inode != $3) { print "read " path " with another inode"; bad = 1 }
        if (path == here "/" unit) seen = 1
      }
      END {
        if (unit != "" && !seen) { print "the mutated " unit " was not read"; bad = 1 }
        exit bad
      }' "$files" || return 1
  done
}

# The run stops at the first failing check, which already fails the test. The
# shell's time keyword leaves the CPU time of the run beside its log.
first_failure='^(scoreboard: [^:]+: |FAIL |[a-z]+: FAIL )|%Error|error at cycle'

run_test() {
  local log=$1 pid
  if [ "$test" = unit_bank ]; then
    set -- make "${target[@]}" run
  else
    set -- make "${target[@]}" run T="$test"
  fi
  ( TIMEFORMAT='%U %S'; time timeout "$timeout_s" "$@" > "$log" 2>&1 ) 2> "$log.cpu" &
  pid=$!
  while kill -0 "$pid" 2> /dev/null; do
    if grep -qsE "$first_failure" "$log"; then
      pkill -P "$pid" 2> /dev/null
      wait "$pid"
      return 1
    fi
    sleep 1
  done
  wait "$pid"
}

# the harness's closing line on an assertion names no assertion, so it comes last
evidence() {
  { grep -E "$first_failure" "$1" | grep -v '^FAIL simulation error'; grep -m1 -E "$first_failure" "$1"; } |
    head -1 | cut -c1-200
}

# unchanged copy
# The first base run of a size builds the copy, and the others wait for it.
if [ -z "${id:-}" ]; then
  exec {guard}> "$build/mutants/base-$key.lock"
  flock "$guard"
  if [ ! -f "$dir/built" ]; then
    copy
    why=$(built) && echo built > "$dir/built" || echo "unbuilt: $why, see $dir" > "$dir/built"
    echo "base $key $(cat "$dir/built")"
  fi
  flock -u "$guard"
  grep -qx built "$dir/built" || finish "failed: $(cat "$dir/built")"
  start=$SECONDS
  run_test "$dir/$test.log" && outcome=passed || outcome="failed: $(evidence "$dir/$test.log")"
  cpu=$(awk 'NF == 2 { printf "%.1f", $1 + $2 }' "$dir/$test.log.cpu")
  finish "$outcome ($((SECONDS - start)) s, ${cpu:-?} s of CPU)"
fi

# mutant
# A mutant build waits for the unchanged copy of its size, which fills the
# compiler cache, so that copies built side by side do not all compile the
# testbench.
copy
apply
[ "$test" = equivalence ] && prove
exec {guard}> "$build/mutants/base-$key.lock"
flock -s "$guard"
exec {guard}>&-
why=$(built) || finish "unbuilt: $why, see $dir"
run_test "$dir/run.log"
case $? in
  0) finish "survived: $test at $size" ;;
  124) finish "timeout: $test ran past $timeout_s s" ;;
  *) finish "killed: $test at $size, $(evidence "$dir/run.log")" ;;
esac
