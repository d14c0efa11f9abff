# The synth target runs this from the top of the repository and sets every
# variable that it reads.

proc file_list {path} {
  set words {}
  set channel [open $path r]
  foreach line [split [read $channel] "\n"] {
    regsub {//.*$} $line {} line
    regsub {#.*$} $line {} line
    foreach word $line {
      lappend words $word
    }
  }
  close $channel
  return $words
}

set top $env(SYNTH_TOP)
set out $env(SYNTH_OUT)
file mkdir $out

# libraries
# The standard cells come first because the first library sets the time unit,
# and the macro libraries are in nanoseconds.
foreach lib $env(SYNTH_LIBS) {
  read_liberty $lib
}
foreach lef $env(SYNTH_LEFS) {
  read_lef $lef
}
set_dont_use $env(SYNTH_DONT_USE)

# design
set sources {}
set includes {}
foreach word [file_list $env(SYNTH_FILELIST)] {
  if {[string match +incdir+* $word]} {
    lappend includes -include [string range $word 8 end]
  } else {
    lappend sources $word
  }
}
set parameters {}
foreach assignment $env(SYNTH_PARAMS) {
  lappend parameters -parameter $assignment
}
read_rtl -top $top {*}$includes {*}$parameters {*}$sources
set_reset_inputs $env(SYNTH_RESET)
set_design_rules -no_loops -same_polarity
set_thread_count $env(SYNTH_THREADS)

read_sdc $env(SYNTH_SDC)

# The inner stages guide the equivalence checker and leave the netlist as it is.
if {[info exists env(SYNTH_STAGES)] && $env(SYNTH_STAGES) ne ""} {
  synthesize -stages $env(SYNTH_STAGES)
} else {
  synthesize
}

# reports
report_results > $out/results.rpt
report_checks -path_count $env(SYNTH_PATHS) -format end > $out/endpoints.rpt
report_checks -path_count $env(SYNTH_PATHS) > $out/paths.rpt
report_estimate -path_count 4 > $out/estimate.rpt
report_cell_usage > $out/cells.rpt
report_design_area > $out/area.rpt
write_netlist $out/$top.v
