# Extra timing report of the device agent's synthesis (tools/synth.tcl extra=),
# before repair: the worst path into each unit, one line an endpoint, into
# $out/extra_paths.txt for syn/synth_report.py. The 1,000 worst endpoints of
# the main report can all fall in one unit and hide the others.
set index 0
set parts {}
foreach {label arguments} {
  "into the remote filter" {-to {u_filter.*}}
  "into the host-request handler" {-to {u_handler.*}}
  "into the coalescer" {-to {u_gpu_port.u_coalescer.*}}
  "into the distributor" {-to {u_gpu_port.u_distributor.*}}
  "into the link port" {-to {u_link_port.*}}
  "into the maintenance engine" {-to {u_maint.*}}
  "into the GPU memory arbiter" {-to {u_mem_arb.*}}
  "into the registers" {-to {u_regs.*}}
} {
  incr index
  report_checks {*}$arguments -path_count 1 -format end -digits 1 > $out/extra_$index.txt
  lappend parts $label $out/extra_$index.txt
}
set channel [open $out/extra_paths.txt w]
foreach {label file} $parts {
  puts $channel "== $label"
  set part [open $file r]
  puts -nonewline $channel [read $part]
  close $part
  file delete $file
}
close $channel
