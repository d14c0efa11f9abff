#!/usr/bin/env bash
# usage: equiv_netlist.sh OUT TOP NETLIST FILELIST [NAME=VALUE...]
# Exit status 0 is a proof, 1 a difference and 2 no answer.
set -uo pipefail
source "$(dirname "${BASH_SOURCE[0]}")/equiv_check.sh"

synth_tool=${SYNTH_TOOL:-gatesyn}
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
hints=
if [ -n "$hint_dir" ]; then
  cp -r "$hint_dir" "$out/in/stages" || exit 2
  hints=in/stages
fi

libs=()
for lib in $EQUIV_LIBS; do
  libs+=(--lib "$lib")
done

# reference at the netlist's parameters, read from the file list's own folder
if ! "$synth_tool" ref --top "$top" "${libs[@]}" "${parameters[@]}" -o "$out/in/ref.v" \
  --findings "$out/in/ref.findings" -f "$filelist" > "$out/ref.log" 2>&1; then
  echo "reference not written, see $out/ref.log"
  exit 2
fi
cd "$out" || exit 2

# Synthesis may choose the power-up value of a register without reset, so the
# claim is that each power-up of the netlist acts as one of the RTL.
run_check "$top" "$reset" replace "$hints" "$threads" "$wall_s" $clocks
