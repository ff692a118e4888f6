# Hold buffers by the kind of pin their path starts from and leads to

proc rk_is_hold_buffer {inst} {
  return [string match $::rk_hold_pattern [$inst getName]]
}

proc rk_cell_kind {inst} {
  set master [$inst getMaster]
  if {[$master isBlock]} {
    return tile
  }
  if {[string match {DFF*} [$master getName]] || [string match {SDF*} [$master getName]]} {
    return flop
  }
  return logic
}

# Kinds of the pins that a buffer's output reaches through further hold buffers
proc rk_hold_ends {inst} {
  upvar #0 rk_hold_end_memo memo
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
      if {[rk_is_hold_buffer $sink]} {
        set kinds [concat $kinds [rk_hold_ends $sink]]
      } else {
        set kind [rk_cell_kind $sink]
        lappend kinds $kind
        set ::rk_hold_pins($kind,[$sink getName]/[[$load getMTerm] getName]) 1
      }
    }
    foreach bterm [$net getBTerms] {
      if {[$bterm getIoType] eq "OUTPUT"} {
        lappend kinds output
        set ::rk_hold_pins(output,[$bterm getName]) 1
      }
    }
  }
  set memo($name) [lsort -unique $kinds]
  return $memo($name)
}

# Kind of the pin that drives a buffer's input, behind further hold buffers
proc rk_hold_start {inst} {
  upvar #0 rk_hold_start_memo memo
  set name [$inst getName]
  if {[info exists memo($name)]} {
    return $memo($name)
  }
  set kind none
  foreach iterm [$inst getITerms] {
    if {![$iterm isInputSignal]} {
      continue
    }
    set net [$iterm getNet]
    if {$net eq "NULL"} {
      continue
    }
    foreach bterm [$net getBTerms] {
      if {[$bterm getIoType] eq "INPUT"} {
        set kind input
      }
    }
    foreach driver [$net getITerms] {
      if {![$driver isOutputSignal]} {
        continue
      }
      set source [$driver getInst]
      if {[rk_is_hold_buffer $source]} {
        set kind [rk_hold_start $source]
      } else {
        set kind [rk_cell_kind $source]
      }
    }
  }
  set memo($name) $kind
  return $kind
}

# The repair names its hold buffers hold<N>
set ::rk_hold_pattern hold*
array unset ::rk_hold_end_memo
array unset ::rk_hold_start_memo
array unset ::rk_hold_pins

set counts [dict create]
set buffers 0
foreach inst [[ord::get_db_block] getInsts] {
  if {![rk_is_hold_buffer $inst]} {
    continue
  }
  incr buffers
  set ends [join [rk_hold_ends $inst] +]
  if {$ends eq ""} {
    set ends none
  }
  dict incr counts "from [rk_hold_start $inst] to $ends"
}

set report [open $::env(REPORTS_DIR)/6_hold_buffers.rpt w]
puts $report "hold buffers $buffers"
foreach path [lsort [dict keys $counts]] {
  puts $report "$path [dict get $counts $path]"
}

# Pins that a hold buffer drives directly
foreach kind {tile flop logic output} {
  puts $report "pins of kind $kind [llength [array names ::rk_hold_pins $kind,*]]"
}
close $report
