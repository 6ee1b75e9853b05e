-f rtl/common/files.f
-f rtl/bip/files.f
dv/unit/bip/tb_wme_bip.sv
