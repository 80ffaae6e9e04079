# Synthesis of one top at one corner, started by tools/synth_run.py

# DONT_USE, LEFS, LIBS and PARAMETERS (NAME=VALUE of the top) are Tcl lists, and
# GOAL is balanced or speed. STAGES, when given, is the folder of inner stages
# that eqcheck takes as hints. The standard-cell Liberty files come before the
# macros' because the first file read sets the time unit (ps for the cells, ns
# for the macros).

lassign $argv top file_list sdc out threads dont_use lefs libs parameters goal stages

set_thread_count $threads
read_liberty -dont_use $dont_use $libs
read_lef $lefs

# Sources from the file list
set files {}
set list_file [open $file_list]
foreach line [split [read $list_file] "\n"] {
  regsub {//.*$} $line {} line
  set line [string trim $line]
  if {$line ne ""} {
    lappend files $line
  }
}
close $list_file

set options {}
foreach parameter $parameters {
  lappend options -parameter $parameter
}
read_rtl -top $top {*}$options $files
set_reset_inputs rst_n

# Registers keep their polarity so that an equivalence check can pair them.
# A build for layout keeps even the macros that nothing reads (two of the dump
# side's buffer register files in the full design), because the equivalence
# reference keeps every macro and a box without a partner leaves the check
# without an answer.
if {$stages ne ""} {
  set_design_rules -same_polarity -keep_macros
} else {
  set_design_rules -same_polarity
}

read_sdc $sdc

# One build from seed 0 at medium effort, named here rather than left to the
# defaults, so that the same RTL gives the same netlist at any thread count
set build_options [list -goal $goal -effort medium -seed 0 -tries 1]
if {$stages ne ""} {
  lappend build_options -stages $stages
}
synthesize {*}$build_options

# Reports
report_results > $out/results.txt
report_estimate -path_count 4 > $out/estimate.txt
report_cell_usage > $out/cells.txt
report_memories > $out/memories.txt
report_checks -path_count 10 > $out/paths.txt
report_checks -path_count 1000000 -format end > $out/endpoints.txt

set latches [all_registers -level_sensitive]
set latch_file [open $out/latches.txt w]
puts $latch_file "latches [llength $latches]"
foreach latch $latches {
  puts $latch_file [get_full_name $latch]
}
close $latch_file

write_netlist $out/netlist.v
