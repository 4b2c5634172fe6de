# ============================================================================
# hds_dpd.sdc : timing constraints of hds_dpd_top at 80 MHz
# ============================================================================

set clock_period   12.5
set input_max      4.0
set input_min      0.5
set output_max     4.0
set output_min     0.5

create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty 0.25 [get_clocks clk]

set data_inputs [list]
foreach port [all_inputs] {
  set name [get_name $port]
  if {$name ne "clk" && $name ne "rst_n"} {
    lappend data_inputs $port
  }
}

# Ports
set_input_delay  -clock clk -max $input_max  $data_inputs
set_input_delay  -clock clk -min $input_min  $data_inputs
set_output_delay -clock clk -max $output_max [all_outputs]
set_output_delay -clock clk -min $output_min [all_outputs]

# Reset is released synchronously by the system, so its removal is timed
set_input_delay  -clock clk -max $input_max  [get_ports rst_n]
set_input_delay  -clock clk -min $input_min  [get_ports rst_n]

set_load 0.02 [all_outputs]
set_driving_cell -lib_cell sg13g2_buf_4 -pin X $data_inputs
