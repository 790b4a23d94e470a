# Final layout figures for flow/pnr_report.py: worst and total negative slack per corner from
# OpenSTA on the extracted parasitics, its check_setup, the port delays, routed and unrouted
# signal nets, and the cell usage.
# Runs inside the flow's own set-up: make -f $FLOW_HOME/Makefile ... run RUN_SCRIPT=<this>.
source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
set_propagated_clock [all_clocks]
# Sign-off times the reset pins too, whatever a stage's hook did to this setting.
set ::sta_recovery_removal_checks_enabled 1

set spef $::env(RESULTS_DIR)/6_final.spef
if { ![file exists $spef] } {
  error "no extracted parasitics $spef"
}
read_spef $spef

foreach corner $::env(CORNERS) {
  set scene [sta::find_scene $corner]
  foreach {check min_max} {setup max hold min} {
    set worst [sta::format_time [sta::worst_slack_scene $scene $min_max] 4]
    set total [sta::format_time [sta::total_negative_slack_scene_cmd $scene $min_max] 4]
    puts "pnr-report slack $corner $check worst $worst total $total"
  }
}

# The worst path of each check per corner, in full, as evidence in the log.
foreach corner $::env(CORNERS) {
  report_checks -path_delay max -corner $corner -fields {slew cap fanout} -digits 3
  report_checks -path_delay min -corner $corner -fields {slew cap fanout} -digits 3
}

# OpenSTA's own checks: unclocked registers, unconstrained endpoints, inputs without a
# delay, combinational loops. It returns 1 when it found none; the details go to a report.
set setup_report $::env(REPORTS_DIR)/pnr_report_check_setup.rpt
set setup_clean [check_setup -verbose > $setup_report]
puts "pnr-report check_setup clean $setup_clean"

# Every port but the clock needs an input or output delay, both a maximum (setup) and a
# minimum (hold) one; inputs need a driving cell and outputs a load. OpenSTA has no query for
# these, so the constraints as loaded are written out and read back. write_sdc writes a delay
# line with -min or -max, or with neither when the two are equal.
set constraints $::env(REPORTS_DIR)/pnr_report_constraints.sdc
write_sdc -no_timestamp $constraints
set delayed {set_input_delay,min {} set_input_delay,max {} set_output_delay,min {} \
               set_output_delay,max {}}
set driven {}
set loaded {}
set uncertainty {setup none hold none}
set sdc_file [open $constraints r]
foreach line [split [read $sdc_file] "\n"] {
  if { [regexp {^(set_input_delay|set_output_delay) .*\[get_ports \{([^\}]+)\}\]$} $line \
          -> command ports] } {
    set min_max {}
    if { ![regexp { -max } $line] } {
      lappend min_max min
    }
    if { ![regexp { -min } $line] } {
      lappend min_max max
    }
    foreach bound $min_max {
      dict lappend delayed $command,$bound {*}$ports
    }
  } elseif { [regexp {^set_driving_cell .*\[get_ports \{([^\}]+)\}\]$} $line -> ports] } {
    lappend driven {*}$ports
  } elseif { [regexp {^set_load .*\[get_ports \{([^\}]+)\}\]$} $line -> ports] } {
    lappend loaded {*}$ports
  } elseif { [regexp {^set_clock_uncertainty -(setup|hold) (\S+) } $line -> check value] } {
    dict set uncertainty $check $value
  }
}
close $sdc_file
puts "pnr-report uncertainty setup [dict get $uncertainty setup] hold [dict get $uncertainty hold]"
set clock_ports {}
foreach clock [all_clocks] {
  foreach source [get_property $clock sources] {
    lappend clock_ports [get_full_name $source]
  }
}
foreach {direction command ports environment} [list input set_input_delay [all_inputs] $driven \
                                                    output set_output_delay [all_outputs] $loaded] {
  set missing 0
  set missing_min 0
  set missing_max 0
  set bare 0
  set total 0
  foreach port $ports {
    set name [get_full_name $port]
    if { $name in $clock_ports } {
      continue
    }
    incr total
    set has_min [expr {$name in [dict get $delayed $command,min]}]
    set has_max [expr {$name in [dict get $delayed $command,max]}]
    if { !$has_min || !$has_max } {
      incr missing
      puts "pnr-report $direction port without delay $name (min $has_min max $has_max)"
    }
    incr missing_min [expr {!$has_min}]
    incr missing_max [expr {!$has_max}]
    if { $name ni $environment } {
      incr bare
      puts "pnr-report $direction port without drive or load $name"
    }
  }
  puts "pnr-report ports $direction $total without_delay $missing"
  puts "pnr-report ports $direction $total without_min $missing_min without_max $missing_max\
        without_environment $bare"
}

# A signal net with two or more pins must have a wire; a net with one pin has nothing to route.
set routed 0
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if { [$net getSigType] in {POWER GROUND} } {
    continue
  }
  if { [llength [$net getITerms]] + [llength [$net getBTerms]] < 2 } {
    continue
  }
  if { [$net getWire] == "NULL" } {
    incr unrouted
  } else {
    incr routed
  }
}
puts "pnr-report nets routed $routed unrouted $unrouted design_is_routed [design_is_routed]"

report_cell_usage
puts "pnr-report done"
