# Synthesis of one block with gatesyn, and its timing and size reports
#
# Words: top=T list=FILE.f sdc=FILE out=DIR threads=N, and any number of
# lib=FILE, dont_use=PATTERN and param=NAME=VALUE. extra=FILE sources a Tcl
# file of further reports at the end, with $out set. The slow-corner library
# goes first among the libraries, because the first one sets the units.

set top ""
set file_list ""
set sdc ""
set out ""
set threads 2
set libraries {}
set dont_use {}
set parameters {}
set extra ""

foreach word $argv {
  set split [string first = $word]
  if {$split < 1} {
    error "synth.tcl: word without a name: $word"
  }
  set name [string range $word 0 [expr {$split - 1}]]
  set value [string range $word [expr {$split + 1}] end]
  switch -- $name {
    top { set top $value }
    list { set file_list $value }
    sdc { set sdc $value }
    out { set out $value }
    threads { set threads $value }
    lib { lappend libraries $value }
    dont_use { lappend dont_use $value }
    param { lappend parameters $value }
    extra { set extra $value }
    default { error "synth.tcl: unknown word $name" }
  }
}

foreach {name value} [list top $top list $file_list sdc $sdc out $out] {
  if {$value eq ""} {
    error "synth.tcl: $name is not given"
  }
}
if {[llength $libraries] == 0} {
  error "synth.tcl: no library given"
}

# File list: sources and +incdir+ folders, one a line
set sources {}
set includes {}
set channel [open $file_list r]
foreach line [split [read $channel] "\n"] {
  set line [string trim $line]
  if {$line eq "" || [string match "#*" $line] || [string match "//*" $line]} {
    continue
  }
  if {[string match "+incdir+*" $line]} {
    foreach folder [split [string range $line 8 end] +] {
      if {$folder ne ""} {
        lappend includes $folder
      }
    }
  } else {
    lappend sources $line
  }
}
close $channel

# Libraries and settings
set_thread_count $threads
read_liberty $libraries
foreach pattern $dont_use {
  set_dont_use -quiet $pattern
}

set read_options [list -top $top -define SYNTHESIS]
foreach folder $includes {
  lappend read_options -include $folder
}
foreach parameter $parameters {
  lappend read_options -parameter $parameter
}
read_rtl {*}$read_options $sources

set_reset_inputs rst_n
set_design_rules -same_polarity
read_sdc $sdc

# Build
file mkdir $out
synthesize -stages $out/stages
write_netlist $out/netlist.v

# Reports
report_cell_usage > $out/stat.txt
report_results > $out/results.txt
report_wns -digits 1 > $out/wns.txt
report_tns -digits 1 > $out/tns.txt
report_checks -path_count 300 -digits 1 > $out/paths.txt
report_checks -path_count 1000 -format end -digits 1 > $out/endpoints.txt
report_estimate -path_count 4 > $out/estimate.txt
report_memories > $out/memories.txt
if {$extra ne ""} {
  source $extra
}
