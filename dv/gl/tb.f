-f dv/gl/netlist.f
+incdir+dv/tb
dv/model/wme_model_pkg.sv
dv/tb/wme_tb_if.sv
dv/tb/wme_tb_pkg.sv
dv/tb/wme_test_pkg.sv
dv/tb/tb_wme_top.sv
