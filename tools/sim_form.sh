#!/bin/sh
# usage: sim_form.sh BUILD_LOG
# The mixed form gives the same results as the handed form, only far slower,
# so this prints a warning and exits 0 whenever the log can be read.
log=${1:?usage: sim_form.sh BUILD_LOG}
[ -r "$log" ] || { echo "sim_form.sh: cannot read $log" >&2; exit 1; }

if ! grep -q '^poppy phase ' "$log"; then
  echo "note: $log holds no build report, so the simulation form is unknown"
  exit 0
fi

# every concurrent assertion refuses the flat form, so only other causes are shown
if grep -q '^poppy mix .* taken=' "$log"; then
  echo "warning: poppy runs this design in its mixed form, many times slower"
  sed -n 's/^poppy ladder .* form=\([a-z]*\) -- \(.*\)/  \1 form refused: \2/p' "$log" |
    grep -v 'flat form refused: calls at time 0'
  echo "  see tools/README.rst, section Simulator forms"
fi
exit 0
