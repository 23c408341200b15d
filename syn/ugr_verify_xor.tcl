source $::env(SCRIPTS_DIR)/load.tcl
load_design $::env(UGR_STA_DESIGN) $::env(UGR_STA_SDC)

# the reset exception and the buffering of syn/sta.tcl, so that the slacks compare with its own
set_false_path -from [get_ports rst_n]
repair_design -pre_placement

# flops and macros of a unit, by the prefix of their flattened names
proc registers_under { prefix { skip {} } { empty_ok 0 } } {
  set found {}
  foreach register [all_registers] {
    set name [get_full_name $register]
    if { ![string match "${prefix}*" $name] } {
      continue
    }
    set kept 1
    foreach other $skip {
      if { [string match "${other}*" $name] } {
        set kept 0
      }
    }
    if { $kept } {
      lappend found $register
    }
  }
  if { [llength $found] == 0 && !$empty_ok } {
    error "cross: no register under $prefix"
  }
  return $found
}

set report $::env(REPORTS_DIR)/ugr_synth_cross.rpt
close [open $report w]

# Every class exists in the RTL, so a class without a path stops the script.
proc cross_class { name args } {
  global report
  set ends [find_timing_paths {*}$args -path_delay max -group_path_count 1 -sort_by_slack]
  if { [llength $ends] == 0 } {
    error "cross: no path for $name"
  }
  set worst [lindex $ends 0]
  set slack [format %.1f [get_property $worst slack]]
  set start [get_full_name [get_property $worst startpoint]]
  set end [get_full_name [get_property $worst endpoint]]
  set channel [open $report a]
  puts $channel "ugr cross $name $slack $start $end"
  close $channel
  report_checks {*}$args -path_delay max -fields {slew cap fanout} -digits 1 >> $report
}

set verify_registers [registers_under u_verify.]
set xor_registers [registers_under u_xor.]
set xor_check_registers [registers_under u_xor. {u_xor.u_rebuild. u_xor.g_slot}]
set rebuild_registers [registers_under u_xor.u_rebuild.]
# the accumulator macros count only where the timer takes them for registers, and the report says so
set ram_registers [registers_under u_xor.g_slot {} 1]
set rebuild_ram_registers [concat $rebuild_registers $ram_registers]
set verdict_registers [registers_under u_verify.u_queue.]
set decoder_inputs [get_ports {bf_verify_dec* ms_verify_dec*}]
set verify_outputs [get_ports {verify_out_alloc_* verify_code_* verify_bf_dec_ready* \
  verify_ms_dec_ready verify_out_wr*}]

# member pairs, verdicts and the ready of the rebuild stream into ugr_xor
cross_class verify_to_xor -from $verify_registers -to $xor_registers
cross_class pair_to_check -from $verify_registers -to $xor_check_registers
cross_class verdict_to_xor -from $verdict_registers -to $xor_registers
cross_class ready_to_rebuild -from $verify_registers -to $rebuild_ram_registers
# a decoder drain through the input multiplexer into the member check
cross_class decoder_to_xor -from $decoder_inputs -to $xor_registers
# the rebuild stream into ugr_verify
cross_class xor_to_verify -from $xor_registers -to $verify_registers
cross_class xor_to_verify_outputs -from $xor_registers -to $verify_outputs
# the rebuild stream through the input multiplexer back into the member check
cross_class rebuild_to_check -from $rebuild_registers -to $xor_check_registers

set channel [open $report a]
puts $channel "ugr cross_ram_registers [llength $ram_registers]"
puts $channel "ugr setup_slack WC [sta::worst_slack -max]"
close $channel
