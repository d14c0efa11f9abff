# Sourced by equiv_netlist.sh and equiv_unit.sh.

# usage: run_check TOP RESET MODE HINTS THREADS WALL_S CLOCK...
# Writes job.yaml in the current folder, whose in/ holds ref.v, its boxes and
# net.v, runs the checker on it and prints the verdict line. Returns 0 on a
# proof, 1 on a difference and 2 on anything else. HINTS and THREADS may be
# empty.
run_check() {
  local top=$1 reset=$2 mode=$3 hints=$4 threads=$5 wall_s=$6
  shift 6
  local equiv_tool=${EQUIV_TOOL:-eqcheck}

  local quoted=() lib
  for lib in $EQUIV_LIBS; do
    quoted+=("'$lib'")
  done
  local clock_list=() name
  for name in "$@"; do
    clock_list+=("'$name'")
  done

  # Several clocks, such as sources that clock their own capture cells, need
  # the rule on pulses at clocks and resets off. Glitches and crossings are
  # then left to the timing and crossing checks.
  local extra=()
  [ ${#clock_list[@]} -gt 1 ] && extra+=("control_rule: off")
  [ -n "$hints" ] && extra+=("hints: ['$hints']")
  [ -n "$threads" ] && extra+=("threads: $threads")

  {
    cat << JOB
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [$(IFS=,; echo "${quoted[*]}")]
mode: $mode
reset: {$reset: 0}
reset_cycles: 1
golden_x: free
coarse_cells: true
clock: [$(IFS=,; echo "${clock_list[*]}")]
budget_wall_s: $wall_s
report_json: in/report.json
JOB
    [ ${#extra[@]} -eq 0 ] || printf '%s\n' "${extra[@]}"
  } > job.yaml

  timeout $((wall_s + 120)) "$equiv_tool" --config job.yaml > check.log 2>&1
  local status=$?
  local verdict
  verdict=$(grep -m1 -o 'Verdict: .*' check.log | cut -c10-300)
  echo "${verdict:-no verdict (exit $status), see $PWD/check.log}"
  case $status in
    0) return 0 ;;
    1) return 1 ;;
    *) return 2 ;;
  esac
}
