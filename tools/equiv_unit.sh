#!/usr/bin/env bash
# usage: equiv_unit.sh OUT TOP GOLDEN CANDIDATE [SOURCE...]
# Exit status 0 is a proof, 1 a difference and 2 no answer.
set -uo pipefail
source "$(dirname "${BASH_SOURCE[0]}")/equiv_check.sh"

synth_tool=${SYNTH_TOOL:-gatesyn}
clock=${EQUIV_CLOCK:-i_clk}
reset=${EQUIV_RESET:-i_rst_n}
wall_s=${EQUIV_WALL_S:-60}
[ $# -ge 4 ] || { echo "usage: equiv_unit.sh OUT TOP GOLDEN CANDIDATE [SOURCE...]"; exit 2; }
[ -n "${EQUIV_LIBS:-}" ] || { echo "EQUIV_LIBS names no library"; exit 2; }
out_dir=$1
top=$2
golden=$(realpath "$3")
candidate=$(realpath "$4")
shift 4
sources=()
for source in "$@"; do
  sources+=("$(realpath "$source")")
done

# The checker refuses a path through a symbolic link and inputs in its own
# folder, so it runs in the real folder with its inputs one folder below.
mkdir -p "$out_dir" || exit 2
out=$(cd "$out_dir" && pwd -P)
rm -rf "$out/in"
mkdir -p "$out/in"
cd "$out" || exit 2

libs=()
for lib in $EQUIV_LIBS; do
  libs+=(--lib "$lib")
done

# reference and netlist
if ! "$synth_tool" ref --top "$top" "${libs[@]}" -o in/ref.v --findings in/ref.findings \
  "${sources[@]}" "$golden" > ref.log 2>&1; then
  echo "reference not written, see $out/ref.log"
  exit 2
fi
if ! "$synth_tool" --top "$top" "${libs[@]}" --reset "$reset" --same-polarity --stages in/stages \
  -o in/net.v "${sources[@]}" "$candidate" > synth.log 2>&1; then
  echo "candidate not synthesized, see $out/synth.log"
  exit 2
fi

# The claim is made from reset, because every control register of the units
# is reset and nothing relies on its power-up value.
run_check "$top" "$reset" reset in/stages "" "$wall_s" "$clock"
