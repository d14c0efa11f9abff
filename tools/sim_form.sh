#!/bin/sh
# usage: sim_form.sh [--strict | --name] BUILD_LOG
# Names the form of every build report in the log. Without --strict it only
# warns about a slow or unknown form and exits 0 whenever the log can be read.
# With --strict it exits 1 unless every report names the handed form. With
# --name it prints the forms on one line, such as "handed form", and nothing else.
strict=0
name=0
case "${1:-}" in
  --strict) strict=1; shift ;;
  --name) name=1; shift ;;
esac
log=${1:?usage: sim_form.sh [--strict | --name] BUILD_LOG}
[ -r "$log" ] || { echo "sim_form.sh: cannot read $log" >&2; exit 1; }

# one word for each report, which ends at its totals line
# Only the use counts of a build that ended in the handed form hold
# vl-mix.handed, and a build that stepped down says so.
forms=$(awk '
  /^poppy: the build stepped down to a slower program \(form: / {
    slow = $0; sub(/.*\(form: /, "", slow); sub(/\).*/, "", slow)
  }
  /^poppy mix .* taken=/ { slow = "mixed" }
  /^poppy uses .* vl-mix\.handed=[1-9]/ { handed = 1 }
  /^poppy total / {
    print (slow != "" ? slow : handed ? "handed" : "unknown")
    slow = ""; handed = 0; seen = 1
  }
  END { if (!seen) print "none" }' "$log")

# CPU time of the build step, from the phase line that closes each report
cpu=$(awk '/^poppy phase .* name=vl-code / {
    for (i = 1; i <= NF; i++) if ($i ~ /^cpu=/) { sub(/^cpu=/, "", $i); printf "%s%.1f", sep, $i / 1e6; sep = " and " }
  }' "$log")

if [ $name -eq 1 ]; then
  if [ "$forms" = none ]; then echo "no build report"; else echo "$(echo $forms) form${cpu:+, build step $cpu s of CPU time}"; fi
  exit 0
fi

bad=0
for form in $forms; do
  case $form in
    handed) ;;
    none)
      echo "note: $log holds no complete build report, so the simulation form is unknown"
      bad=1 ;;
    unknown)
      echo "note: a build report in $log names no form"
      bad=1 ;;
    *)
      echo "warning: poppy runs this design in its $form form, many times slower"
      bad=1 ;;
  esac
done

if [ $bad -eq 1 ]; then
  # every concurrent assertion refuses the flat form, so only other causes are shown
  sed -n 's/^poppy ladder .* form=\([a-z]*\) -- \(.*\)/  \1 form refused: \2/p' "$log" |
    grep -v 'flat form refused: calls at time 0'
  sed -n 's/^poppy cap .* name=\([a-z-]*\) cause=Time may_take=\([0-9]*\) took=\([0-9]*\).*/  build step \1 stopped at its limit of \2 ms of CPU time (took \3 ms)/p' "$log"
  echo "  see tools/README.rst, section Simulator forms"
fi

[ $strict -eq 1 ] && [ $bad -eq 1 ] && exit 1
exit 0
