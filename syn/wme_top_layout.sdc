# Layout constraints: the synthesis constraints plus the reset, which is buffered by now
source [file join [file dirname [info script]] wme_top.sdc]
set_input_delay -max $input_max -clock core_clk [get_ports rst_ni]
set_input_delay -min $input_min -clock core_clk [get_ports rst_ni]
