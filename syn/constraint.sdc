# One core clock at 533 MHz. ASAP7 times are in picoseconds.
set clock_port clk
set clk_period 1876

# Each side of a unit boundary gets a fifth of the period; the minimum delays check hold.
# A driving register in the next unit sits behind a clock tree like this unit's own, so
# the minimum input delay adds that tree's latency to the 20 ps of its clock to output.
set clock_tree_latency 150
set input_delay_max [expr {$clk_period * 0.2}]
set input_delay_min [expr {20 + $clock_tree_latency}]
set output_delay_max [expr {$clk_period * 0.2}]
set output_delay_min 20

create_clock -name core_clock -period $clk_period [get_ports $clock_port]

set data_inputs [all_inputs -no_clocks]
set_input_delay -max $input_delay_max -clock core_clock $data_inputs
set_input_delay -min $input_delay_min -clock core_clock $data_inputs
set_output_delay -max $output_delay_max -clock core_clock [all_outputs]
set_output_delay -min $output_delay_min -clock core_clock [all_outputs]

# Reset is left undriven here because the flow buffers its fanout during placement.
foreach port [get_ports -quiet *] {
  if {[get_property $port direction] == "input" && [get_name $port] != $clock_port
      && [get_name $port] != "rst"} {
    set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $port
  }
}
set_load 3.9 [all_outputs]
