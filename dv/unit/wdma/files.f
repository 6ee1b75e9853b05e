-f rtl/common/files.f
-f rtl/wdma/files.f
dv/unit/wdma/tb_wme_wdma.sv
