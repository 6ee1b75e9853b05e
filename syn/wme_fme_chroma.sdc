# Timing constraints of fme's chroma engine synthesized on its own, ASAP7 (times in
# picoseconds). Its inputs come from registers of fme or from select's pass start,
# and its outputs go to registers there, so every data port gets the budget of
# wme_top's ports.
set clock_period 2080
set input_max 600
set input_min 40
set output_max 600
set output_min 40

create_clock -name core_clk -period $clock_period [get_ports clk_i]
set_clock_uncertainty 40 [get_clocks core_clk]

# Data ports only; the reset is unbuffered until placement
set data_inputs {}
foreach port [all_inputs] {
  if {[get_name $port] ni {clk_i rst_ni}} {
    lappend data_inputs $port
  }
}
set_input_delay -max $input_max -clock core_clk $data_inputs
set_input_delay -min $input_min -clock core_clk $data_inputs
set_output_delay -max $output_max -clock core_clk [all_outputs]
set_output_delay -min $output_min -clock core_clk [all_outputs]
set_load 2.0 [all_outputs]
