-f rtl/common/files.f
-f rtl/fme/files.f
dv/unit/fme/tb_wme_fme.sv
