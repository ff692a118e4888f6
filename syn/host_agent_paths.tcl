# Extra timing report of the host agent's synthesis (tools/synth.tcl extra=),
# before repair: the worst path from the client's write intake, into it, into
# the client pipeline's issue register and stage 1, into its state and data
# banks, into each unit outside the client and out of the fabric port and the
# proxy, one line an endpoint, into $out/extra_paths.txt for
# syn/synth_report.py.
set index 0
set parts {}
foreach {label arguments} {
  "from the write intake" {-from {u_client.u_write_intake.*}}
  "into the write intake" {-to {u_client.u_write_intake.*}}
  "into the issue register" {-to {u_client.u_pipe.i_line_reg*}}
  "into stage 1's line" {-to {u_client.u_pipe.s1_line_reg*}}
  "into the state banks" {-to {u_client.u_pipe.u_lookup.g_state*}}
  "into the data banks" {-to {u_client.u_pipe.u_push.u_data.g_data*}}
  "into the fabric port" {-to {u_fabric_port.*}}
  "into the proxy" {-to {u_proxy.*}}
  "into the link port" {-to {u_link_port.*}}
  "into the registers" {-to {u_regs.*}}
  "from the fabric port" {-from {u_fabric_port.*}}
  "from the proxy" {-from {u_proxy.*}}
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
