# Sign-off sections for syn/pnr.sh, run by the flow after the final extraction. Each section is
# one line, so a missing one shows that its step did not run.
set report_file $::env(REPORTS_DIR)/amb_signoff.rpt
set out [open $report_file w]

# ROUTING
# Every signal net with two or more pins must carry wires.
set block [ord::get_db_block]
set nets 0
set unrouted 0
foreach net [$block getNets] {
  if {[$net isSpecial] || [lsearch -exact {SIGNAL CLOCK RESET} [$net getSigType]] < 0} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr nets
  set wire [$net getWire]
  if {$wire == "NULL" || $wire == ""} {
    incr unrouted
  }
}
puts $out "SECTION routing nets $nets unrouted $unrouted"

# TIMING BY CORNER
# Worst slack, total negative slack and failing endpoints of setup and hold in each corner, over
# every path group (recovery and removal included).
foreach corner {WC BC} {
  foreach {check delay} {setup max hold min} {
    set paths [find_timing_paths -path_delay $delay -scenes $corner -group_path_count 100000 \
      -endpoint_path_count 1 -sort_by_slack]
    set worst ""
    set tns 0.0
    set failing 0
    foreach path $paths {
      set slack [get_property $path slack]
      if {$worst == "" || $slack < $worst} {
        set worst $slack
      }
      if {$slack < 0} {
        set tns [expr {$tns + $slack}]
        incr failing
      }
    }
    if {$worst == ""} {
      set worst none
    } else {
      set worst [format %.1f $worst]
    }
    puts $out [format "SECTION %s %s wns %s tns %.1f failing %d paths %d" $check $corner $worst \
      $tns $failing [llength $paths]]
  }
}

# PORT DELAYS
# Every port but a clock needs a minimum and a maximum delay. The constraints as the tool holds
# them are written out and read back per port.
set sdc_copy $::env(REPORTS_DIR)/amb_signoff_ports.sdc
write_sdc -no_timestamp $sdc_copy
set delays [dict create]
set sdc [open $sdc_copy r]
while {[gets $sdc line] >= 0} {
  if {[regexp {^set_(input|output)_delay .* -(min|max) .*get_ports \{([^\}]+)\}} $line -> dir kind port]} {
    dict lappend delays "$dir $port" $kind
  }
}
close $sdc
set clock_ports {}
foreach clock [all_clocks] {
  foreach source [get_property $clock sources] {
    lappend clock_ports [get_full_name $source]
  }
}
set missing {}
set port_count 0
foreach {dir ports} [list input [all_inputs] output [all_outputs]] {
  foreach port $ports {
    set name [get_full_name $port]
    if {[lsearch -exact $clock_ports $name] >= 0} {
      continue
    }
    incr port_count
    set kinds {}
    if {[dict exists $delays "$dir $name"]} {
      set kinds [dict get $delays "$dir $name"]
    }
    if {[lsearch $kinds min] < 0 || [lsearch $kinds max] < 0} {
      lappend missing $name
    }
  }
}
puts $out "SECTION ports $port_count missing [llength $missing] [lrange $missing 0 9]"

# WORST PATHS
set paths_file $::env(REPORTS_DIR)/amb_signoff_paths.rpt
report_checks -path_delay max -scenes WC -group_path_count 5 -fields {fanout} -digits 1 > $paths_file
report_checks -path_delay min -scenes BC -group_path_count 5 -digits 1 >> $paths_file
puts $out "SECTION end"
close $out
