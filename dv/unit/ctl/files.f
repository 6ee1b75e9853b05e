-f rtl/common/files.f
-f rtl/ctl/files.f
dv/model/wme_model_pkg.sv
dv/unit/ctl/tb_wme_ctl.sv
