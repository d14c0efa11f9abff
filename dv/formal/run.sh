#!/usr/bin/env bash
# usage: run.sh HARNESS.TASK OUT [ROOT]
# Runs task TASK of dv/formal/HARNESS.sby, taken from the tree below ROOT (the
# repository by default), in the folder OUT, and writes PASS or FAIL with its
# time to OUT/result.
#
# Every dv/formal/*.sby file is one harness. It names its own sources in its
# [files] section, relative to dv/formal, so that a copy of the tree proves
# the copy. Its [tasks] section holds one task name per line, and make formal
# runs every task of every harness. A task passes only on a PASS verdict
# within FORMAL_TIMEOUT seconds of CPU time in each of its processes. The limit
# counts CPU time rather than wall-clock time, so that other jobs on the
# machine slow a proof down without changing its verdict. FORMAL_WALL_LIMIT
# (three times as long by default) stops a run that waits on anything else.
set -u -o pipefail

proof=$1
out=$2
here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "${3:-$here/../..}" && pwd)
limit=${FORMAL_TIMEOUT:-600}
wall_limit=${FORMAL_WALL_LIMIT:-$((3 * limit))}
harness=${proof%%.*}
task=${proof#*.}

rm -rf "$out"
mkdir -p "$out"
out=$(cd "$out" && pwd)

start=$(date +%s)
# The kernel sends SIGXCPU at the soft limit and SIGKILL at the hard one, so
# a kill for any other reason, such as lack of memory, can be told apart. The
# hard limit is a little higher for an engine that ignores SIGXCPU.
(cd "$root/dv/formal" && ulimit -c 0 && ulimit -S -t "$limit" && ulimit -H -t $((limit + 5)) &&
  timeout "$wall_limit" sby -f -d "$out/run" "$harness.sby" "$task") \
  > "$out/sby.log" 2>&1
status=$?
seconds=$(( $(date +%s) - start ))

cd "$out"
verdict=$(sed -n 's/.*DONE (\([A-Z]*\), rc=.*/\1/p' sby.log | tail -1)
engine=$(sed -n 's/.*summary: engine_[0-9]* (\(.*\)) returned .*/\1/p' sby.log | head -1)
# deepest step that the bmc3 engine finished without a counterexample
step=$(sed -n 's/.*engine_0: \([0-9]*\) + : Var.*/\1/p' sby.log | tail -1)
signal=$(sed -n 's/.*finished (returncode=-\([0-9]*\)).*/\1/p' sby.log | head -1)
# CPU time of every process of the run, which sby gives in its summary
cpu=$(sed -n 's/.*Elapsed process time .*(\([0-9]*\)).*/\1/p' sby.log | tail -1)
if [ $status -eq 124 ]; then
  echo "FAIL $proof timed out after $wall_limit s${step:+, no counterexample up to step $step}" > result
elif [ "$signal" = 24 ] || { [ "$signal" = 9 ] && [ "${cpu:-0}" -gt "$limit" ]; }; then
  echo "FAIL $proof stopped at $limit s of CPU time after ${seconds} s${step:+, no counterexample up to step $step}" > result
elif [ -n "$signal" ]; then
  echo "FAIL $proof killed by signal $signal after ${cpu:-unknown} s of CPU time, short of the $limit s" \
    "limit (lack of memory or a kill from outside)" > result
elif [ "$verdict" = PASS ] && [ $status -eq 0 ]; then
  echo "PASS $proof ${seconds} s (${engine:-engine unknown})" > result
elif [ "$verdict" = FAIL ]; then
  # an induction step's trace shows an unreachable state, not a counterexample
  trace=$(sed -n 's/.*counterexample trace[^:]*: \(.*\)/\1/p' sby.log | grep -v induct | head -1)
  echo "FAIL $proof ${seconds} s, counterexample ${trace:-missing}" > result
else
  echo "FAIL $proof ${seconds} s, no verdict (${verdict:-none}, exit $status)" > result
fi
cat result
