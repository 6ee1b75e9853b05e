+incdir+dv/unit/common
-f rtl/common/files.f
-f rtl/cur/files.f
dv/unit/cur/tb_wme_cur.sv
