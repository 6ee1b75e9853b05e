# Timing constraints of wme_top, ASAP7 (times in picoseconds)
set clock_period 2080
set input_max 600
set input_min 40
set output_max 600
set output_min 40

create_clock -name core_clk -period $clock_period [get_ports clk_i]
set_clock_uncertainty 40 [get_clocks core_clk]

# Data ports only; the reset is unbuffered until placement
set data_inputs [get_ports {reg_req_i* mem_rsp_i*}]
set_input_delay -max $input_max -clock core_clk $data_inputs
set_input_delay -min $input_min -clock core_clk $data_inputs
set_output_delay -max $output_max -clock core_clk [all_outputs]
set_output_delay -min $output_min -clock core_clk [all_outputs]
set_load 2.0 [all_outputs]
