# gatesyn tools/synth.tcl: one block's synthesis, its netlist, stages, cell
# counts and the estimate's latest paths; tools.mk sets the SYNTH_ variables
proc setting {name} {
  if {![info exists ::env($name)] || $::env($name) eq ""} {
    error "synthesis setting $name is not given"
  }
  return $::env($name)
}
proc optional {name} {
  if {[info exists ::env($name)]} {
    return $::env($name)
  }
  return ""
}

set top [setting SYNTH_TOP]
set out [setting SYNTH_OUT]

set_design_rules -same_polarity
set_thread_count [setting SYNTH_THREADS]
if {[info exists ::env(SYNTH_FIGURES)] && $::env(SYNTH_FIGURES) ne ""} {
  set_layout_estimate -figures $::env(SYNTH_FIGURES)
}

foreach lib [setting SYNTH_LIBS] {
  read_liberty $lib
}
foreach lef [setting SYNTH_LEFS] {
  read_lef $lef
}

# sources from the block's file list, which names them from its own folder
set list [setting SYNTH_FILELIST]
set sources [optional SYNTH_EXTRA_FILES]
set handle [open $list]
foreach line [split [read $handle] "\n"] {
  set line [string trim $line]
  if {$line ne "" && ![string match "#*" $line] && ![string match "//*" $line]} {
    lappend sources [file join [file dirname $list] $line]
  }
}
close $handle

# a block without a RAM macro names no black box
set options [list -top $top -include [setting SYNTH_INCLUDE]]
foreach box [optional SYNTH_BLACKBOX] {
  lappend options -blackbox $box
}
read_rtl {*}$options {*}$sources
link_design $top
read_sdc [setting SYNTH_SDC]

file mkdir $out
synthesize -stages $out/stages
write_netlist $out/$top.v
report_cell_usage > $out/cells.txt
report_estimate -path_count 4 > $out/estimate.txt

# the five latest paths, with their slack at the clock; the estimate times
# them against the aim, which leaves part of the period unused
set handle [open $out/estimate.txt]
set text [read $handle]
close $handle
if {![regexp {of which the aim leaves ([0-9.]+) unused} $text -> unused]} {
  error "no aim in $out/estimate.txt"
}
set paths {}
foreach {- from to slack} [regexp -all -inline -line {^Path from (\S+) to (\S+):.* slack (-?[0-9.]+)$} $text] {
  lappend paths [list [expr {$slack + $unused}] $from $to]
}
if {[llength $paths] < 5} {
  error "fewer than five paths in $out/estimate.txt"
}
set rank 0
foreach path [lrange [lsort -real -index 0 $paths] 0 4] {
  lassign $path slack from to
  puts [format "latest path %d: slack %.2f ns, from %s to %s" [incr rank] $slack $from $to]
}
