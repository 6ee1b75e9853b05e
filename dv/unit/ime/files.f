-f rtl/common/files.f
-f rtl/ime/files.f
dv/unit/ime/tb_wme_ime.sv
