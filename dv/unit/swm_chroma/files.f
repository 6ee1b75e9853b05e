-f rtl/common/files.f
-f rtl/swm/chroma.f
dv/unit/swm_chroma/tb_wme_swm_chroma.sv
