# Final report of a whole agent: the corner report and the hold buffers

source [file join [file dirname [info script]] corner_report.tcl]
source [file join [file dirname [info script]] hold_buffers.tcl]
