-f dv/gl/netlist.f
dv/gl/tb_wme_reset_x.sv
