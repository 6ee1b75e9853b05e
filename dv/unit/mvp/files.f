+incdir+dv/unit/common
-f rtl/common/files.f
-f rtl/mvp/files.f
dv/unit/mvp/tb_wme_mvp.sv
