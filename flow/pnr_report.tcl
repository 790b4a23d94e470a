# Final layout figures for flow/pnr_report.py: worst and total negative slack per corner from
# OpenSTA on the extracted parasitics, routed and unrouted signal nets, and the cell usage.
# Runs inside the flow's own set-up: make -f $FLOW_HOME/Makefile ... run RUN_SCRIPT=<this>.
source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
set_propagated_clock [all_clocks]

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
