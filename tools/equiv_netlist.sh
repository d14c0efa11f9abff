#!/usr/bin/env bash
# usage: equiv_netlist.sh OUT TOP NETLIST FILELIST [NAME=VALUE...]
# Exit status 0 is a proof, 1 a difference and 2 no answer.
set -uo pipefail

synth_tool=${SYNTH_TOOL:-gatesyn}
equiv_tool=${EQUIV_TOOL:-eqcheck}
clocks=${EQUIV_CLOCKS:-i_clk}
reset=${EQUIV_RESET:-i_rst_n}
wall_s=${EQUIV_WALL_S:-1800}
threads=${EQUIV_THREADS:-2}
[ $# -ge 4 ] || { echo "usage: equiv_netlist.sh OUT TOP NETLIST FILELIST [NAME=VALUE...]"; exit 2; }
[ -n "${EQUIV_LIBS:-}" ] || { echo "EQUIV_LIBS names no library"; exit 2; }
out_dir=$1
top=$2
netlist=$(realpath "$3") || { echo "no netlist $3"; exit 2; }
filelist=$4
shift 4
parameters=()
for assignment in "$@"; do
  parameters+=(-G "$assignment")
done
hint_dir=
if [ -n "${EQUIV_HINTS:-}" ]; then
  hint_dir=$(realpath "$EQUIV_HINTS") || { echo "no hints folder $EQUIV_HINTS"; exit 2; }
fi

# The checker refuses a path through a symbolic link and inputs in its own
# folder, so it runs in the real folder with copies of its inputs one folder
# below.
mkdir -p "$out_dir" || exit 2
out=$(cd "$out_dir" && pwd -P)
rm -rf "$out/in"
mkdir -p "$out/in"
cp "$netlist" "$out/in/net.v" || exit 2
hint_list=
if [ -n "$hint_dir" ]; then
  cp -r "$hint_dir" "$out/in/stages" || exit 2
  hint_list="hints: ['in/stages']"
fi

libs=()
quoted=()
for lib in $EQUIV_LIBS; do
  libs+=(--lib "$lib")
  quoted+=("'$lib'")
done

# reference at the netlist's parameters, read from the file list's own folder
if ! "$synth_tool" ref --top "$top" "${libs[@]}" "${parameters[@]}" -o "$out/in/ref.v" \
  --findings "$out/in/ref.findings" -f "$filelist" > "$out/ref.log" 2>&1; then
  echo "reference not written, see $out/ref.log"
  exit 2
fi
cd "$out" || exit 2

# Several clocks, such as sources that clock their own capture cells, need
# the rule on pulses at clocks and resets off. Glitches and crossings are then
# left to the timing and crossing checks.
clock_list=()
for name in $clocks; do
  clock_list+=("'$name'")
done
control_rule=
[ ${#clock_list[@]} -gt 1 ] && control_rule="control_rule: off"

# Synthesis may choose the power-up value of a register without reset, so the
# claim is that each power-up of the netlist acts as one of the RTL.
libraries=$(IFS=,; echo "${quoted[*]}")
clock_names=$(IFS=,; echo "${clock_list[*]}")
cat > job.yaml << EOF
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [$libraries]
mode: replace
reset: {$reset: 0}
reset_cycles: 1
golden_x: free
coarse_cells: true
clock: [$clock_names]
$control_rule
$hint_list
threads: $threads
budget_wall_s: $wall_s
report_json: in/report.json
EOF

timeout $((wall_s + 120)) "$equiv_tool" --config job.yaml > check.log 2>&1
status=$?
verdict=$(grep -m1 -o 'Verdict: .*' check.log | cut -c10-300)
echo "${verdict:-no verdict (exit $status), see $out/check.log}"
case $status in
  0) exit 0 ;;
  1) exit 1 ;;
  *) exit 2 ;;
esac
