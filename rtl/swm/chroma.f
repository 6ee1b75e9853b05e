rtl/swm/wme_swm_chroma_pkg.sv
rtl/swm/wme_swm_chroma_write.sv
rtl/swm/wme_swm_chroma_copy.sv
rtl/swm/wme_swm_chroma.sv
