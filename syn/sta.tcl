source $::env(SCRIPTS_DIR)/load.tcl
load_design $::env(UGR_STA_DESIGN) $::env(UGR_STA_SDC)

# Before placement the reset nets are unbuffered, so only data pins are timed.
if { $::env(UGR_STA_STAGE) == "synth" } {
  set reset_ports [get_ports -quiet rst_n]
  if { [llength $reset_ports] > 0 } {
    set_false_path -from $reset_ports
  }
  # The units of ugr_top take their reset from the synchronizer, which is just as unbuffered.
  set reset_nets [get_nets -quiet sync_rst_n]
  if { [llength $reset_nets] > 0 } {
    set_false_path -through $reset_nets
  }
}

# cells and macros as read
set block [ord::get_db_block]
set cell_count 0
set cell_area 0
set macros [dict create]
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  incr cell_count
  set cell_area [expr { $cell_area + [$master getWidth] * [$master getHeight] }]
  if { [$master isBlock] } {
    dict incr macros [$master getName]
  }
}
set microns [$block getDbUnitsPerMicron]
set cell_area [expr { double($cell_area) / ($microns * $microns) }]

# Yosys leaves nets into macro pins unbuffered (one gate driving 100 or more regfile address pins),
# and placement buffers them anyway, so they are buffered here before the synthesis figure is taken.
if { $::env(UGR_STA_STAGE) == "synth" } {
  repair_design -pre_placement
}

if { $::env(UGR_STA_STAGE) != "synth" } {
  if { [file exists $::env(RESULTS_DIR)/6_final.spef] } {
    read_spef $::env(RESULTS_DIR)/6_final.spef
  } else {
    estimate_parasitics -global_routing
  }
}

# port paths apart from register paths
set registers [all_registers]
group_path -name in2reg -from [all_inputs] -to $registers
group_path -name reg2out -from $registers -to [all_outputs]
group_path -name in2out -from [all_inputs] -to [all_outputs]
group_path -name reg2reg -from $registers -to $registers

# slack of every port, to estimate paths between units
set channel [open $::env(REPORTS_DIR)/ugr_$::env(UGR_STA_STAGE)_ports.rpt w]
foreach port [get_ports *] {
  puts $channel "[get_property $port direction] [get_full_name $port]\
    [get_property $port slack_max]"
}
close $channel

set report $::env(REPORTS_DIR)/ugr_$::env(UGR_STA_STAGE)_timing.rpt
set channel [open $report w]
puts $channel "ugr cells $cell_count"
puts $channel "ugr cell_area [format %.1f $cell_area]"
dict for {name count} $macros {
  puts $channel "ugr macro $name $count"
}
close $channel
foreach corner $::env(UGR_STA_CORNERS) {
  report_checks -scenes $corner -path_delay max -group_path_count 5 \
    -fields {slew cap fanout} -digits 1 >> $report
  report_checks -scenes $corner -path_delay min -group_path_count 5 -digits 1 >> $report
  set channel [open $report a]
  puts $channel "ugr setup_slack $corner [sta::worst_slack -scene $corner -max]"
  puts $channel "ugr hold_slack $corner [sta::worst_slack -scene $corner -min]"
  close $channel
}

if { $::env(UGR_STA_STAGE) != "synth" } {
  set unrouted 0
  foreach net [[ord::get_db_block] getNets] {
    if { [$net getSigType] == "POWER" || [$net getSigType] == "GROUND" } {
      continue
    }
    set pins [expr { [llength [$net getITerms]] + [llength [$net getBTerms]] }]
    if { $pins >= 2 && [$net getWire] == "NULL" } {
      incr unrouted
    }
  }
  set channel [open $report a]
  puts $channel "ugr unrouted_nets $unrouted"
  close $channel
}
