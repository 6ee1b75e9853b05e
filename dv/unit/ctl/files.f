-f rtl/common/files.f
-f rtl/ctl/files.f
dv/unit/ctl/tb_wme_ctl.sv
