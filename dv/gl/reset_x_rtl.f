-f rtl/wme.f
dv/gl/tb_wme_reset_x.sv
