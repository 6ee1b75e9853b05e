-f rtl/common/files.f
-f rtl/fme/chroma.f
dv/unit/fme_chroma/tb_wme_fme_chroma.sv
