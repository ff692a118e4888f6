# Hold buffers by the kind of pin they lead to

proc rk_hold_kinds {inst} {
  upvar #0 rk_hold_memo memo
  set name [$inst getName]
  if {[info exists memo($name)]} {
    return $memo($name)
  }
  set kinds {}
  foreach iterm [$inst getITerms] {
    if {![$iterm isOutputSignal]} {
      continue
    }
    set net [$iterm getNet]
    if {$net eq "NULL"} {
      continue
    }
    foreach load [$net getITerms] {
      if {![$load isInputSignal]} {
        continue
      }
      set sink [$load getInst]
      set master [$sink getMaster]
      if {[rk_is_hold_buffer $sink]} {
        set kinds [concat $kinds [rk_hold_kinds $sink]]
      } elseif {[$master isBlock]} {
        lappend kinds tile
      } elseif {[string match {DFF*} [$master getName]] || [string match {SDF*} [$master getName]]} {
        lappend kinds flop
      } else {
        lappend kinds logic
      }
    }
    foreach bterm [$net getBTerms] {
      if {[$bterm getIoType] eq "OUTPUT"} {
        lappend kinds output
      }
    }
  }
  set memo($name) [lsort -unique $kinds]
  return $memo($name)
}

proc rk_is_hold_buffer {inst} {
  return [string match $::rk_hold_pattern [$inst getName]]
}

# The repair names its hold buffers hold<N>
set ::rk_hold_pattern hold*
array unset ::rk_hold_memo

set counts [dict create]
set buffers 0
foreach inst [[ord::get_db_block] getInsts] {
  if {![rk_is_hold_buffer $inst]} {
    continue
  }
  incr buffers
  set kind [join [rk_hold_kinds $inst] +]
  if {$kind eq ""} {
    set kind none
  }
  dict incr counts $kind
}

set report [open $::env(REPORTS_DIR)/6_hold_buffers.rpt w]
puts $report "hold buffers $buffers"
foreach kind [lsort [dict keys $counts]] {
  puts $report "ending at $kind [dict get $counts $kind]"
}
close $report
