# Constraints of fme's chroma engine synthesized on its own, ASAP7 (times in
# picoseconds). Each input takes the budget of the fme signal that it is wired to,
# in the link times of the unit constraints plus the wire between units.
set clock_period 2080
set wire_between_units 100
set direct_time 400
set registered_time 800
set follow_time 1150
set unit_input_min 30
set unit_output_min -30

create_clock -name core_clk -period $clock_period [get_ports clk_i]
set_clock_uncertainty 40 [get_clocks core_clk]

proc budget_ports {ports send_time} {
  set_input_delay -max [expr {$send_time + $::wire_between_units}] -clock core_clk $ports
  set_input_delay -min $::unit_input_min -clock core_clk $ports
}

proc budget_inputs {names send_time} {
  foreach name $names {
    budget_ports [get_ports -quiet [list $name ${name}\[*\]]] $send_time
  }
}

# Straight from registers: abort, fetch_ptr_q, pass_ptr_q, select's half_vec_q
# and fme's register of select's level-0 final
budget_inputs {flush_i load_buffer_i start_buffer_i half_best_i} $direct_time
budget_inputs {final_valid_i final_vec_i} $direct_time

# Registered data: the engine settings, ime's result and swm's chroma copy
budget_inputs {filter_i load_i read_data_i} $registered_time

# pass_start, and accept, which follows ime's result valid
budget_inputs {start_i load_valid_i} $follow_time

# The job's ranges and chroma weight come from the job table at the result's slot,
# so they follow ime's result too. Bits of chroma_search_t: weight 1568 to 1573,
# depth10 1574 (the search's own), range_y 1575 to 1579 and range_x 1580 to 1586.
if {[llength [get_ports load_i\[*\]]] != 1682} {
  error "wme_fme_chroma.sdc: chroma_search_t has changed, place the job fields anew"
}
foreach {low high} {1568 1573 1575 1586} {
  for {set bit $low} {$bit <= $high} {incr bit} {
    budget_ports [get_ports load_i\[$bit\]] $follow_time
  }
}

# Outputs go to registers of fme, but for ready_o, which is ANDed into pass_start
# and so gets the time of select's start ready
set_output_delay -max 600 -clock core_clk [all_outputs]
set_output_delay -max [expr {$clock_period - $registered_time}] -clock core_clk \
  [get_ports ready_o\[*\]]
set_output_delay -min $unit_output_min -clock core_clk [all_outputs]
set_load 2.0 [all_outputs]
