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

# Time the minimum input delays of a unit layout from the clock pin of one of
# its flip-flops. The inputs of a unit come from registers of other units on
# the same clock tree, so a delay taken from the clock port would leave out
# the tree's latency and ask for hold buffers on every input. The clock
# uncertainty covers the skew between that flip-flop and the others.
if {[info exists ::env(DESIGN_NAME)] && $::env(DESIGN_NAME) ne "mz_top"
    && !([info exists ::env(MZ_SDC_STAGE)] && $::env(MZ_SDC_STAGE) eq "synth")} {
  foreach clock_pin [all_registers -edge_triggered -clock_pins] {
    if {[string match DFF* [get_property [get_cells -of_objects $clock_pin] ref_name]]} {
      set reference_clock_pin $clock_pin
      break
    }
  }
  set_input_delay -min $input_delay_min -clock clk -reference_pin $reference_clock_pin $data_inputs
}
