# Constraints for the S-box study stages

# Times are in picoseconds, the unit of the ASAP7 libraries
set clock_period 1739

create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty 40 [get_clocks clk]

# Ports feed and leave registers, as inside the cipher pipeline
set data_inputs [delete_from_list [all_inputs] [get_ports clk]]
set_input_delay -max 350 -clock clk $data_inputs
set_input_delay -min 40 -clock clk $data_inputs
set_output_delay -max 350 -clock clk [all_outputs]
set_output_delay -min 20 -clock clk [all_outputs]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 [all_outputs]

if {[info exists ::env(MZ_SDC_STAGE)] && $::env(MZ_SDC_STAGE) eq "synth"} {
  set_false_path -from [get_ports rst]
}
