# Constraints for mz_top

# Times are in picoseconds, the unit of the ASAP7 libraries
set clock_period 1739
set input_delay_max 350
set input_delay_min 40
set output_delay_max 350
set output_delay_min 20

create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty 40 [get_clocks clk]

# Port delays on every port but the clock
set data_inputs [delete_from_list [all_inputs] [get_ports clk]]
set_input_delay -max $input_delay_max -clock clk $data_inputs
set_input_delay -min $input_delay_min -clock clk $data_inputs
set_output_delay -max $output_delay_max -clock clk [all_outputs]
set_output_delay -min $output_delay_min -clock clk [all_outputs]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 [all_outputs]

# Leave the reset out of synthesis timing. Its net has no buffer tree before
# placement, so its fan-out would set the worst path and slow the whole clock.
# The layout flow reads this file without MZ_SDC_STAGE and times the reset.
if {[info exists ::env(MZ_SDC_STAGE)] && $::env(MZ_SDC_STAGE) eq "synth"} {
  set_false_path -from [get_ports rst]
}

# Build for 60 ps more uncertainty in synthesis than the timing report and
# the layout take. Synthesis trades every picosecond of slack for area, and a
# unit that only just meets the clock alone loses up to 150 ps in the merged
# design, which buffers its high fan-out nets only in layout.
if {[info exists ::env(MZ_SDC_STAGE)] && $::env(MZ_SDC_STAGE) eq "synth"} {
  set_clock_uncertainty 100 [get_clocks clk]
}

# Budget hold at the boundaries of a unit layout from the clock port, because
# a unit is timed alone and never against the unit at the other end. Every
# output of a unit must change no earlier than the budget after the clock
# edge, and every input of a unit may count on holding until then. Both
# checks keep the 40 ps clock uncertainty, so each side carries it.
#
# The budget is the earliest that a registered output can change at BC:
#   earliest clock at a register of mz_host at BC, first layout   79.3 ps
#   clock to QN of DFFHQNx1 at BC, driving a BUFx2                31.1 ps
#   sum, rounded down to 5 ps                                     110 ps
# A unit with an earlier register clock meets the budget by delaying its
# outputs, which its own output hold check shows.
set unit_hold_budget 110

# Unit inputs that come straight from ports of the block keep the block's
# own minimum input delay, because no register of another unit drives them
set block_port_inputs [dict create \
  mz_host {axil.* axi.* evt_out.tready} \
  mz_rtx {ddr.*} \
  mz_rx {mac_rx.*} \
  mz_trig {tick.*} \
  mz_txb {mac_tx.tready}]

# Set the budget on both sides of every unit boundary
if {[info exists ::env(DESIGN_NAME)] && $::env(DESIGN_NAME) ne "mz_top"
    && !([info exists ::env(MZ_SDC_STAGE)] && $::env(MZ_SDC_STAGE) eq "synth")} {
  set unit_inputs $data_inputs
  if {[dict exists $block_port_inputs $::env(DESIGN_NAME)]} {
    foreach pattern [dict get $block_port_inputs $::env(DESIGN_NAME)] {
      set ports [get_ports -quiet $pattern]
      if {[llength $ports] == 0} {
        error "no port of $::env(DESIGN_NAME) matches $pattern"
      }
      set unit_inputs [delete_from_list $unit_inputs $ports]
    }
  }
  set_input_delay -min $unit_hold_budget -clock clk $unit_inputs
  set_output_delay -min [expr {-$unit_hold_budget}] -clock clk [all_outputs]
}
