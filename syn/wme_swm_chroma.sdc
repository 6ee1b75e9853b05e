# Timing constraints of swm's chroma copy synthesized on its own, ASAP7 (times in
# picoseconds). Ports between units get the budgets of wme_unit.sdc: every input
# arrives 900 ps after the edge and every output is due 800 ps after it.
set clock_period 2080
set registered_time 800
set wire_between_units 100

create_clock -name core_clk -period $clock_period [get_ports clk_i]
set_clock_uncertainty 40 [get_clocks core_clk]

set data_inputs {}
foreach port [all_inputs] {
  if {[get_name $port] ni {clk_i rst_ni}} {
    lappend data_inputs $port
  }
}
set_input_delay -max [expr {$registered_time + $wire_between_units}] -clock core_clk $data_inputs
set_input_delay -min 30 -clock core_clk $data_inputs
set_output_delay -max [expr {$clock_period - $registered_time}] -clock core_clk [all_outputs]
set_output_delay -min -30 -clock core_clk [all_outputs]
set_load 2.0 [all_outputs]
