# Layout sign-off checks

source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc

set out_dir $::env(MZ_SIGNOFF_DIR)
file mkdir $out_dir
set failures {}

# Time with the extracted wires at both corners
if { [file exists $::env(RESULTS_DIR)/6_final.spef] } {
  read_spef $::env(RESULTS_DIR)/6_final.spef
} else {
  lappend failures "no extracted parasitics (6_final.spef)"
}
set_propagated_clock [all_clocks]
foreach corner {WC BC} {
  set setup [worst_slack -corner $corner -max]
  set hold [worst_slack -corner $corner -min]
  puts "signoff: corner $corner setup slack [format %.1f $setup] ps, hold slack [format %.1f $hold] ps"
  if { $setup < 0 } { lappend failures "setup slack $setup ps at $corner" }
  if { $hold < 0 } { lappend failures "hold slack $hold ps at $corner" }
  report_checks -corner $corner -path_delay max -digits 1 > $out_dir/setup_$corner.rpt
  report_checks -corner $corner -path_delay min -digits 1 > $out_dir/hold_$corner.rpt
}

# Report hold at the ports on their own, because in a unit run they carry
# the hold budget between units
proc worst_path_slack { paths } {
  set worst ""
  foreach path $paths {
    set slack [get_property $path slack]
    if { $worst eq "" || $slack < $worst } { set worst $slack }
  }
  if { $worst eq "" } { return "none" }
  return [format %.1f $worst]
}
set data_inputs [delete_from_list [all_inputs] [get_ports clk]]
foreach corner {WC BC} {
  set input_hold [worst_path_slack [find_timing_paths -from $data_inputs -path_delay min -corner $corner]]
  set output_hold [worst_path_slack [find_timing_paths -to [all_outputs] -path_delay min -corner $corner]]
  puts "signoff: corner $corner port hold slack, inputs $input_hold ps, outputs $output_hold ps"
}

# Find the earliest clock edge at a register, the base of the hold budget
set earliest ""
foreach clock_pin [all_registers -edge_triggered -clock_pins] {
  set arrival [get_property $clock_pin arrival_min_rise]
  if { $earliest eq "" || $arrival < $earliest } { set earliest $arrival }
}
if { $earliest eq "" } {
  puts "signoff: no register clock pin"
  lappend failures "no register clock pin"
} else {
  puts "signoff: earliest register clock [format %.1f $earliest] ps"
}

# Find signal nets without wires
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if { [$net getSigType] ne "SIGNAL" } { continue }
  if { [llength [$net getITerms]] + [llength [$net getBTerms]] < 2 } { continue }
  if { [$net getWire] eq "NULL" } {
    incr unrouted
    if { $unrouted <= 10 } { puts "signoff: unrouted net [$net getName]" }
  }
}
puts "signoff: unrouted signal nets $unrouted"
if { $unrouted > 0 } { lappend failures "$unrouted unrouted nets" }

# Count the router's remaining violations. The flow always asks the router
# for this report, so a missing one fails.
set drc_file $::env(REPORTS_DIR)/5_route_drc.rpt
if { [file exists $drc_file] } {
  set handle [open $drc_file]
  set violations [regexp -all -line {^\s*violation type:} [read $handle]]
  close $handle
  puts "signoff: router violations $violations"
  if { $violations > 0 } { lappend failures "$violations router violations" }
} else {
  puts "signoff: no router violation report"
  lappend failures "no router violation report (5_route_drc.rpt)"
}

# Check the final layout against the design rules, because routing after the
# router's own report (timing repair, fill) could leave violations it lacks
set final_drc_file $out_dir/final_drc.rpt
drt::check_drc -output_file $final_drc_file
if { [file exists $final_drc_file] } {
  set handle [open $final_drc_file]
  set final_report [read $handle]
  close $handle
  set final_violations [regexp -all -line {^\s*violation type:} $final_report]
  puts "signoff: final layout violations $final_violations"
  if { $final_violations > 0 } { lappend failures "$final_violations violations in the final layout" }
  # A report with text but no violation line is one this script cannot read
  if { $final_violations == 0 && [string trim $final_report] ne "" } {
    puts "signoff: FAILED unread final layout violation report"
    lappend failures "unread violation report of the final layout"
  }
} else {
  puts "signoff: no final layout violation report"
  lappend failures "no violation report of the final layout"
}

# Find ports without a minimum or maximum delay, and endpoints without
# timing. The check returns 1 when it finds nothing.
set clean [check_setup -verbose -no_input_delay -no_output_delay -unconstrained_endpoints -no_clock -loops]
puts "signoff: constraint findings [expr { $clean ? "none" : "present" }]"
if { !$clean } { lappend failures "ports or endpoints without constraints (see the sign-off log)" }

# Write the routed netlist without fill and tap cells for the equivalence check
write_verilog -remove_cells $::env(MZ_PHYSICAL_CELLS) $out_dir/$::env(DESIGN_NAME)_routed.v

# Write the verdict for the Makefile, because the flow's run step hides the exit code
set result [open $out_dir/result.txt w]
if { [llength $failures] > 0 } {
  foreach failure $failures {
    puts "signoff: FAILED $failure"
    puts $result "FAILED $failure"
  }
} else {
  puts "signoff: passed"
  puts $result "passed"
}
close $result
exit [expr { [llength $failures] > 0 }]
